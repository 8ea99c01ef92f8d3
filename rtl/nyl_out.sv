// =============================================================================
// nyl_out.sv
// Output stream, CRC check and completion records
// =============================================================================

module nyl_out
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            core_out_tok_valid,
    input  nyl_token_t                      core_out_tok,
    output logic                            out_core_tok_ready,
    output logic                            out_banks_bank,
    output logic                            out_banks_rd_en,
    output logic           [      ColW-1:0] out_banks_rd_addr,
    input  nyl_post_lane_t [     Lanes-1:0] banks_out_rd_data,
    input  logic                            banks_out_rd_perr,
    output logic                            out_ingest_release_valid,
    output logic                            out_ingest_release_bank,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic           [     Lanes-1:0] m_axis_tdata,
    output logic                            m_axis_tlast,
    output logic           [      TagW-1:0] m_axis_tid,
    output logic                            m_axis_tuser,
    output logic                            out_jobq_cpl_valid,
    output nyl_cpl_t                        out_jobq_cpl,
    output logic           [     SlotW-1:0] out_jobq_cpl_slot,
    output logic                            out_jobq_cpl_late_abort,
    input  logic                            jobq_out_cpl_ready,
    input  logic           [QueueDepth-1:0] jobq_abort,
    input  nyl_code_hdr_t                   jobq_code_hdr           [NumCodes]
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  // Four entries cover the read, sign and buffer stages at one beat per cycle
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned BufferPtrW = $clog2(BufferDepth);
  localparam int unsigned BufferCountW = $clog2(BufferDepth + 1);
  localparam int unsigned CrcBitsW = $clog2(Lanes + 1);
  localparam int unsigned CrcCountW = 3;
  localparam logic [CrcW-1:0] CrcXorOut = 32'hFFFF_FFFF;

  typedef enum logic [1:0] {
    OutIdle     = 2'd0,
    OutStream   = 2'd1,
    OutLast     = 2'd2,
    OutComplete = 2'd3
  } out_phase_e;

  typedef struct packed {
    logic             last;
    logic             perr;
    logic [Lanes-1:0] data;
  } beat_t;

  function automatic logic streamed_status(nyl_status_e status);
    return status inside {StSuccess, StLimit, StStall};
  endfunction

  function automatic logic counts_kept(nyl_status_e status);
    return status inside {StSuccess, StCrcFail, StLimit, StStall};
  endfunction

  out_phase_e                phase_q;
  out_phase_e                phase_d;

  // ===========================================================================
  // Token intake
  // ===========================================================================

  nyl_code_hdr_t             tok_hdr;
  logic                      tok_take;
  logic                      tok_streamed;
  logic                      tok_aborted;
  logic                      tok_stream;

  logic          [SlotW-1:0] slot_q;
  logic                      bank_q;
  nyl_status_e               decode_status_q;
  logic          [ ColW-1:0] last_col_q;

  assign out_core_tok_ready = phase_q == OutIdle;
  assign tok_take = core_out_tok_valid && out_core_tok_ready;
  assign tok_hdr = jobq_code_hdr[core_out_tok.job.desc.code];

  // A job whose abort flag is already set when its token arrives sends no frame
  assign tok_streamed = core_out_tok.loaded && streamed_status(core_out_tok.status);
  assign tok_aborted = jobq_abort[core_out_tok.job.slot];
  assign tok_stream = tok_streamed && !tok_aborted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q          <= '0;
      bank_q          <= 1'b0;
      decode_status_q <= StSuccess;
      last_col_q      <= '0;
    end else if (tok_take) begin
      slot_q          <= core_out_tok.job.slot;
      bank_q          <= core_out_tok.bank;
      decode_status_q <= core_out_tok.status;
      last_col_q      <= tok_hdr.cols - ColW'(tok_hdr.rows) - ColW'(1'b1);
    end
  end

  // ===========================================================================
  // Bank reads
  // ===========================================================================

  logic [        ColW-1:0] read_col_q;
  logic                    reads_done_q;
  logic                    read_issue;
  logic                    read_valid_s1;
  logic                    read_first_s1;
  logic                    read_last_s1;
  logic [BufferCountW-1:0] buffer_count_q;
  logic                    beat_valid_s2;

  // Read credits
  assign read_issue = (phase_q == OutStream) && !reads_done_q
                   && ((buffer_count_q + BufferCountW'(read_valid_s1)
                        + BufferCountW'(beat_valid_s2)) < BufferCountW'(BufferDepth));

  // Column counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_col_q   <= '0;
      reads_done_q <= 1'b0;
    end else if (tok_take) begin
      read_col_q   <= '0;
      reads_done_q <= 1'b0;
    end else if (read_issue) begin
      read_col_q   <= read_col_q + ColW'(1'b1);
      reads_done_q <= read_col_q == last_col_q;
    end
  end

  // Read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_first_s1 <= 1'b0;
      read_last_s1  <= 1'b0;
    end else begin
      read_valid_s1 <= read_issue;
      read_first_s1 <= read_issue && (read_col_q == '0);
      read_last_s1  <= read_issue && (read_col_q == last_col_q);
    end
  end

  assign out_banks_bank    = bank_q;
  assign out_banks_rd_en   = read_issue;
  assign out_banks_rd_addr = read_col_q;

  // ===========================================================================
  // Hard decisions
  // ===========================================================================

  logic [Lanes-1:0] sign_s1;
  logic             beat_first_s2;
  logic             beat_last_s2;
  logic             beat_perr_s2;
  logic [Lanes-1:0] beat_data_s2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      sign_s1[lane] = banks_out_rd_data[lane].post < 0;
    end
  end

  // Reads still in flight after a close are dropped here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_first_s2 <= 1'b0;
      beat_last_s2  <= 1'b0;
      beat_perr_s2  <= 1'b0;
    end else begin
      beat_valid_s2 <= read_valid_s1 && (phase_q == OutStream);
      beat_first_s2 <= read_first_s1;
      beat_last_s2  <= read_last_s1;
      beat_perr_s2  <= read_valid_s1 && banks_out_rd_perr;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s1) begin
      beat_data_s2 <= sign_s1;
    end
  end

  // ===========================================================================
  // Beat buffer
  // ===========================================================================

  beat_t                  buffer_q     [BufferDepth];
  logic  [BufferPtrW-1:0] buffer_wr_q;
  logic  [BufferPtrW-1:0] buffer_rd_q;
  logic                   buffer_push;
  logic                   buffer_pop;
  beat_t                  buffer_head;
  logic                   buffer_valid;

  assign buffer_push  = beat_valid_s2 && (phase_q == OutStream);
  assign buffer_head  = buffer_q[buffer_rd_q];
  assign buffer_valid = buffer_count_q != '0;

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_wr_q    <= '0;
      buffer_rd_q    <= '0;
      buffer_count_q <= '0;
    end else if (tok_take) begin
      buffer_wr_q    <= '0;
      buffer_rd_q    <= '0;
      buffer_count_q <= '0;
    end else begin
      if (buffer_push) begin
        buffer_wr_q <= buffer_wr_q + BufferPtrW'(1'b1);
      end
      if (buffer_pop) begin
        buffer_rd_q <= buffer_rd_q + BufferPtrW'(1'b1);
      end
      if (buffer_push != buffer_pop) begin
        buffer_count_q <= buffer_push ? buffer_count_q + BufferCountW'(1'b1)
                                      : buffer_count_q - BufferCountW'(1'b1);
      end
    end
  end

  // Entry storage
  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer_q[buffer_wr_q] <= '{last: beat_last_s2, perr: beat_perr_s2, data: beat_data_s2};
    end
  end

  // ===========================================================================
  // CRC check
  // ===========================================================================

  // The last 32 information bits hold the CRC, so the last beat feeds
  // Lanes - 32 bits (none when Lanes is 32)
  logic [ CrcBitsW-1:0] crc_in_bits;
  logic                 crc_out_valid;
  logic [     CrcW-1:0] crc_out;
  logic [CrcCountW-1:0] crc_inflight_q;
  logic                 crc_last_fed_q;
  logic                 crc_final;
  logic                 crc_done_q;
  logic                 crc_match_q;
  logic [     CrcW-1:0] crc_stored_q;

  assign crc_in_bits = beat_last_s2 ? CrcBitsW'(Lanes - CrcW) : CrcBitsW'(Lanes);

  nyl_crc32 #(
      .Width(Lanes)
  ) u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (beat_first_s2),
      .in_valid (beat_valid_s2),
      .in_data  (beat_data_s2),
      .in_bits  (crc_in_bits),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // The result of the last beat is the one that empties the CRC pipeline,
  // which keeps this independent of the CRC latency
  assign crc_final = crc_out_valid && crc_last_fed_q && (crc_inflight_q == CrcCountW'(1'b1));

  // Pipeline occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_inflight_q <= '0;
    end else if (beat_valid_s2 != crc_out_valid) begin
      crc_inflight_q <= beat_valid_s2 ? crc_inflight_q + CrcCountW'(1'b1)
                                      : crc_inflight_q - CrcCountW'(1'b1);
    end
  end

  // Frame result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_last_fed_q <= 1'b0;
      crc_done_q     <= 1'b0;
      crc_match_q    <= 1'b0;
    end else if (tok_take) begin
      crc_last_fed_q <= 1'b0;
      crc_done_q     <= 1'b0;
      crc_match_q    <= 1'b0;
    end else begin
      if (beat_valid_s2 && beat_last_s2) begin
        crc_last_fed_q <= 1'b1;
      end
      if (crc_final) begin
        crc_done_q  <= 1'b1;
        crc_match_q <= (crc_out ^ CrcXorOut) == crc_stored_q;
      end
    end
  end

  // Stored CRC field
  always_ff @(posedge clk) begin
    if (beat_valid_s2 && beat_last_s2) begin
      crc_stored_q <= beat_data_s2[Lanes-CrcW+:CrcW];
    end
  end

  // ===========================================================================
  // Beat selection
  // ===========================================================================

  // An abort takes the next beat slot whatever the buffer holds. A frame that
  // has not shown a beat yet is dropped rather than sent as a lone TLAST beat.
  logic out_free;
  logic abort_now;
  logic close_now;
  logic close_beat;
  logic close_silent;
  logic data_load;
  logic last_load;
  logic out_load;
  logic frame_started_q;

  assign out_free = !m_axis_tvalid || m_axis_tready;
  assign abort_now = jobq_abort[slot_q];
  assign close_now = (phase_q == OutStream) && out_free
                  && (abort_now || (buffer_valid && buffer_head.perr));
  assign close_beat = close_now && frame_started_q;
  assign close_silent = close_now && !frame_started_q;
  assign data_load = (phase_q == OutStream) && out_free && !abort_now && buffer_valid
                  && !buffer_head.perr && (!buffer_head.last || crc_done_q);
  assign last_load = data_load && buffer_head.last;
  assign out_load = data_load || close_beat;
  assign buffer_pop = data_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_started_q <= 1'b0;
    end else if (tok_take) begin
      frame_started_q <= 1'b0;
    end else if (out_load) begin
      frame_started_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic pass;

  assign pass = (decode_status_q == StSuccess) && crc_match_q;

  // Valid, last and pass flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= 1'b0;
    end else if (out_load) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tlast  <= close_beat || buffer_head.last;
      m_axis_tuser  <= last_load && pass;
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
    end
  end

  // Data, zero on a close
  always_ff @(posedge clk) begin
    if (out_load) begin
      m_axis_tdata <= close_beat ? '0 : buffer_head.data;
    end
  end

  // ===========================================================================
  // Completion record
  // ===========================================================================

  nyl_cpl_t cpl_q;
  nyl_cpl_t cpl_d;
  logic     cpl_update;
  logic     late_window_q;

  // Record updates
  always_comb begin
    cpl_d = cpl_q;
    cpl_update = 1'b1;
    if (tok_take) begin
      cpl_d.tag = core_out_tok.job.desc.tag;
      cpl_d.status = (tok_streamed && tok_aborted) ? StAborted : core_out_tok.status;
      cpl_d.mem = (cpl_d.status == StParityError) ? core_out_tok.mem : MemNone;
      cpl_d.iterations = counts_kept(cpl_d.status) ? core_out_tok.iterations : '0;
      cpl_d.unsat = counts_kept(cpl_d.status) ? core_out_tok.unsat : '0;
    end else if (close_now) begin
      cpl_d.status = abort_now ? StAborted : StParityError;
      cpl_d.mem = abort_now ? MemNone : MemPosterior;
      cpl_d.iterations = '0;
      cpl_d.unsat = '0;
    end else if (last_load && (decode_status_q == StSuccess) && !crc_match_q) begin
      cpl_d.status = StCrcFail;
    end else begin
      cpl_update = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_q <= '{tag: '0, status: StSuccess, mem: MemNone, iterations: '0, unsat: '0};
    end else if (cpl_update) begin
      cpl_q <= cpl_d;
    end
  end

  // Late abort window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_window_q <= 1'b0;
    end else if (tok_take) begin
      late_window_q <= 1'b0;
    end else if (last_load || (close_beat && !abort_now)) begin
      late_window_q <= 1'b1;
    end
  end

  assign m_axis_tid              = cpl_q.tag;
  assign out_jobq_cpl_valid      = phase_q == OutComplete;
  assign out_jobq_cpl            = cpl_q;
  assign out_jobq_cpl_slot       = slot_q;

  // An abort that arrives while the record waits for space is still too late
  // and must be reported, so this flag alone can rise while the record waits
  assign out_jobq_cpl_late_abort = late_window_q && jobq_abort[slot_q];

  // ===========================================================================
  // Bank release
  // ===========================================================================

  logic bank_held_q;

  assign out_ingest_release_valid = bank_held_q && (reads_done_q || (phase_q != OutStream));
  assign out_ingest_release_bank  = bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_held_q <= 1'b0;
    end else if (tok_take) begin
      bank_held_q <= 1'b1;
    end else if (out_ingest_release_valid) begin
      bank_held_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Phase
  // ===========================================================================

  always_comb begin
    phase_d = phase_q;
    case (phase_q)
      OutIdle: begin
        if (tok_take) begin
          phase_d = tok_stream ? OutStream : OutComplete;
        end
      end
      OutStream: begin
        if (close_silent) begin
          phase_d = OutComplete;
        end else if (close_beat || last_load) begin
          phase_d = OutLast;
        end
      end
      OutLast: begin
        if (m_axis_tready) begin
          phase_d = OutComplete;
        end
      end
      OutComplete: begin
        if (jobq_out_cpl_ready) begin
          phase_d = OutIdle;
        end
      end
      default: phase_d = OutIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= OutIdle;
    end else begin
      phase_q <= phase_d;
    end
  end

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{core_out_tok.job.desc, core_out_tok.clean, tok_hdr.valid, tok_hdr.degree};
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      unused_inputs ^= banks_out_rd_data[lane].frozen ^ (^banks_out_rd_data[lane].post[PostW-2:0]);
    end
  end

endmodule
