// =============================================================================
// nyl_trk_ctx_formal.sv
// Proof harness for held contexts, reads and lookups
// =============================================================================

module nyl_trk_ctx_formal
  import nyl_trk_pkg::*;
#(
    parameter bit TrackedTable = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             est_ctx_rd_valid,
    input logic             [  TrkCtxW-1:0] est_ctx_rd_ctx,
    input logic                             est_ctx_wr_valid,
    input logic             [  TrkCtxW-1:0] est_ctx_wr_ctx,
    input nyl_trk_ctx_t                     est_ctx_wr_word,
    input logic                             est_ctx_hold,
    input logic             [  TrkCtxW-1:0] est_ctx_hold_ctx,
    input logic                             est_push,
    input logic                             regs_ctx_cmd_valid,
    input nyl_trk_ctx_cmd_t                 regs_ctx_cmd,
    input logic                             lkp_valid,
    input logic             [  TrkCtxW-1:0] lkp_ctx,
    input logic             [  TrkCtxW-1:0] ctx,
    input logic             [TrkCtxWordW:0] table_word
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
  // Tracked context, any value held for the whole trace
  // ===========================================================================

  logic [TrkCtxW-1:0] ctx_q;

  always_ff @(posedge clk) begin
    ctx_q <= ctx;
  end

  always_comb begin
    if (!first_q) assume (ctx == ctx_q);
  end

  // ===========================================================================
  // Unit with free inputs
  // ===========================================================================

  logic             ctx_est_rd_ready;
  logic             ctx_est_rsp_valid;
  nyl_trk_ctx_rsp_t ctx_est_rsp;
  logic             ctx_regs_cmd_done;
  nyl_trk_ctx_rsp_t ctx_regs_rsp;
  logic             lkp_ready;
  logic             lkp_rsp_valid;
  nyl_trk_dac_t     lkp_rsp_offset;
  logic             lkp_rsp_error;

  nyl_trk_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .est_ctx_rd_valid  (est_ctx_rd_valid),
      .est_ctx_rd_ctx    (est_ctx_rd_ctx),
      .ctx_est_rd_ready  (ctx_est_rd_ready),
      .ctx_est_rsp_valid (ctx_est_rsp_valid),
      .ctx_est_rsp       (ctx_est_rsp),
      .est_ctx_wr_valid  (est_ctx_wr_valid),
      .est_ctx_wr_ctx    (est_ctx_wr_ctx),
      .est_ctx_wr_word   (est_ctx_wr_word),
      .est_ctx_hold      (est_ctx_hold),
      .est_ctx_hold_ctx  (est_ctx_hold_ctx),
      .regs_ctx_cmd_valid(regs_ctx_cmd_valid),
      .regs_ctx_cmd      (regs_ctx_cmd),
      .ctx_regs_cmd_done (ctx_regs_cmd_done),
      .ctx_regs_rsp      (ctx_regs_rsp),
      .lkp_valid         (lkp_valid),
      .lkp_ready         (lkp_ready),
      .lkp_ctx           (lkp_ctx),
      .lkp_rsp_valid     (lkp_rsp_valid),
      .lkp_rsp_offset    (lkp_rsp_offset),
      .lkp_rsp_error     (lkp_rsp_error)
  );

  // ===========================================================================
  // Estimator contract
  // ===========================================================================

  // The estimator holds the context from the cycle after its grant to its
  // record push (est_push, free), reads once per job before its hold, holds
  // a refused read, and writes only the held context in its push cycle
  logic               est_grant;
  logic               hold_q;
  logic [TrkCtxW-1:0] hold_ctx_q;
  logic               est_wait_q;
  logic [TrkCtxW-1:0] est_wait_ctx_q;

  assign est_grant = est_ctx_rd_valid & ctx_est_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q         <= 1'b0;
      hold_ctx_q     <= '0;
      est_wait_q     <= 1'b0;
      est_wait_ctx_q <= '0;
    end else begin
      hold_q         <= est_grant | (hold_q & ~est_push);
      est_wait_q     <= est_ctx_rd_valid & ~ctx_est_rd_ready;
      est_wait_ctx_q <= est_ctx_rd_ctx;
      if (est_grant) begin
        hold_ctx_q <= est_ctx_rd_ctx;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (est_ctx_hold == hold_q);
      if (hold_q) assume (est_ctx_hold_ctx == hold_ctx_q);
      if (est_ctx_rd_valid) assume (!hold_q);
      if (est_wait_q) assume (est_ctx_rd_valid && est_ctx_rd_ctx == est_wait_ctx_q);
      if (est_ctx_wr_valid) assume (hold_q && est_push && est_ctx_wr_ctx == hold_ctx_q);
    end
  end

  // ===========================================================================
  // Register command contract
  // ===========================================================================

  // One command at a time, with its fields held until its done
  logic             cmd_out_q;
  nyl_trk_ctx_cmd_t cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_out_q <= 1'b0;
    end else begin
      cmd_out_q <= regs_ctx_cmd_valid | (cmd_out_q & ~ctx_regs_cmd_done);
    end
  end

  always_ff @(posedge clk) begin
    cmd_q <= regs_ctx_cmd;
  end

  always_comb begin
    if (rst_n) begin
      if (regs_ctx_cmd_valid) assume (!cmd_out_q);
      if (cmd_out_q && !regs_ctx_cmd_valid) assume (regs_ctx_cmd == cmd_q);
    end
  end

  // ===========================================================================
  // Words seen by reads of the tracked context
  // ===========================================================================

  // Only with the stand-in table, whose tracked word the invariant reads.
  // A read sees every write that landed before its table read, and a write
  // in the cycle of the read too.
  if (TrackedTable) begin : g_data
    localparam int unsigned RoundW = TrkOffsetW + 1;
    localparam int unsigned StepW = RoundW - TrkFracW;
    localparam logic signed [StepW-1:0] DacMax = StepW'((1 << (TrkDacW - 1)) - 1);
    localparam logic signed [StepW-1:0] DacMin = -StepW'(1 << (TrkDacW - 1));

    typedef struct packed {
      logic         written;
      logic         valid;
      nyl_trk_ctx_t word;
    } expect_t;

    logic                            write_tracked;
    logic                            land_tracked;
    expect_t                         shadow_q;
    expect_t                         shadow;
    logic                            shadow_parity;
    logic         [TrkLookupLat-1:0] lkp_tracked_q;
    expect_t                         lkp_expect_q  [TrkLookupLat];
    logic         [             1:0] est_tracked_q;
    expect_t                         est_expect_q  [           2];
    logic                            apb_tracked_q;
    expect_t                         apb_expect_q;
    logic signed  [      RoundW-1:0] rounded;
    logic signed  [       StepW-1:0] step;
    nyl_trk_dac_t                    expect_offset;

    assign write_tracked = u_ctx.wr_en && u_ctx.wr_ctx == ctx;
    assign land_tracked  = u_ctx.apb_wr_land && regs_ctx_cmd.ctx == ctx;

    always_comb begin
      shadow = shadow_q;
      if (write_tracked) begin
        shadow.written = 1'b1;
        shadow.word    = u_ctx.wr_word;
      end
      if (land_tracked) begin
        shadow.valid = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q      <= '0;
        lkp_tracked_q <= '0;
        est_tracked_q <= '0;
        apb_tracked_q <= 1'b0;
      end else begin
        shadow_q      <= shadow;
        lkp_tracked_q <= {lkp_tracked_q[TrkLookupLat-2:0], u_ctx.lkp_take && lkp_ctx == ctx};
        est_tracked_q <= {est_tracked_q[0], u_ctx.est_rd_grant && est_ctx_rd_ctx == ctx};
        apb_tracked_q <= u_ctx.apb_rd_take && regs_ctx_cmd.ctx == ctx;
      end
    end

    always_ff @(posedge clk) begin
      lkp_expect_q[0] <= shadow;
      for (int stage = 1; stage < TrkLookupLat; stage++) begin
        lkp_expect_q[stage] <= lkp_expect_q[stage-1];
      end
      est_expect_q[0] <= shadow;
      est_expect_q[1] <= est_expect_q[0];
      apb_expect_q    <= shadow;
    end

    // Round half up, then saturate
    assign rounded = RoundW'(lkp_expect_q[TrkLookupLat-1].word.offset) +
        RoundW'(1 << (TrkFracW - 1));
    assign step = StepW'(rounded >>> TrkFracW);

    always_comb begin
      if (step > DacMax) begin
        expect_offset = TrkDacW'(DacMax);
      end else if (step < DacMin) begin
        expect_offset = TrkDacW'(DacMin);
      end else begin
        expect_offset = TrkDacW'(step);
      end
    end

    nyl_ram_parity #(
        .Width  (TrkCtxWordW),
        .Granule(TrkCtxWordW)
    ) u_parity (
        .wr_data  (shadow_q.word),
        .wr_parity(shadow_parity),
        .rd_data  ('0),
        .rd_parity(1'b0),
        .rd_perr  ()
    );

    always_comb begin
      if (rst_n) begin
        p_lookup_word :
        assert (!(lkp_rsp_valid && lkp_tracked_q[TrkLookupLat-1]) ||
                (lkp_rsp_error == !lkp_expect_q[TrkLookupLat-1].valid &&
                 lkp_rsp_offset == (lkp_expect_q[TrkLookupLat-1].valid ? expect_offset : '0)));

        p_est_word :
        assert (!(ctx_est_rsp_valid && est_tracked_q[1]) ||
                (ctx_est_rsp.valid == est_expect_q[1].valid &&
                 (!est_expect_q[1].written ||
                  (ctx_est_rsp.word == est_expect_q[1].word && !ctx_est_rsp.perr))));

        p_apb_word :
        assert (!(ctx_regs_cmd_done && apb_tracked_q) ||
                (ctx_regs_rsp.valid == apb_expect_q.valid &&
                 (!apb_expect_q.written ||
                  (ctx_regs_rsp.word == apb_expect_q.word && !ctx_regs_rsp.perr))));

        h_table :
        assert (!shadow_q.written || (u_ctx.u_table.tracked_q.data == shadow_q.word &&
                                      u_ctx.u_table.tracked_q.parity == shadow_parity));

        h_valid :
        assert (u_ctx.valid_q[ctx] == shadow_q.valid && (!shadow_q.valid || shadow_q.written));
      end
    end

    always_comb begin
      if (rst_n) begin
        c_lookup_meets_write : cover (u_ctx.lkp_take && lkp_ctx == ctx && land_tracked);
        c_lookup_word : cover (lkp_rsp_valid && lkp_tracked_q[TrkLookupLat-1] && !lkp_rsp_error);
      end
    end
  end else begin : g_no_data
    logic unused_table_word;
    assign unused_table_word = ^table_word;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  nyl_trk_ctx_props u_props (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx               (ctx),
      .est_ctx_rd_valid  (est_ctx_rd_valid),
      .est_ctx_rd_ctx    (est_ctx_rd_ctx),
      .ctx_est_rd_ready  (ctx_est_rd_ready),
      .est_ctx_wr_valid  (est_ctx_wr_valid),
      .est_ctx_hold      (est_ctx_hold),
      .est_ctx_hold_ctx  (est_ctx_hold_ctx),
      .hold_q            (hold_q),
      .regs_ctx_cmd_valid(regs_ctx_cmd_valid),
      .regs_ctx_cmd      (regs_ctx_cmd),
      .ctx_regs_cmd_done (ctx_regs_cmd_done),
      .cmd_out_q         (cmd_out_q),
      .lkp_valid         (lkp_valid),
      .lkp_ready         (lkp_ready),
      .lkp_rsp_valid     (lkp_rsp_valid),
      .cmd_wait_q        (u_ctx.cmd_wait_q),
      .cmd_done_q        (u_ctx.cmd_done_q),
      .apb_wr_wait       (u_ctx.apb_wr_wait),
      .apb_wr_land       (u_ctx.apb_wr_land),
      .apb_rd_take       (u_ctx.apb_rd_take),
      .wr_en             (u_ctx.wr_en),
      .wr_ctx            (u_ctx.wr_ctx),
      .wr_word           (u_ctx.wr_word),
      .rd_lkp_q          (u_ctx.rd_lkp_q),
      .lkp_word_valid_q  (u_ctx.lkp_word_valid_q)
  );

endmodule

// =============================================================================
// Tracked context and lookup properties
// =============================================================================

module nyl_trk_ctx_props
  import nyl_trk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic             [TrkCtxW-1:0] ctx,
    input logic                           est_ctx_rd_valid,
    input logic             [TrkCtxW-1:0] est_ctx_rd_ctx,
    input logic                           ctx_est_rd_ready,
    input logic                           est_ctx_wr_valid,
    input logic                           est_ctx_hold,
    input logic             [TrkCtxW-1:0] est_ctx_hold_ctx,
    input logic                           hold_q,
    input logic                           regs_ctx_cmd_valid,
    input nyl_trk_ctx_cmd_t               regs_ctx_cmd,
    input logic                           ctx_regs_cmd_done,
    input logic                           cmd_out_q,
    input logic                           lkp_valid,
    input logic                           lkp_ready,
    input logic                           lkp_rsp_valid,
    input logic                           cmd_wait_q,
    input logic                           cmd_done_q,
    input logic                           apb_wr_wait,
    input logic                           apb_wr_land,
    input logic                           apb_rd_take,
    input logic                           wr_en,
    input logic             [TrkCtxW-1:0] wr_ctx,
    input nyl_trk_ctx_t                   wr_word,
    input logic                           rd_lkp_q,
    input logic                           lkp_word_valid_q
);

  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] CountMax = '1;

  // ===========================================================================
  // Tracked context
  // ===========================================================================

  logic est_grant;
  logic grant_tracked;
  logic held_tracked;
  logic land_tracked;
  logic wait_tracked;
  logic request_start;
  logic first_write_q;
  logic first_landed_q;
  logic held_write_q;

  assign est_grant     = est_ctx_rd_valid & ctx_est_rd_ready;
  assign grant_tracked = est_grant && est_ctx_rd_ctx == ctx;
  assign held_tracked  = est_ctx_hold && est_ctx_hold_ctx == ctx;
  assign land_tracked  = apb_wr_land && regs_ctx_cmd.ctx == ctx;
  assign wait_tracked  = apb_wr_wait && regs_ctx_cmd.ctx == ctx;

  // First cycle of an estimator read of the tracked context
  logic request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= 1'b0;
    end else begin
      request_q <= est_ctx_rd_valid && est_ctx_rd_ctx == ctx && !est_grant;
    end
  end

  assign request_start = est_ctx_rd_valid && est_ctx_rd_ctx == ctx && !request_q;

  // A write waiting at the request, and whether it has landed since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_write_q  <= 1'b0;
      first_landed_q <= 1'b0;
      held_write_q   <= 1'b0;
    end else begin
      if (request_start) begin
        first_write_q  <= wait_tracked & ~land_tracked;
        first_landed_q <= land_tracked;
      end else if (land_tracked) begin
        first_write_q  <= 1'b0;
        first_landed_q <= first_write_q;
      end else if (grant_tracked) begin
        first_landed_q <= 1'b0;
      end
      held_write_q <= (held_tracked & wait_tracked) | (held_write_q & ~land_tracked);
    end
  end

  // ===========================================================================
  // Command age
  // ===========================================================================

  logic [1:0] cmd_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_age_q <= '0;
    end else if (regs_ctx_cmd_valid) begin
      cmd_age_q <= 2'd1;
    end else if (cmd_out_q && cmd_age_q != '1) begin
      cmd_age_q <= cmd_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Lookup wait and response
  // ===========================================================================

  logic                    lkp_take;
  logic                    lkp_stall;
  logic [             1:0] port_reads;
  logic [      CountW-1:0] stall_count;
  logic [      CountW-1:0] read_count;
  logic [      CountW-1:0] stall_count_q;
  logic [      CountW-1:0] read_count_q;
  logic [TrkLookupLat-1:0] take_q;
  logic                    up_q;

  assign lkp_take   = lkp_valid & lkp_ready;
  assign lkp_stall  = lkp_valid & ~lkp_ready & up_q;
  assign port_reads = 2'(est_grant) + 2'(apb_rd_take);

  // Saturating, and cleared when the lookup is taken or withdrawn
  always_comb begin
    stall_count = (lkp_stall && stall_count_q != CountMax) ? stall_count_q + 1'b1 : stall_count_q;
    if ({1'b0, read_count_q} + CountW'(port_reads) > {1'b0, CountMax}) begin
      read_count = CountMax;
    end else begin
      read_count = read_count_q + CountW'(port_reads);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
      read_count_q  <= '0;
      take_q        <= '0;
      up_q          <= 1'b0;
    end else begin
      if (lkp_take || !lkp_valid) begin
        stall_count_q <= '0;
        read_count_q  <= '0;
      end else begin
        stall_count_q <= stall_count;
        read_count_q  <= read_count;
      end
      take_q <= {take_q[TrkLookupLat-2:0], lkp_take};
      up_q   <= 1'b1;
    end
  end

  // ===========================================================================
  // Atomicity, commands and lookups
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // No APB write lands on a context from the estimator's grant to its push
      p_hold_no_land : assert (!(land_tracked && (grant_tracked || held_tracked)));

      // A write waiting at the estimator's request lands first, in the
      // request cycle, because the estimator neither holds nor writes then
      p_waiting_write_first : assert (!(grant_tracked && (wait_tracked || first_write_q)));

      p_waiting_write_lands :
      assert (!(est_ctx_rd_valid && est_ctx_rd_ctx == ctx && wait_tracked) || land_tracked);

      // A landing write is a table write of the command
      p_land_writes :
      assert (!apb_wr_land || (wr_en && wr_ctx == regs_ctx_cmd.ctx &&
                               wr_word == regs_ctx_cmd.word && !est_ctx_wr_valid));

      // Every command keeps waiting until its done, which comes once
      p_done_once : assert (!ctx_regs_cmd_done || cmd_out_q);

      p_command_kept : assert (!cmd_out_q || (ctx_regs_cmd_done != cmd_wait_q));

      // A write waits only for the estimator's write or hold of its context
      p_write_waits_for_hold :
      assert (!(apb_wr_wait && !est_ctx_wr_valid &&
                !(est_ctx_hold && est_ctx_hold_ctx == regs_ctx_cmd.ctx)) || apb_wr_land);

      // A read command loses the port to at most one estimator read
      p_read_done_bound :
      assert (!(cmd_out_q && !regs_ctx_cmd.write && cmd_age_q == 2'd2) || ctx_regs_cmd_done);

      // Each cycle a lookup waits is a cycle of an estimator or APB read
      p_lookup_wait : assert (stall_count <= read_count);

      p_lookup_latency : assert (lkp_rsp_valid == take_q[TrkLookupLat-1]);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_held_write_lands : cover (land_tracked && held_write_q && !held_tracked);
      c_write_first : cover (grant_tracked && first_landed_q);
      c_lookup_stalled_twice : cover (lkp_take && stall_count_q == CountW'(2));
      c_read_after_est : cover (ctx_regs_cmd_done && !regs_ctx_cmd.write && cmd_age_q == 2'd2);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      h_lookup_pipe : assert (take_q[0] == rd_lkp_q && take_q[1] == lkp_word_valid_q);

      h_command : assert (cmd_out_q == (cmd_wait_q || cmd_done_q) && !(cmd_wait_q && cmd_done_q));

      h_command_age : assert (!cmd_out_q || cmd_age_q != '0);

      h_read_wait : assert (!(cmd_wait_q && !regs_ctx_cmd.write) || (hold_q && cmd_age_q == 2'd1));

      h_first_write : assert (!first_write_q);

      h_lookup_counts : assert (stall_count_q <= read_count_q);
    end
  end

endmodule
