// =============================================================================
// nyl_ingest.sv
// Frame matching, LLR mapping and bank load
// =============================================================================

module nyl_ingest
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes     = 256,
    parameter bit          SoftInput = 1'b1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // input stream
    input  logic                            s_axis_tvalid,
    output logic                            s_axis_tready,
    input  logic           [     Lanes-1:0] s_axis_tdata,
    input  logic                            s_axis_tlast,
    input  logic           [      TagW-1:0] s_axis_tid,
    // jobs from nyl_jobq
    input  logic                            jobq_ingest_job_valid,
    input  nyl_job_t                        jobq_ingest_job,
    output logic                            ingest_jobq_job_ready,
    output logic           [      TagW-1:0] ingest_jobq_lookup_tag,
    input  logic                            jobq_ingest_tag_waiting,
    input  logic                            jobq_ingest_tag_fenced,
    output logic                            ingest_jobq_fence_set_valid,
    output logic           [      TagW-1:0] ingest_jobq_fence_set_tag,
    output logic                            ingest_jobq_fence_clear_valid,
    output logic           [      TagW-1:0] ingest_jobq_fence_clear_tag,
    output logic                            ingest_jobq_unknown_frame,
    input  logic           [QueueDepth-1:0] jobq_abort,
    input  nyl_code_hdr_t                   jobq_code_hdr                [NumCodes],
    // code table copy B
    output logic                            ingest_ct_rd_en,
    output nyl_ct_addr_t                    ingest_ct_rd_addr,
    input  nyl_ct_entry_t                   ct_ingest_rd_data,
    input  logic                            ct_ingest_rd_perr,
    // posterior banks
    output logic                            ingest_banks_claim_valid,
    output logic                            ingest_banks_claim_bank,
    output logic                            ingest_banks_bank,
    output logic                            ingest_banks_rd_en,
    output logic           [      ColW-1:0] ingest_banks_rd_addr,
    input  nyl_post_lane_t [     Lanes-1:0] banks_ingest_rd_data,
    input  logic                            banks_ingest_rd_perr,
    output logic                            ingest_banks_wr_en,
    output logic           [      ColW-1:0] ingest_banks_wr_addr,
    output logic           [     Lanes-1:0] ingest_banks_wr_mask,
    output nyl_post_lane_t [     Lanes-1:0] ingest_banks_wr_data,
    // bank release from nyl_out
    input  logic                            out_ingest_release_valid,
    input  logic                            out_ingest_release_bank,
    // token to the core
    output logic                            ingest_core_tok_valid,
    output nyl_token_t                      ingest_core_tok,
    input  logic                            core_ingest_tok_ready
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumPlanes = SoftInput ? 3 : 1;

  typedef enum logic [1:0] {
    FrameIdle    = 2'd0,
    FrameLoad    = 2'd1,
    FrameDiscard = 2'd2
  } frame_state_e;

  typedef enum logic [1:0] {
    JobIdle = 2'd0,
    JobLoad = 2'd1,
    JobWalk = 2'd2,
    JobDone = 2'd3
  } job_state_e;

  frame_state_e                frame_state_q;
  frame_state_e                frame_state_d;
  job_state_e                  job_state_q;
  job_state_e                  job_state_d;

  // ===========================================================================
  // Bank alternation
  // ===========================================================================

  logic         [NumBanks-1:0] bank_free_q;
  logic                        bank_next_q;
  logic                        bank_claim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_free_q <= '1;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (bank_claim && bank_next_q == 1'(bank)) begin
          bank_free_q[bank] <= 1'b0;
        end else if (out_ingest_release_valid && out_ingest_release_bank == 1'(bank)) begin
          bank_free_q[bank] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_next_q <= 1'b0;
    end else if (bank_claim) begin
      bank_next_q <= !bank_next_q;
    end
  end

  assign ingest_banks_claim_valid = bank_claim;
  assign ingest_banks_claim_bank  = bank_next_q;

  // ===========================================================================
  // Tag probe
  // ===========================================================================

  // TREADY stays low on the first beat of a frame until its tag has been
  // looked up. The beat is stable while it waits, so the registered TID is
  // still the beat's own tag when the decision is taken.
  logic            probe_q;
  logic [TagW-1:0] probe_tag_q;
  logic            probe_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q <= 1'b0;
    end else begin
      probe_q <= frame_state_q == FrameIdle && frame_state_d == FrameIdle && s_axis_tvalid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_tag_q <= '0;
    end else if (frame_state_q == FrameIdle && s_axis_tvalid && !probe_q) begin
      probe_tag_q <= s_axis_tid;
    end
  end

  assign probe_ready            = frame_state_q == FrameIdle && probe_q && s_axis_tvalid;
  assign ingest_jobq_lookup_tag = probe_tag_q;

  // ===========================================================================
  // Frame decisions
  // ===========================================================================

  logic head_aborted;
  logic head_waiting;
  logic head_match;
  logic job_free;
  logic take_abort;
  logic take_load;
  logic take_flush;
  logic discard_start;

  assign head_aborted = jobq_ingest_job_valid && jobq_abort[jobq_ingest_job.slot];
  assign head_waiting = jobq_ingest_job_valid && !jobq_abort[jobq_ingest_job.slot];
  assign head_match = head_waiting && jobq_ingest_job.desc.tag == probe_tag_q;
  assign job_free = job_state_q == JobIdle && bank_free_q[bank_next_q];

  assign take_abort = head_aborted && job_free;
  assign take_load = probe_ready && head_match && job_free;
  assign take_flush    = probe_ready && !head_match && head_waiting && jobq_ingest_tag_waiting
                      && job_free;
  assign discard_start = probe_ready && !head_match && !jobq_ingest_tag_waiting
                      && (jobq_ingest_tag_fenced || head_waiting);

  assign ingest_jobq_job_ready = take_abort || take_load || take_flush;
  assign bank_claim = ingest_jobq_job_ready;

  // ===========================================================================
  // Job queue notices
  // ===========================================================================

  logic            fence_set_q;
  logic [TagW-1:0] fence_set_tag_q;
  logic            fence_clear_q;
  logic [TagW-1:0] fence_clear_tag_q;
  logic            unknown_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_set_q       <= 1'b0;
      fence_set_tag_q   <= '0;
      fence_clear_q     <= 1'b0;
      fence_clear_tag_q <= '0;
      unknown_frame_q   <= 1'b0;
    end else begin
      fence_set_q     <= take_flush;
      fence_clear_q   <= discard_start && jobq_ingest_tag_fenced;
      unknown_frame_q <= discard_start;
      if (take_flush) begin
        fence_set_tag_q <= jobq_ingest_job.desc.tag;
      end
      if (discard_start) begin
        fence_clear_tag_q <= probe_tag_q;
      end
    end
  end

  assign ingest_jobq_fence_set_valid   = fence_set_q;
  assign ingest_jobq_fence_set_tag     = fence_set_tag_q;
  assign ingest_jobq_fence_clear_valid = fence_clear_q;
  assign ingest_jobq_fence_clear_tag   = fence_clear_tag_q;
  assign ingest_jobq_unknown_frame     = unknown_frame_q;

  // ===========================================================================
  // Job context
  // ===========================================================================

  nyl_job_t                    job_q;
  logic          [  CodeW-1:0] job_code_q;
  logic                        job_bank_q;
  logic          [   ColW-1:0] job_last_column_q;
  logic          [PlanesW-1:0] job_last_plane_q;
  nyl_post_t     [ NumLlr-1:0] job_llr_q;
  nyl_status_e                 job_status_q;
  nyl_mem_e                    job_mem_q;
  logic                        job_clean_q;
  logic          [ UnsatW-1:0] job_unsat_q;

  logic          [   ColW-1:0] head_cols;
  nyl_code_hdr_t               job_code_hdr;
  logic          [PlanesW-1:0] head_last_plane;

  assign head_cols       = jobq_code_hdr[jobq_ingest_job.desc.code].cols;
  assign job_code_hdr    = jobq_code_hdr[job_code_q];

  // Builds without soft input take one plane whatever the descriptor says
  assign head_last_plane = SoftInput ? jobq_ingest_job.desc.planes - PlanesW'(1) : '0;

  always_ff @(posedge clk) begin
    if (ingest_jobq_job_ready) begin
      job_q <= jobq_ingest_job;
      for (int entry = 0; entry < NumLlr; entry++) begin
        // The table entry -128 is read as -127 to keep posteriors symmetric
        if (jobq_ingest_job.desc.llr[entry] == LlrW'(8'h80)) begin
          job_llr_q[entry] <= nyl_post_t'(-PostMax);
        end else begin
          job_llr_q[entry] <= nyl_post_t'(jobq_ingest_job.desc.llr[entry]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_code_q        <= '0;
      job_bank_q        <= 1'b0;
      job_last_column_q <= '0;
      job_last_plane_q  <= '0;
    end else if (ingest_jobq_job_ready) begin
      job_code_q        <= jobq_ingest_job.desc.code;
      job_bank_q        <= bank_next_q;
      job_last_column_q <= head_cols - ColW'(1);
      job_last_plane_q  <= head_last_plane;
    end
  end

  // ===========================================================================
  // Beat accounting
  // ===========================================================================

  logic               beat_accept;
  logic               load_active;
  logic               load_abort;
  logic               load_beat;
  logic               last_plane;
  logic               last_beat;
  logic               length_error;
  logic               load_end;
  logic [   ColW-1:0] column_q;
  logic [PlanesW-1:0] plane_q;

  assign beat_accept  = s_axis_tvalid && s_axis_tready;
  assign load_active  = frame_state_q == FrameLoad;
  assign load_abort   = load_active && jobq_abort[job_q.slot];
  assign load_beat    = load_active && beat_accept && !load_abort;
  assign last_plane   = plane_q == job_last_plane_q;
  assign last_beat    = last_plane && column_q == job_last_column_q;
  assign length_error = load_beat && (s_axis_tlast != last_beat);
  assign load_end     = load_beat && s_axis_tlast && last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
      plane_q  <= '0;
    end else if (take_load) begin
      column_q <= '0;
      plane_q  <= '0;
    end else if (load_beat) begin
      column_q <= last_plane ? column_q + ColW'(1) : column_q;
      plane_q  <= last_plane ? '0 : plane_q + PlanesW'(1);
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  always_comb begin
    frame_state_d = frame_state_q;
    unique case (frame_state_q)
      FrameIdle: begin
        if (take_load) begin
          frame_state_d = FrameLoad;
        end else if (discard_start) begin
          frame_state_d = FrameDiscard;
        end
      end
      FrameLoad: begin
        if (beat_accept && s_axis_tlast) begin
          frame_state_d = FrameIdle;
        end else if (load_abort || length_error) begin
          frame_state_d = FrameDiscard;
        end
      end
      FrameDiscard: begin
        if (beat_accept && s_axis_tlast) begin
          frame_state_d = FrameIdle;
        end
      end
      default: frame_state_d = FrameIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FrameIdle;
    end else begin
      frame_state_q <= frame_state_d;
    end
  end

  assign s_axis_tready = frame_state_q != FrameIdle;

  // ===========================================================================
  // Plane buffer
  // ===========================================================================

  // Earlier planes of a column wait here. The next column's first plane only
  // overwrites plane 0 at the end of the cycle in which the word is mapped.
  logic [NumPlanes-1:0][Lanes-1:0] plane_data_q;
  logic                            write_q;
  logic [     ColW-1:0]            write_column_q;

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : gen_plane
    always_ff @(posedge clk) begin
      if (load_beat && plane_q == PlanesW'(plane)) begin
        plane_data_q[plane] <= s_axis_tdata;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q        <= 1'b0;
      write_column_q <= '0;
    end else begin
      write_q <= load_beat && last_plane && !length_error;
      if (load_beat) begin
        write_column_q <= column_q;
      end
    end
  end

  // ===========================================================================
  // LLR mapping
  // ===========================================================================

  logic [Lanes-1:0] plane1_bits;
  logic [Lanes-1:0] plane2_bits;

  if (SoftInput) begin : gen_soft_index
    assign plane1_bits = plane_data_q[1] & {Lanes{job_last_plane_q >= PlanesW'(1)}};
    assign plane2_bits = plane_data_q[2] & {Lanes{job_last_plane_q >= PlanesW'(2)}};
  end else begin : gen_hard_index
    assign plane1_bits = '0;
    assign plane2_bits = '0;
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      ingest_banks_wr_data[lane].frozen = 1'b0;
      ingest_banks_wr_data[lane].post = job_llr_q[{
        plane2_bits[lane], plane1_bits[lane], plane_data_q[0][lane]
      }];
    end
  end

  assign ingest_banks_wr_en   = write_q;
  assign ingest_banks_wr_addr = write_column_q;
  assign ingest_banks_wr_mask = '1;
  assign ingest_banks_bank    = job_bank_q;

  // ===========================================================================
  // Initial syndrome
  // ===========================================================================

  logic                  walk_done;
  logic                  walk_perr;
  nyl_mem_e              walk_perr_mem;
  logic                  walk_clean;
  logic     [UnsatW-1:0] walk_unsat;

  nyl_ingest_walk #(
      .Lanes(Lanes)
  ) u_walk (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingest_walk_start      (load_end),
      .ingest_walk_code       (job_code_q),
      .ingest_walk_last_column(job_last_column_q),
      .ingest_walk_code_hdr   (job_code_hdr),
      .walk_ingest_done       (walk_done),
      .walk_ingest_perr       (walk_perr),
      .walk_ingest_perr_mem   (walk_perr_mem),
      .walk_ingest_clean      (walk_clean),
      .walk_ingest_unsat      (walk_unsat),
      .ingest_ct_rd_en        (ingest_ct_rd_en),
      .ingest_ct_rd_addr      (ingest_ct_rd_addr),
      .ct_ingest_rd_data      (ct_ingest_rd_data),
      .ct_ingest_rd_perr      (ct_ingest_rd_perr),
      .ingest_banks_rd_en     (ingest_banks_rd_en),
      .ingest_banks_rd_addr   (ingest_banks_rd_addr),
      .banks_ingest_rd_data   (banks_ingest_rd_data),
      .banks_ingest_rd_perr   (banks_ingest_rd_perr)
  );

  // ===========================================================================
  // Job state
  // ===========================================================================

  logic token_load;

  always_comb begin
    job_state_d = job_state_q;
    unique case (job_state_q)
      JobIdle: begin
        if (take_load) begin
          job_state_d = JobLoad;
        end else if (take_abort || take_flush) begin
          job_state_d = JobDone;
        end
      end
      JobLoad: begin
        if (load_abort || length_error) begin
          job_state_d = JobDone;
        end else if (load_end) begin
          job_state_d = JobWalk;
        end
      end
      JobWalk: begin
        if (walk_done) begin
          job_state_d = JobDone;
        end
      end
      JobDone: begin
        if (token_load) begin
          job_state_d = JobIdle;
        end
      end
      default: job_state_d = JobIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q <= JobIdle;
    end else begin
      job_state_q <= job_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_status_q <= StSuccess;
      job_mem_q    <= MemNone;
      job_clean_q  <= 1'b0;
      job_unsat_q  <= '0;
    end else if (ingest_jobq_job_ready) begin
      job_status_q <= take_abort ? StAborted : take_flush ? StInputError : StSuccess;
      job_mem_q    <= MemNone;
      job_clean_q  <= 1'b0;
      job_unsat_q  <= '0;
    end else if (load_abort) begin
      job_status_q <= StAborted;
    end else if (length_error) begin
      job_status_q <= StInputError;
    end else if (job_state_q == JobWalk && walk_done) begin
      if (walk_perr) begin
        job_status_q <= StParityError;
        job_mem_q    <= walk_perr_mem;
      end else begin
        job_clean_q <= walk_clean;
        job_unsat_q <= walk_unsat;
      end
    end
  end

  // ===========================================================================
  // Token
  // ===========================================================================

  logic       token_valid_q;
  nyl_token_t token_q;

  assign token_load = job_state_q == JobDone && (!token_valid_q || core_ingest_tok_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
    end else if (token_load) begin
      token_valid_q <= 1'b1;
    end else if (core_ingest_tok_ready) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (token_load) begin
      token_q.job        <= job_q;
      token_q.bank       <= job_bank_q;
      token_q.loaded     <= job_status_q == StSuccess;
      token_q.clean      <= job_clean_q;
      token_q.status     <= job_status_q;
      token_q.mem        <= job_mem_q;
      token_q.iterations <= '0;
      token_q.unsat      <= job_unsat_q;
    end
  end

  assign ingest_core_tok_valid = token_valid_q;
  assign ingest_core_tok       = token_q;

endmodule
