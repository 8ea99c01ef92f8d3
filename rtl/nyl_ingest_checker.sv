// =============================================================================
// nyl_ingest_checker.sv
// Assertions bound to nyl_ingest
// =============================================================================

module nyl_ingest_checker
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_axis_tvalid,
    input logic                       s_axis_tready,
    input logic           [Lanes-1:0] s_axis_tdata,
    input logic                       s_axis_tlast,
    input logic           [ TagW-1:0] s_axis_tid,
    input logic                       jobq_ingest_job_valid,
    input nyl_job_t                   jobq_ingest_job,
    input logic                       ingest_jobq_job_ready,
    input logic           [ TagW-1:0] ingest_jobq_lookup_tag,
    input logic                       jobq_ingest_tag_fenced,
    input logic                       ingest_jobq_fence_set_valid,
    input logic           [ TagW-1:0] ingest_jobq_fence_set_tag,
    input logic                       ingest_jobq_fence_clear_valid,
    input logic           [ TagW-1:0] ingest_jobq_fence_clear_tag,
    input logic                       ingest_jobq_unknown_frame,
    input nyl_code_hdr_t              jobq_code_hdr                [NumCodes],
    input logic                       ingest_ct_rd_en,
    input nyl_ct_addr_t               ingest_ct_rd_addr,
    input logic                       ingest_banks_claim_valid,
    input logic                       ingest_banks_claim_bank,
    input logic                       ingest_banks_bank,
    input logic                       ingest_banks_rd_en,
    input logic           [ ColW-1:0] ingest_banks_rd_addr,
    input logic                       ingest_banks_wr_en,
    input logic           [ ColW-1:0] ingest_banks_wr_addr,
    input logic           [Lanes-1:0] ingest_banks_wr_mask,
    input nyl_post_lane_t [Lanes-1:0] ingest_banks_wr_data,
    input logic                       out_ingest_release_valid,
    input logic                       out_ingest_release_bank,
    input logic                       ingest_core_tok_valid,
    input nyl_token_t                 ingest_core_tok,
    input logic                       core_ingest_tok_ready,
    // internal
    input logic           [      1:0] frame_state_q,
    input logic           [      1:0] frame_state_d,
    input logic           [      1:0] load_state_q,
    input logic           [      1:0] walk_state_q,
    input logic                       head_waiting,
    input logic                       armed_q,
    input logic                       take_flush,
    input logic                       discard_start,
    input logic           [ ColW-1:0] load_last_column_q,
    input logic           [CodeW-1:0] walk_code_q,
    input logic           [ ColW-1:0] walk_last_column_q
);

  localparam int unsigned NumBanks = 2;
  localparam logic [1:0] FrameLoad = 2'd1;
  localparam logic [1:0] FrameHold = 2'd3;
  localparam logic [1:0] LoadActive = 2'd1;
  localparam logic [1:0] WalkRun = 2'd1;

  // The walk holds for each column written into the other bank
  localparam int unsigned WalkBound = MaxEdges + MaxCols + 16;
  localparam int unsigned WalkCountW = $clog2(WalkBound + 2);

  // ===========================================================================
  // Reference state
  // ===========================================================================

  logic                             token_handshake;
  logic                             beat_handshake;
  logic [  NumBanks-1:0]            free_q;
  logic [  NumBanks-1:0]            owned_q;
  logic                             claim_expect_q;
  logic                             token_expect_q;
  logic                             in_frame_q;
  logic [           1:0]            taken_count_q;
  logic [           1:0][SlotW-1:0] taken_slot_q;
  logic [WalkCountW-1:0]            walk_cycles_q;

  logic                             check_active_q;

  // Assertions are enabled from the first cycle after reset by a flop. The
  // reset net also disables them, because a flop that starts in reset with
  // no falling edge keeps its random start value until the first clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_active_q <= 1'b0;
    end else begin
      check_active_q <= 1'b1;
    end
  end

  assign token_handshake = ingest_core_tok_valid && core_ingest_tok_ready;
  assign beat_handshake  = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q         <= '1;
      owned_q        <= '0;
      claim_expect_q <= 1'b0;
      token_expect_q <= 1'b0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (ingest_banks_claim_valid && ingest_banks_claim_bank == 1'(bank)) begin
          free_q[bank]  <= 1'b0;
          owned_q[bank] <= 1'b1;
        end else begin
          if (out_ingest_release_valid && out_ingest_release_bank == 1'(bank)) begin
            free_q[bank] <= 1'b1;
          end
          if (token_handshake && ingest_core_tok.bank == 1'(bank)) begin
            owned_q[bank] <= 1'b0;
          end
        end
      end
      if (ingest_banks_claim_valid) begin
        claim_expect_q <= !claim_expect_q;
      end
      if (token_handshake) begin
        token_expect_q <= !token_expect_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (beat_handshake) begin
      in_frame_q <= !s_axis_tlast;
    end
  end

  // Slots of taken jobs, oldest in entry 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count_q <= '0;
      taken_slot_q  <= '0;
    end else begin
      unique case ({
        ingest_jobq_job_ready, token_handshake
      })
        2'b10: begin
          taken_slot_q[taken_count_q[0]] <= jobq_ingest_job.slot;
          taken_count_q                  <= taken_count_q + 2'd1;
        end
        2'b01: begin
          taken_slot_q[0] <= taken_slot_q[1];
          taken_count_q   <= taken_count_q - 2'd1;
        end
        2'b11: begin
          if (taken_count_q == 2'd1) begin
            taken_slot_q[0] <= jobq_ingest_job.slot;
          end else begin
            taken_slot_q[0] <= taken_slot_q[1];
            taken_slot_q[1] <= jobq_ingest_job.slot;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_cycles_q <= '0;
    end else if (walk_state_q == WalkRun) begin
      if (walk_cycles_q != WalkCountW'(WalkBound + 1)) begin
        walk_cycles_q <= walk_cycles_q + WalkCountW'(1);
      end
    end else begin
      walk_cycles_q <= '0;
    end
  end

  // ===========================================================================
  // Derived checks
  // ===========================================================================

  logic           write_frozen_any;
  logic           write_floor_any;
  logic [EdgeW:0] code_entries;

  always_comb begin
    write_frozen_any = 1'b0;
    write_floor_any  = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      write_frozen_any = write_frozen_any || ingest_banks_wr_data[lane].frozen;
      write_floor_any  = write_floor_any || ingest_banks_wr_data[lane].post == nyl_post_t'(8'h80);
    end
  end

  always_comb begin
    code_entries = '0;
    for (int row = 0; row < MaxRows; row++) begin
      if (RowW'(row) < jobq_code_hdr[walk_code_q].rows) begin
        code_entries = code_entries + (EdgeW + 1)'(jobq_code_hdr[walk_code_q].degree[row]);
      end
    end
  end

  // ===========================================================================
  // Input stream
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("input TVALID dropped before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    s_axis_tvalid && !s_axis_tready
      |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tid
  ))
  else $error("input beat changed while waiting");

  assert property (@(posedge clk) !rst_n ##1 !check_active_q |-> !s_axis_tready)
  else $error("TREADY high in reset or in its first cycle after");

  // A frame starts only for a waiting job or a fenced tag
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    beat_handshake && !in_frame_q
      |-> $past(
      head_waiting || (jobq_ingest_tag_fenced && ingest_jobq_lookup_tag == s_axis_tid)
  ))
  else $error("frame accepted with no waiting job and no fence");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    (frame_state_q == FrameLoad) == (load_state_q == LoadActive))
  else $error("frame load and job load out of step");

  // ===========================================================================
  // Frame hand-over
  // ===========================================================================

  logic in_frame_next;
  logic head_ready;
  logic bank_free_next;

  // A held first beat counts as a frame in progress until it is resolved
  assign in_frame_next = (beat_handshake ? !s_axis_tlast : in_frame_q)
                      || frame_state_d == FrameHold;
  assign head_ready = head_waiting && !ingest_jobq_job_ready;
  assign bank_free_next = free_q[claim_expect_q]
                       || (out_ingest_release_valid && out_ingest_release_bank == claim_expect_q);

  // With a job waiting and its bank free, TREADY is high in the next cycle
  // whether or not a frame ends in this one
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    !in_frame_next && head_ready && bank_free_next |=> s_axis_tready)
  else $error("TREADY low between frames with a job waiting and a bank free");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_banks_claim_valid |-> free_q[ingest_banks_claim_bank])
  else $error("bank claimed while not FREE");

  // A first beat that names the waiting job takes it in its own cycle
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    beat_handshake && !in_frame_q && !armed_q && head_waiting && free_q[claim_expect_q]
      && s_axis_tid == jobq_ingest_job.desc.tag |-> ingest_jobq_job_ready)
  else $error("first beat of the waiting job did not take it");

  // Back-to-back frames, the second loading with no idle cycle
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    beat_handshake && s_axis_tlast ##1 beat_handshake && ingest_jobq_job_ready);

  // The same with a frame of the other bank loading while the walk runs
  c_load_during_walk :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    walk_state_q == WalkRun && ingest_banks_wr_en);

  // ===========================================================================
  // Jobs and fences
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_jobq_job_ready |-> jobq_ingest_job_valid)
  else $error("job taken while none is offered");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_jobq_job_ready |-> taken_count_q != 2'd2)
  else $error("third job taken with two tokens outstanding");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_jobq_fence_set_valid
      |-> $past(
      take_flush
  ) && ingest_jobq_fence_set_tag == $past(
      jobq_ingest_job.desc.tag
  ))
  else $error("fence set without a missing frame");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_jobq_fence_clear_valid
      |-> $past(
      discard_start && jobq_ingest_tag_fenced
  ) && ingest_jobq_fence_clear_tag == $past(
      ingest_jobq_lookup_tag
  ))
  else $error("fence cleared without a discarded frame");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q) ingest_jobq_unknown_frame |-> $past(
      discard_start
  ))
  else $error("unknown frame reported without a discard");

  // ===========================================================================
  // Banks
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_banks_claim_valid == ingest_jobq_job_ready)
  else $error("bank claim not paired with a taken job");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_banks_claim_valid
      |-> free_q[ingest_banks_claim_bank] && ingest_banks_claim_bank == claim_expect_q)
  else $error("bank claimed out of turn or while busy");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    out_ingest_release_valid
      |-> !free_q[out_ingest_release_bank] && !owned_q[out_ingest_release_bank])
  else $error("release of a bank that was not handed on");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_banks_wr_en || ingest_banks_rd_en |-> owned_q[ingest_banks_bank])
  else $error("bank access outside the owned bank");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_banks_wr_en
      |-> &ingest_banks_wr_mask && !write_frozen_any && !write_floor_any
          && ingest_banks_wr_addr <= load_last_column_q)
  else $error("bank write with bad mask, lane or address");

  // The walk reads only after the last column of its bank is written and
  // visible, and never in a cycle that writes
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_banks_rd_en
      |-> !ingest_banks_wr_en && !($past(
      ingest_banks_wr_en
  ) && $past(
      ingest_banks_bank
  ) == ingest_banks_bank) && ingest_banks_rd_addr <= walk_last_column_q)
  else $error("bank read overlaps the load or leaves the code");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_ct_rd_en
      |-> ingest_ct_rd_addr.code == walk_code_q
          && (EdgeW + 1)'(ingest_ct_rd_addr.entry) < code_entries)
  else $error("code table read past the code");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    walk_cycles_q <= WalkCountW'(WalkBound))
  else $error("initial syndrome walk overran its bound");

  // ===========================================================================
  // Tokens
  // ===========================================================================

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_core_tok_valid && !core_ingest_tok_ready
      |=> ingest_core_tok_valid && $stable(
      ingest_core_tok
  ))
  else $error("token changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    token_handshake
      |-> ingest_core_tok.bank == token_expect_q && taken_count_q != '0
          && ingest_core_tok.job.slot == taken_slot_q[0])
  else $error("token out of bank or job order");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_core_tok_valid |-> ingest_core_tok.iterations == '0
      && (ingest_core_tok.loaded == (ingest_core_tok.status == StSuccess)))
  else $error("token iterations or loaded flag wrong");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_core_tok_valid && ingest_core_tok.loaded
      |-> ingest_core_tok.mem == MemNone
          && ingest_core_tok.clean == (ingest_core_tok.unsat == '0))
  else $error("loaded token fields inconsistent");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_core_tok_valid && !ingest_core_tok.loaded
      |-> !ingest_core_tok.clean && ingest_core_tok.unsat == '0
          && (ingest_core_tok.status == StAborted || ingest_core_tok.status == StInputError
              || ingest_core_tok.status == StParityError))
  else $error("unloaded token fields inconsistent");

  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    ingest_core_tok_valid
      |-> (ingest_core_tok.status == StParityError)
          == (ingest_core_tok.mem == MemCodeB || ingest_core_tok.mem == MemPosterior))
  else $error("token memory code does not match its status");

  // Only the handshake and control fields are checked
  logic unused_inputs;
  assign unused_inputs = ^{s_axis_tdata, jobq_ingest_job.desc};

