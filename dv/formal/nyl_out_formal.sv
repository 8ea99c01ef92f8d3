// =============================================================================
// nyl_out_formal.sv
// Proof harness for output framing and the pass flag
// =============================================================================

module nyl_out_formal
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes     = 32,
    parameter int unsigned MaxBeats  = 3,
    parameter int unsigned EndBound  = MaxBeats + 5
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             core_out_tok_valid,
    input nyl_token_t                       core_out_tok,
    input nyl_post_lane_t [      Lanes-1:0] banks_out_rd_data,
    input logic                             banks_out_rd_perr,
    input logic                             m_axis_tready,
    input logic                             jobq_out_cpl_ready,
    input logic           [ QueueDepth-1:0] jobq_abort,
    input nyl_code_hdr_t                    jobq_code_hdr           [NumCodes]
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ===========================================================================
  // Unit with free inputs
  // ===========================================================================

  logic                       out_core_tok_ready;
  logic                       out_banks_bank;
  logic                       out_banks_rd_en;
  logic           [ColW-1:0]  out_banks_rd_addr;
  logic                       out_ingest_release_valid;
  logic                       out_ingest_release_bank;
  logic                       m_axis_tvalid;
  logic           [Lanes-1:0] m_axis_tdata;
  logic                       m_axis_tlast;
  logic           [ TagW-1:0] m_axis_tid;
  logic                       m_axis_tuser;
  logic                       out_jobq_cpl_valid;
  nyl_cpl_t                   out_jobq_cpl;
  logic           [SlotW-1:0] out_jobq_cpl_slot;
  logic                       out_jobq_cpl_late_abort;

  nyl_out #(
      .Lanes(Lanes)
  ) u_out (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .core_out_tok_valid      (core_out_tok_valid),
      .core_out_tok            (core_out_tok),
      .out_core_tok_ready      (out_core_tok_ready),
      .out_banks_bank          (out_banks_bank),
      .out_banks_rd_en         (out_banks_rd_en),
      .out_banks_rd_addr       (out_banks_rd_addr),
      .banks_out_rd_data       (banks_out_rd_data),
      .banks_out_rd_perr       (banks_out_rd_perr),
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
      .jobq_abort              (jobq_abort),
      .jobq_code_hdr           (jobq_code_hdr)
  );

  // ===========================================================================
  // Neighbour contract
  // ===========================================================================

  logic          tok_stalled_q;
  nyl_token_t    tok_q;
  nyl_code_hdr_t tok_hdr;

  assign tok_hdr = jobq_code_hdr[core_out_tok.job.desc.code];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_stalled_q <= 1'b0;
    end else begin
      tok_stalled_q <= core_out_tok_valid && !out_core_tok_ready;
    end
  end

  always_ff @(posedge clk) begin
    tok_q <= core_out_tok;
  end

  // The core holds its token until taken. CRC_FAIL is found here only, and a
  // token without a loaded frame carries an error status. A code in use has
  // between one and MaxBeats information columns (the small code table).
  always_comb begin
    if (rst_n) begin
      if (tok_stalled_q) assume (core_out_tok_valid && core_out_tok == tok_q);
      if (core_out_tok_valid) begin
        assume (core_out_tok.status inside {StSuccess, StLimit, StStall, StAborted,
                                            StParityError, StInputError});
        if (!core_out_tok.loaded) begin
          assume (core_out_tok.status inside {StAborted, StParityError, StInputError});
        end
        assume (tok_hdr.cols > ColW'(tok_hdr.rows) && tok_hdr.cols <= ColW'(MaxCols) &&
                tok_hdr.cols - ColW'(tok_hdr.rows) <= ColW'(MaxBeats));
      end
    end
  end

  // ===========================================================================
  // Frame tracking
  // ===========================================================================

  logic                        beat_taken;
  logic                        tok_take;
  logic                        open_q;
  logic                        ended_q;
  logic                        pass_q;
  logic                        stream_q;
  logic                        held_q;
  logic [Lanes+TagW+1:0]       held_beat_q;
  logic [Lanes+TagW+1:0]       beat;
  logic [$clog2(EndBound+2)-1:0] ready_cycles_q;

  assign beat_taken = m_axis_tvalid && m_axis_tready;
  assign tok_take   = core_out_tok_valid && out_core_tok_ready;
  assign beat       = {m_axis_tdata, m_axis_tid, m_axis_tlast, m_axis_tuser};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      ended_q        <= 1'b0;
      pass_q         <= 1'b0;
      stream_q       <= 1'b0;
      held_q         <= 1'b0;
      ready_cycles_q <= '0;
    end else begin
      held_q <= m_axis_tvalid && !m_axis_tready;
      if (tok_take) begin
        open_q         <= 1'b0;
        ended_q        <= 1'b0;
        pass_q         <= 1'b0;
        stream_q       <= u_out.tok_stream;
        ready_cycles_q <= '0;
      end else begin
        if (beat_taken) begin
          open_q  <= !m_axis_tlast;
          ended_q <= m_axis_tlast;
          pass_q  <= m_axis_tlast && m_axis_tuser;
        end
        if (out_jobq_cpl_valid) begin
          stream_q <= 1'b0;
        end
        if (stream_q && !ended_q && m_axis_tready && ready_cycles_q <= EndBound) begin
          ready_cycles_q <= ready_cycles_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    held_beat_q <= beat;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // A started frame is neither abandoned nor followed by a record or a new
      // token before its TLAST beat is taken
      p_open_holds :
      assert (!open_q || (!out_jobq_cpl_valid && !out_core_tok_ready));

      // No beat after TLAST until the next token, so a frame has one TLAST
      p_one_last :
      assert (!ended_q || !m_axis_tvalid);

      // A frame ends within EndBound cycles of a ready sink after its token
      p_frame_ends :
      assert (!(stream_q && !ended_q) || ready_cycles_q <= EndBound);

      // A beat shown while TREADY is low stays until taken
      p_beat_held :
      assert (!held_q || (m_axis_tvalid && beat == held_beat_q));

      // The pass flag rides only on TLAST, and the record is SUCCESS exactly
      // when the frame ended with the flag set
      p_pass_on_last :
      assert (!(m_axis_tvalid && m_axis_tuser) || m_axis_tlast);

      p_pass_success :
      assert (!out_jobq_cpl_valid || ((out_jobq_cpl.status == StSuccess) == pass_q));
    end
  end

  // Reachability, checked by the cover run
  always_comb begin
    if (rst_n) begin
      c_pass_taken : cover (beat_taken && m_axis_tlast && m_axis_tuser);
      c_close_beat : cover (u_out.close_beat);
      c_record_success : cover (out_jobq_cpl_valid && out_jobq_cpl.status == StSuccess);
    end
  end

endmodule
