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
    FrameDiscard = 2'd2,
    FrameHold    = 2'd3
  } frame_state_e;

  typedef enum logic [1:0] {
    LoadIdle    = 2'd0,
    LoadActive  = 2'd1,
    LoadPending = 2'd2
  } load_state_e;

  typedef enum logic [1:0] {
    WalkIdle = 2'd0,
    WalkRun  = 2'd1,
    WalkDone = 2'd2
  } walk_state_e;

  frame_state_e                frame_state_q;
  frame_state_e                frame_state_d;
  load_state_e                 load_state_q;
  load_state_e                 load_state_d;
  walk_state_e                 walk_state_q;
  walk_state_e                 walk_state_d;

  // ===========================================================================
  // Bank alternation
  // ===========================================================================

  logic         [NumBanks-1:0] bank_free_q;
  logic                        bank_next_q;
  logic                        bank_claim;
  logic                        bank_release_next;
  logic                        bank_free_next;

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

  assign bank_release_next = out_ingest_release_valid && out_ingest_release_bank == bank_next_q;
  assign bank_free_next = bank_free_q[bank_next_q] || bank_release_next;

  assign ingest_banks_claim_valid = bank_claim;
  assign ingest_banks_claim_bank = bank_next_q;

  // ===========================================================================
  // Oldest job
  // ===========================================================================

  logic               head_aborted;
  logic               head_waiting;
  logic               job_free;
  logic [   ColW-1:0] head_cols;
  logic [PlanesW-1:0] head_last_plane;

  assign head_aborted    = jobq_ingest_job_valid && jobq_abort[jobq_ingest_job.slot];
  assign head_waiting    = jobq_ingest_job_valid && !jobq_abort[jobq_ingest_job.slot];
  assign job_free        = load_state_q == LoadIdle && bank_free_q[bank_next_q];
  assign head_cols       = jobq_code_hdr[jobq_ingest_job.desc.code].cols;

  // Builds without soft input take one plane whatever the descriptor says
  assign head_last_plane = SoftInput ? jobq_ingest_job.desc.planes - PlanesW'(1) : '0;

  // ===========================================================================
  // First beat
  // ===========================================================================

  // TREADY is raised between frames while the oldest job waits and can be
  // taken, before the first beat is seen. A first beat whose TID names that
  // job loads it in the cycle it is accepted. Any other first beat is held
  // while its tag is looked up. With no job ready, TREADY stays low and the
  // waiting beat's tag is looked up instead, as a probe.
  logic            frame_idle;
  logic            beat_accept;
  logic            first_accept;
  logic            armed_q;
  logic            beat_tid_match;
  logic            fast_take;
  logic            fast_hold;
  logic            armed_discard;
  logic [TagW-1:0] tag_q;
  logic            probe_q;
  logic            probe_ready;
  logic            hold_active;
  logic            hold_last_q;
  logic            tag_head_match;

  assign frame_idle     = frame_state_q == FrameIdle;
  assign beat_accept    = s_axis_tvalid && s_axis_tready;
  assign first_accept   = frame_idle && beat_accept;
  assign beat_tid_match = s_axis_tid == jobq_ingest_job.desc.tag;
  assign fast_take      = first_accept && !armed_q && beat_tid_match && head_waiting && job_free;
  assign fast_hold      = first_accept && !armed_q && !fast_take;
  assign armed_discard  = first_accept && armed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (frame_idle && s_axis_tvalid) begin
      tag_q <= s_axis_tid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_q     <= 1'b0;
      hold_last_q <= 1'b0;
    end else begin
      probe_q <= frame_idle && s_axis_tvalid && !s_axis_tready;
      if (fast_hold) begin
        hold_last_q <= s_axis_tlast;
      end
    end
  end

  // The beat is stable while it waits, so the registered TID is its own tag
  assign probe_ready            = frame_idle && probe_q && s_axis_tvalid && !s_axis_tready;
  assign hold_active            = frame_state_q == FrameHold;
  assign tag_head_match         = head_waiting && tag_q == jobq_ingest_job.desc.tag;
  assign ingest_jobq_lookup_tag = tag_q;

  // ===========================================================================
  // Frame decisions
  // ===========================================================================

  logic hold_take;
  logic hold_discard;
  logic probe_discard;
  logic take_abort;
  logic take_load;
  logic take_flush;
  logic discard_start;

  assign hold_take = hold_active && tag_head_match && job_free;
  assign hold_discard = hold_active && !jobq_ingest_tag_waiting;
  assign probe_discard = probe_ready && !jobq_ingest_tag_waiting
                      && (jobq_ingest_tag_fenced || head_waiting);

  assign take_abort = head_aborted && job_free;
  assign take_load = fast_take || hold_take;
  assign take_flush    = (probe_ready || hold_active) && jobq_ingest_tag_waiting && head_waiting
                      && !tag_head_match && job_free;
  assign discard_start = probe_discard || hold_discard;

  assign ingest_jobq_job_ready = take_abort || take_load || take_flush;
  assign bank_claim = ingest_jobq_job_ready;

  // A probe that finds a tag to discard raises TREADY for the next cycle only.
  // The beat cannot be withdrawn, so it is the one accepted then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= probe_discard;
    end
  end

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
        fence_clear_tag_q <= tag_q;
      end
    end
  end

  assign ingest_jobq_fence_set_valid   = fence_set_q;
  assign ingest_jobq_fence_set_tag     = fence_set_tag_q;
  assign ingest_jobq_fence_clear_valid = fence_clear_q;
  assign ingest_jobq_fence_clear_tag   = fence_clear_tag_q;
  assign ingest_jobq_unknown_frame     = unknown_frame_q;

  // ===========================================================================
  // Load context
  // ===========================================================================

  nyl_job_t                  load_job_q;
  logic        [  CodeW-1:0] load_code_q;
  logic                      load_bank_q;
  logic        [   ColW-1:0] load_last_column_q;
  logic        [PlanesW-1:0] load_last_plane_q;
  nyl_post_t   [ NumLlr-1:0] load_llr_q;
  nyl_status_e               load_status_q;
  nyl_status_e               load_status_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_job_q <= '0;
    end else if (ingest_jobq_job_ready) begin
      load_job_q <= jobq_ingest_job;
    end
  end

  // LLR table
  always_ff @(posedge clk) begin
    if (ingest_jobq_job_ready) begin
      for (int entry = 0; entry < NumLlr; entry++) begin
        // The table entry -128 is read as -127 to keep posteriors symmetric
        if (jobq_ingest_job.desc.llr[entry] == LlrW'(8'h80)) begin
          load_llr_q[entry] <= nyl_post_t'(-PostMax);
        end else begin
          load_llr_q[entry] <= nyl_post_t'(jobq_ingest_job.desc.llr[entry]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_code_q        <= '0;
      load_bank_q        <= 1'b0;
      load_last_column_q <= '0;
      load_last_plane_q  <= '0;
    end else if (ingest_jobq_job_ready) begin
      load_code_q        <= jobq_ingest_job.desc.code;
      load_bank_q        <= bank_next_q;
      load_last_column_q <= head_cols - ColW'(1);
      load_last_plane_q  <= head_last_plane;
    end
  end

  // ===========================================================================
  // Beat accounting
  // ===========================================================================

  // The first beat is counted in the cycle its job is taken, so its limits
  // come from the offered job rather than the load context
  logic               load_active;
  logic               load_abort;
  logic               load_beat;
  logic               beat_last;
  logic               last_plane;
  logic               last_beat;
  logic               length_error;
  logic               load_finish;
  logic [   ColW-1:0] column_q;
  logic [PlanesW-1:0] plane_q;
  logic               first_beat;
  logic [   ColW-1:0] limit_column;
  logic [PlanesW-1:0] limit_plane;

  assign load_active  = frame_state_q == FrameLoad;
  assign first_beat   = frame_idle || hold_active;
  assign load_abort   = load_active && jobq_abort[load_job_q.slot];
  assign load_beat    = take_load || (load_active && beat_accept && !load_abort);
  assign beat_last    = hold_active ? hold_last_q : s_axis_tlast;
  assign limit_column = first_beat ? head_cols - ColW'(1) : load_last_column_q;
  assign limit_plane  = first_beat ? head_last_plane : load_last_plane_q;
  assign last_plane   = plane_q == limit_plane;
  assign last_beat    = last_plane && column_q == limit_column;
  assign length_error = load_beat && (beat_last != last_beat);
  assign load_finish  = (load_beat && (beat_last || last_beat)) || load_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_q <= '0;
      plane_q  <= '0;
    end else if (frame_state_d != FrameLoad) begin
      column_q <= '0;
      plane_q  <= '0;
    end else if (load_beat) begin
      column_q <= last_plane ? column_q + ColW'(1) : column_q;
      plane_q  <= last_plane ? '0 : plane_q + PlanesW'(1);
    end
  end

  always_comb begin
    load_status_d = load_status_q;
    if (ingest_jobq_job_ready) begin
      if (take_abort) begin
        load_status_d = StAborted;
      end else if (take_flush || length_error) begin
        load_status_d = StInputError;
      end else begin
        load_status_d = StSuccess;
      end
    end else if (load_abort) begin
      load_status_d = StAborted;
    end else if (length_error) begin
      load_status_d = StInputError;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_status_q <= StSuccess;
    end else begin
      load_status_q <= load_status_d;
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  frame_state_e load_next;

  assign load_next = beat_last ? FrameIdle : length_error ? FrameDiscard : FrameLoad;

  always_comb begin
    frame_state_d = frame_state_q;
    unique case (frame_state_q)
      FrameIdle: begin
        if (armed_discard) begin
          frame_state_d = s_axis_tlast ? FrameIdle : FrameDiscard;
        end else if (fast_take) begin
          frame_state_d = load_next;
        end else if (fast_hold) begin
          frame_state_d = FrameHold;
        end
      end
      FrameHold: begin
        if (hold_take) begin
          frame_state_d = load_next;
        end else if (hold_discard) begin
          frame_state_d = hold_last_q ? FrameIdle : FrameDiscard;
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

  // ===========================================================================
  // Input ready
  // ===========================================================================

  // Registered, so no input port reaches TREADY in the same cycle. A take in
  // this cycle moves the offered job and the bank turn, so it clears the
  // first-beat ready for one cycle.
  logic first_ready_next;
  logic ready_q;

  assign first_ready_next = head_waiting && !ingest_jobq_job_ready && bank_free_next
                         && load_state_d == LoadIdle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      unique case (frame_state_d)
        FrameLoad, FrameDiscard: ready_q <= 1'b1;
        FrameIdle:               ready_q <= first_ready_next || probe_discard;
        default:                 ready_q <= 1'b0;
      endcase
    end
  end

  assign s_axis_tready = ready_q;

  // ===========================================================================
  // Plane buffer
  // ===========================================================================

  // Earlier planes of a column wait here. The next column's first plane only
  // overwrites plane 0 at the end of the cycle in which the word is mapped.
  // A held first beat stays in plane 0 until its job is taken.
  logic [NumPlanes-1:0][Lanes-1:0] plane_data_q;
  logic                            beat_capture;
  logic                            write_q;
  logic [     ColW-1:0]            write_column_q;

  assign beat_capture = beat_accept && (frame_idle || load_active);

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : gen_plane
    always_ff @(posedge clk) begin
      if (beat_capture && plane_q == PlanesW'(plane)) begin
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

  // The load context still belongs to the written column's job, because a
  // take only replaces it at the end of the write cycle
  logic [Lanes-1:0] plane1_bits;
  logic [Lanes-1:0] plane2_bits;

  if (SoftInput) begin : gen_soft_index
    assign plane1_bits = plane_data_q[1] & {Lanes{load_last_plane_q >= PlanesW'(1)}};
    assign plane2_bits = plane_data_q[2] & {Lanes{load_last_plane_q >= PlanesW'(2)}};
  end else begin : gen_hard_index
    assign plane1_bits = '0;
    assign plane2_bits = '0;
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      ingest_banks_wr_data[lane].frozen = 1'b0;
      ingest_banks_wr_data[lane].post = load_llr_q[{
        plane2_bits[lane], plane1_bits[lane], plane_data_q[0][lane]
      }];
    end
  end

  assign ingest_banks_wr_en   = write_q;
  assign ingest_banks_wr_addr = write_column_q;
  assign ingest_banks_wr_mask = '1;

  // ===========================================================================
  // Walk context
  // ===========================================================================

  nyl_job_t                   walk_job_q;
  logic          [ CodeW-1:0] walk_code_q;
  logic                       walk_bank_q;
  logic          [  ColW-1:0] walk_last_column_q;
  nyl_status_e                walk_status_q;
  nyl_mem_e                   walk_mem_q;
  logic                       walk_clean_q;
  logic          [UnsatW-1:0] walk_unsat_q;
  logic                       walk_accept;
  logic                       walk_move;
  logic                       walk_start;
  nyl_code_hdr_t              walk_code_hdr;

  assign walk_accept = walk_state_q == WalkIdle;
  assign walk_move     = walk_accept && ((load_state_q == LoadActive && load_finish)
                                      || load_state_q == LoadPending);
  assign walk_start = walk_move && load_status_d == StSuccess;
  assign walk_code_hdr = jobq_code_hdr[walk_code_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_job_q <= '0;
    end else if (walk_move) begin
      walk_job_q <= load_job_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_code_q        <= '0;
      walk_bank_q        <= 1'b0;
      walk_last_column_q <= '0;
    end else if (walk_move) begin
      walk_code_q        <= load_code_q;
      walk_bank_q        <= load_bank_q;
      walk_last_column_q <= load_last_column_q;
    end
  end

  // The walk reads the bank through the same port that loads the other bank,
  // so it holds for a cycle whenever a column is written
  assign ingest_banks_bank = write_q ? load_bank_q : walk_bank_q;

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
      .ingest_walk_start      (walk_start),
      .ingest_walk_hold       (write_q),
      .ingest_walk_code       (walk_code_q),
      .ingest_walk_last_column(walk_last_column_q),
      .ingest_walk_code_hdr   (walk_code_hdr),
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
  // Job states
  // ===========================================================================

  logic token_load;

  always_comb begin
    load_state_d = load_state_q;
    unique case (load_state_q)
      LoadIdle: begin
        if (take_load) begin
          load_state_d = load_finish ? LoadPending : LoadActive;
        end else if (take_abort || take_flush) begin
          load_state_d = LoadPending;
        end
      end
      LoadActive: begin
        if (load_finish) begin
          load_state_d = walk_accept ? LoadIdle : LoadPending;
        end
      end
      LoadPending: begin
        if (walk_accept) begin
          load_state_d = LoadIdle;
        end
      end
      default: load_state_d = LoadIdle;
    endcase
  end

  always_comb begin
    walk_state_d = walk_state_q;
    unique case (walk_state_q)
      WalkIdle: begin
        if (walk_start) begin
          walk_state_d = WalkRun;
        end else if (walk_move) begin
          walk_state_d = WalkDone;
        end
      end
      WalkRun: begin
        if (walk_done) begin
          walk_state_d = WalkDone;
        end
      end
      WalkDone: begin
        if (token_load) begin
          walk_state_d = WalkIdle;
        end
      end
      default: walk_state_d = WalkIdle;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LoadIdle;
      walk_state_q <= WalkIdle;
    end else begin
      load_state_q <= load_state_d;
      walk_state_q <= walk_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_status_q <= StSuccess;
      walk_mem_q    <= MemNone;
      walk_clean_q  <= 1'b0;
      walk_unsat_q  <= '0;
    end else if (walk_move) begin
      walk_status_q <= load_status_d;
      walk_mem_q    <= MemNone;
      walk_clean_q  <= 1'b0;
      walk_unsat_q  <= '0;
    end else if (walk_state_q == WalkRun && walk_done) begin
      if (walk_perr) begin
        walk_status_q <= StParityError;
        walk_mem_q    <= walk_perr_mem;
      end else begin
        walk_clean_q <= walk_clean;
        walk_unsat_q <= walk_unsat;
      end
    end
  end

  // ===========================================================================
  // Token
  // ===========================================================================

  logic       token_valid_q;
  nyl_token_t token_q;

  assign token_load = walk_state_q == WalkDone && (!token_valid_q || core_ingest_tok_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= 1'b0;
    end else if (token_load) begin
      token_valid_q <= 1'b1;
    end else if (core_ingest_tok_ready) begin
      token_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else if (token_load) begin
      token_q.job        <= walk_job_q;
      token_q.bank       <= walk_bank_q;
      token_q.loaded     <= walk_status_q == StSuccess;
      token_q.clean      <= walk_clean_q;
      token_q.status     <= walk_status_q;
      token_q.mem        <= walk_mem_q;
      token_q.iterations <= '0;
      token_q.unsat      <= walk_unsat_q;
    end
  end

  assign ingest_core_tok_valid = token_valid_q;
  assign ingest_core_tok       = token_q;

endmodule