endmodule

bind nyl_ingest nyl_ingest_checker #(
    .Lanes(Lanes)
) u_ingest_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .s_axis_tvalid                (s_axis_tvalid),
    .s_axis_tready                (s_axis_tready),
    .s_axis_tdata                 (s_axis_tdata),
    .s_axis_tlast                 (s_axis_tlast),
    .s_axis_tid                   (s_axis_tid),
    .jobq_ingest_job_valid        (jobq_ingest_job_valid),
    .jobq_ingest_job              (jobq_ingest_job),
    .ingest_jobq_job_ready        (ingest_jobq_job_ready),
    .ingest_jobq_lookup_tag       (ingest_jobq_lookup_tag),
    .jobq_ingest_tag_fenced       (jobq_ingest_tag_fenced),
    .ingest_jobq_fence_set_valid  (ingest_jobq_fence_set_valid),
    .ingest_jobq_fence_set_tag    (ingest_jobq_fence_set_tag),
    .ingest_jobq_fence_clear_valid(ingest_jobq_fence_clear_valid),
    .ingest_jobq_fence_clear_tag  (ingest_jobq_fence_clear_tag),
    .ingest_jobq_unknown_frame    (ingest_jobq_unknown_frame),
    .jobq_code_hdr                (jobq_code_hdr),
    .ingest_ct_rd_en              (ingest_ct_rd_en),
    .ingest_ct_rd_addr            (ingest_ct_rd_addr),
    .ingest_banks_claim_valid     (ingest_banks_claim_valid),
    .ingest_banks_claim_bank      (ingest_banks_claim_bank),
    .ingest_banks_bank            (ingest_banks_bank),
    .ingest_banks_rd_en           (ingest_banks_rd_en),
    .ingest_banks_rd_addr         (ingest_banks_rd_addr),
    .ingest_banks_wr_en           (ingest_banks_wr_en),
    .ingest_banks_wr_addr         (ingest_banks_wr_addr),
    .ingest_banks_wr_mask         (ingest_banks_wr_mask),
    .ingest_banks_wr_data         (ingest_banks_wr_data),
    .out_ingest_release_valid     (out_ingest_release_valid),
    .out_ingest_release_bank      (out_ingest_release_bank),
    .ingest_core_tok_valid        (ingest_core_tok_valid),
    .ingest_core_tok              (ingest_core_tok),
    .core_ingest_tok_ready        (core_ingest_tok_ready),
    .frame_state_q                (frame_state_q),
    .frame_state_d                (frame_state_d),
    .load_state_q                 (load_state_q),
    .walk_state_q                 (walk_state_q),
    .head_waiting                 (head_waiting),
    .armed_q                      (armed_q),
    .take_flush                   (take_flush),
    .discard_start                (discard_start),
    .load_last_column_q           (load_last_column_q),
    .walk_code_q                  (walk_code_q),
    .walk_last_column_q           (walk_last_column_q)
);
