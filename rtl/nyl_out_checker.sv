// =============================================================================
// nyl_out_checker.sv
// Output stream, completion and release assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_out_checker
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes       = 256,
    parameter int unsigned BufferDepth = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    core_out_tok_valid,
    input logic                                    core_out_tok_loaded,
    input nyl_status_e                             core_out_tok_status,
    input logic                                    out_core_tok_ready,
    input logic                                    out_banks_bank,
    input logic                                    out_banks_rd_en,
    input logic                                    out_ingest_release_valid,
    input logic                                    out_ingest_release_bank,
    input logic                                    m_axis_tvalid,
    input logic                                    m_axis_tready,
    input logic        [                Lanes-1:0] m_axis_tdata,
    input logic                                    m_axis_tlast,
    input logic        [                 TagW-1:0] m_axis_tid,
    input logic                                    m_axis_tuser,
    input logic                                    out_jobq_cpl_valid,
    input nyl_cpl_t                                out_jobq_cpl,
    input logic        [                SlotW-1:0] out_jobq_cpl_slot,
    input logic                                    out_jobq_cpl_late_abort,
    input logic                                    jobq_out_cpl_ready,
    input logic                                    tok_take,
    input logic                                    tok_stream,
    input logic        [                 RowW-1:0] tok_rows,
    input logic        [                 ColW-1:0] tok_cols,
    input logic                                    bank_q,
    input logic                                    bank_held_q,
    input logic        [                 ColW-1:0] last_col_q,
    input nyl_status_e                             decode_status_q,
    input logic        [$clog2(BufferDepth+1)-1:0] buffer_count_q,
    input logic                                    buffer_push,
    input logic                                    buffer_pop,
    input logic                                    buffer_head_perr,
    input logic                                    data_load,
    input logic                                    close_beat,
    input logic                                    crc_match_q,
    input logic                                    crc_done_q,
    input logic        [                      2:0] crc_inflight_q
);

  // ===========================================================================
  // Output stream
  // ===========================================================================

  logic [Lanes+TagW+1:0] stream_payload;

  assign stream_payload = {m_axis_tdata, m_axis_tid, m_axis_tlast, m_axis_tuser};

  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      stream_payload
  ));

  a_user_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> !m_axis_tuser);

  a_pass_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tuser |-> crc_done_q && crc_match_q
      && (decode_status_q == StSuccess));

  a_close_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_beat |=> m_axis_tvalid && m_axis_tlast && !m_axis_tuser && (m_axis_tdata == '0));

  a_no_corrupt_beat :
  assert property (@(posedge clk) disable iff (!rst_n) data_load |-> !buffer_head_perr);

  // A beat is first shown in the cycle after it is taken, whatever the
  // backpressure, which is what places the late-abort boundary on the port
  logic beat_take_q;
  logic beat_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_take_q <= 1'b0;
      beat_held_q <= 1'b0;
    end else begin
      beat_take_q <= data_load || close_beat;
      beat_held_q <= m_axis_tvalid && !m_axis_tready;
    end
  end

  a_beat_shown_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) beat_take_q |-> m_axis_tvalid);

  a_beat_taken_before_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !beat_held_q |-> beat_take_q);

  // ===========================================================================
  // Buffer and CRC
  // ===========================================================================

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffer_push && !buffer_pop |-> buffer_count_q < ($clog2(
      BufferDepth + 1
  ))'(BufferDepth));

  a_buffer_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_pop |-> buffer_count_q != '0);

  a_crc_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) crc_inflight_q < 3'd4);

  // ===========================================================================
  // Tokens, reads and release
  // ===========================================================================

  logic release_owed_q;
  logic cpl_owed_q;
  logic frame_pass_q;
  logic [ColW:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_owed_q <= 1'b0;
      cpl_owed_q     <= 1'b0;
      frame_pass_q   <= 1'b0;
      beats_q        <= '0;
    end else begin
      if (tok_take) begin
        release_owed_q <= 1'b1;
      end else if (out_ingest_release_valid) begin
        release_owed_q <= 1'b0;
      end
      if (tok_take) begin
        cpl_owed_q <= 1'b1;
      end else if (out_jobq_cpl_valid && jobq_out_cpl_ready) begin
        cpl_owed_q <= 1'b0;
      end
      if (tok_take) begin
        frame_pass_q <= 1'b0;
        beats_q      <= '0;
      end else if (m_axis_tvalid && m_axis_tready) begin
        frame_pass_q <= m_axis_tlast && m_axis_tuser;
        beats_q      <= beats_q + (ColW + 1)'(1'b1);
      end
    end
  end

  a_loaded_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_out_tok_valid && !core_out_tok_loaded
      |-> core_out_tok_status inside {StAborted, StParityError, StInputError});

  a_info_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
    tok_take && tok_stream |-> (tok_cols > ColW'(tok_rows))
      && (tok_cols <= ColW'(MaxCols)));

  a_take_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) tok_take |-> !release_owed_q && !cpl_owed_q);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_ingest_release_valid |-> release_owed_q && (out_ingest_release_bank == bank_q));

  a_read_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_banks_rd_en |-> bank_held_q && (out_banks_bank == bank_q) && !out_ingest_release_valid);

  a_no_beat_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> cpl_owed_q);

  // ===========================================================================
  // Completions
  // ===========================================================================

  localparam int unsigned CplW = $bits(nyl_cpl_t);

  logic [CplW+SlotW-1:0] cpl_payload;

  assign cpl_payload = {out_jobq_cpl, out_jobq_cpl_slot};

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_valid && !jobq_out_cpl_ready |=> out_jobq_cpl_valid && $stable(
      cpl_payload
  ));

  a_late_abort_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_valid && !jobq_out_cpl_ready && out_jobq_cpl_late_abort
      |=> out_jobq_cpl_late_abort);

  a_cpl_once :
  assert property (@(posedge clk) disable iff (!rst_n) out_jobq_cpl_valid |-> cpl_owed_q);

  a_cpl_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n) out_jobq_cpl_valid |-> !m_axis_tvalid);

  a_no_take_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) out_jobq_cpl_valid |-> !out_core_tok_ready);

  a_success_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_valid |-> (out_jobq_cpl.status == StSuccess) == frame_pass_q);

  a_counts_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_valid && (out_jobq_cpl.status inside {StAborted, StParityError, StInputError})
      |-> (out_jobq_cpl.iterations == '0) && (out_jobq_cpl.unsat == '0));

  a_full_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tlast
      && !(out_jobq_cpl.status inside {StAborted, StParityError})
      |-> beats_q == {1'b0, last_col_q});

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_close_beat :
  cover property (@(posedge clk) disable iff (!rst_n) close_beat);

  c_stream_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_cpl_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_jobq_cpl_valid && !jobq_out_cpl_ready);

  c_late_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_valid && jobq_out_cpl_ready && out_jobq_cpl_late_abort);

  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && m_axis_tuser);

  // ===========================================================================
  // Frame life cycle
  // ===========================================================================

  // Same frame tracking as the proof in dv/formal, which bounds the end of a
  // frame for codes of up to three information columns. Here the bound is
  // applied to every code, at the frame's beats plus five ready cycles.
  localparam int unsigned TrackReadyW = ColW + 1;

  logic                   track_open_q;
  logic                   track_ended_q;
  logic                   track_stream_q;
  logic [TrackReadyW-1:0] track_ready_cycles_q;
  logic [TrackReadyW-1:0] track_end_bound;

  assign track_end_bound = TrackReadyW'(last_col_q) + TrackReadyW'(6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_open_q         <= 1'b0;
      track_ended_q        <= 1'b0;
      track_stream_q       <= 1'b0;
      track_ready_cycles_q <= '0;
    end else if (tok_take) begin
      track_open_q         <= 1'b0;
      track_ended_q        <= 1'b0;
      track_stream_q       <= tok_stream;
      track_ready_cycles_q <= '0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        track_open_q  <= !m_axis_tlast;
        track_ended_q <= m_axis_tlast;
      end
      if (out_jobq_cpl_valid) begin
        track_stream_q <= 1'b0;
      end
      if (track_stream_q && !track_ended_q && m_axis_tready && track_ready_cycles_q != '1) begin
        track_ready_cycles_q <= track_ready_cycles_q + 1'b1;
      end
    end
  end

  a_track_open_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_open_q |-> !out_jobq_cpl_valid && !out_core_tok_ready);

  a_track_one_last :
  assert property (@(posedge clk) disable iff (!rst_n) track_ended_q |-> !m_axis_tvalid);

  // Too late only once the TLAST beat has been taken
  a_late_abort_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_late_abort |-> (m_axis_tvalid && m_axis_tlast) || track_ended_q);

  a_late_abort_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_jobq_cpl_late_abort |-> out_jobq_cpl.status != StAborted);

  a_track_frame_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_stream_q && !track_ended_q |-> track_ready_cycles_q <= track_end_bound);

endmodule

bind nyl_out nyl_out_checker #(
    .Lanes      (Lanes),
    .BufferDepth(BufferDepth)
) u_nyl_out_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .core_out_tok_valid      (core_out_tok_valid),
    .core_out_tok_loaded     (core_out_tok.loaded),
    .core_out_tok_status     (core_out_tok.status),
    .out_core_tok_ready      (out_core_tok_ready),
    .out_banks_bank          (out_banks_bank),
    .out_banks_rd_en         (out_banks_rd_en),
    .out_ingest_release_valid(out_ingest_release_valid),
    .out_ingest_release_bank (out_ingest_release_bank),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tready           (m_axis_tready),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tlast            (m_axis_tlast),
    .m_axis_tid              (m_axis_tid),
    .m_axis_tuser            (m_axis_tuser),
    .out_jobq_cpl_valid      (out_jobq_cpl_valid),
    .out_jobq_cpl            (out_jobq_cpl),
    .out_jobq_cpl_slot       (out_jobq_cpl_slot),
    .out_jobq_cpl_late_abort (out_jobq_cpl_late_abort),
    .jobq_out_cpl_ready      (jobq_out_cpl_ready),
    .tok_take                (tok_take),
    .tok_stream              (tok_stream),
    .tok_rows                (tok_hdr.rows),
    .tok_cols                (tok_hdr.cols),
    .bank_q                  (bank_q),
    .bank_held_q             (bank_held_q),
    .last_col_q              (last_col_q),
    .decode_status_q         (decode_status_q),
    .buffer_count_q          (buffer_count_q),
    .buffer_push             (buffer_push),
    .buffer_pop              (buffer_pop),
    .buffer_head_perr        (buffer_head.perr),
    .data_load               (data_load),
    .close_beat              (close_beat),
    .crc_match_q             (crc_match_q),
    .crc_done_q              (crc_done_q),
    .crc_inflight_q          (crc_inflight_q)
);
