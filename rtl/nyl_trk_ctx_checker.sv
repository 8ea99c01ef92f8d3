// =============================================================================
// nyl_trk_ctx_checker.sv
// Assertions for the context table and lookups
// =============================================================================

module nyl_trk_ctx_checker
  import nyl_trk_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // Unit ports
    input logic                               est_ctx_rd_valid,
    input logic             [    TrkCtxW-1:0] est_ctx_rd_ctx,
    input logic                               ctx_est_rd_ready,
    input logic                               ctx_est_rsp_valid,
    input logic                               est_ctx_wr_valid,
    input logic                               est_ctx_hold,
    input logic             [    TrkCtxW-1:0] est_ctx_hold_ctx,
    input logic                               regs_ctx_cmd_valid,
    input nyl_trk_ctx_cmd_t                   regs_ctx_cmd,
    input logic                               ctx_regs_cmd_done,
    input logic                               lkp_ready,
    input logic                               lkp_rsp_valid,
    input nyl_trk_dac_t                       lkp_rsp_offset,
    input logic                               lkp_rsp_error,
    // Arbitration and table ports
    input logic                               ready_q,
    input logic                               cmd_wait_q,
    input logic                               apb_wr_wait,
    input logic                               apb_wr_land,
    input logic                               apb_rd_take,
    input logic                               est_rd_grant,
    input logic                               lkp_take,
    input logic                               rd_request,
    input logic             [    TrkCtxW-1:0] rd_ctx,
    input logic                               wr_en,
    input logic             [    TrkCtxW-1:0] wr_ctx,
    input nyl_trk_ctx_t                       wr_word,
    input logic                               table_rd_en,
    input nyl_trk_ctx_t                       rd_word,
    input logic                               rd_perr,
    input logic             [TrkContexts-1:0] valid_q
);

  // ===========================================================================
  // History
  // ===========================================================================

  logic             [TrkLookupLat-1:0] lkp_take_q;
  logic             [             1:0] est_grant_q;
  logic                                apb_rd_take_q;
  logic                                done_expected_q;
  logic                                est_waiting_q;
  logic             [     TrkCtxW-1:0] est_ctx_q;
  logic                                cmd_waiting_q;
  nyl_trk_ctx_cmd_t                    cmd_q;
  logic                                forward_q;
  nyl_trk_ctx_t                        forward_word_q;
  logic             [ TrkContexts-1:0] valid_prev_q;
  logic             [ TrkContexts-1:0] valid_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_take_q      <= '0;
      est_grant_q     <= '0;
      apb_rd_take_q   <= 1'b0;
      done_expected_q <= 1'b0;
      est_waiting_q   <= 1'b0;
      est_ctx_q       <= '0;
      cmd_waiting_q   <= 1'b0;
      cmd_q           <= '0;
      forward_q       <= 1'b0;
      forward_word_q  <= '0;
      valid_prev_q    <= '0;
      valid_set_q     <= '0;
    end else begin
      lkp_take_q      <= {lkp_take_q[TrkLookupLat-2:0], lkp_take};
      est_grant_q     <= {est_grant_q[0], est_rd_grant};
      apb_rd_take_q   <= apb_rd_take;
      done_expected_q <= apb_rd_take | apb_wr_land;
      est_waiting_q   <= est_ctx_rd_valid & ~ctx_est_rd_ready;
      est_ctx_q       <= est_ctx_rd_ctx;
      cmd_waiting_q   <= cmd_wait_q | regs_ctx_cmd_valid;
      cmd_q           <= regs_ctx_cmd;
      forward_q       <= rd_request & wr_en & (rd_ctx == wr_ctx);
      forward_word_q  <= wr_word;
      valid_prev_q    <= valid_q;
      valid_set_q     <= apb_wr_land ? TrkContexts'(1) << regs_ctx_cmd.ctx : '0;
    end
  end

  // ===========================================================================
  // Reset values
  // ===========================================================================

  // Checked from the second cycle of reset, because a simulation that starts
  // in reset sees no reset edge and its flops take reset values at a clock.
  // The history of $past starts at zero, which skips the first cycle.
  /* verilator lint_off SYNCASYNCNET */  // reset sampled by this check only
  a_reset_outputs :
  assert property (@(posedge clk) rst_n || !$past(!rst_n) ||
                   (!lkp_ready && !lkp_rsp_valid && !ctx_est_rsp_valid && !ctx_regs_cmd_done &&
                    valid_q == '0 && !cmd_wait_q));
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Held writes
  // ===========================================================================

  a_est_read_no_waiting_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !est_rd_grant || !(apb_wr_wait && regs_ctx_cmd.ctx == est_ctx_rd_ctx));

  a_no_land_on_held_context :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !apb_wr_land || !(est_ctx_hold && est_ctx_hold_ctx == regs_ctx_cmd.ctx));

  a_est_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_wr_land && est_ctx_wr_valid));

  a_write_port_users :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en == (est_ctx_wr_valid || apb_wr_land));

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_ctx_cmd_valid && cmd_wait_q));

  a_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !cmd_wait_q || regs_ctx_cmd == cmd_q);

  a_command_done :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_regs_cmd_done == done_expected_q);

  a_command_leaves_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmd_wait_q == (cmd_waiting_q && !done_expected_q));

  // ===========================================================================
  // Read port
  // ===========================================================================

  a_read_port_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(est_rd_grant && apb_rd_take) &&
                   !(est_rd_grant && lkp_take) && !(apb_rd_take && lkp_take));

  a_est_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !est_ctx_rd_valid || !ctx_est_rd_ready || est_rd_grant);

  a_est_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !est_waiting_q || (est_ctx_rd_valid && est_ctx_rd_ctx == est_ctx_q));

  a_est_response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_est_rsp_valid == est_grant_q[1]);

  // Every estimator read and APB read holds the port for one cycle, so each
  // keeps a lookup waiting for one cycle at most
  a_lkp_ready_only_for_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lkp_ready == (ready_q && !est_rd_grant && !apb_rd_take));

  a_est_read_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(est_rd_grant && est_grant_q[0]));

  a_apb_read_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_rd_take && apb_rd_take_q));

  a_no_read_of_row_written :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_rd_en && wr_en && rd_ctx == wr_ctx));

  a_read_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !forward_q || (rd_word == forward_word_q && !rd_perr));

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  a_valid_set_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == (valid_prev_q | valid_set_q));

  // ===========================================================================
  // Lookups
  // ===========================================================================

  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_rsp_valid == lkp_take_q[TrkLookupLat-1]);

  a_lookup_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !lkp_rsp_valid || !lkp_rsp_error || lkp_rsp_offset == '0);

  // ===========================================================================
  // Formal proof properties, held writes, commands and lookup wait
  // ===========================================================================

  // The lookup request is read by an upward name, so this section needs no
  // new ports. The counts saturate, which keeps the wait bound sound.
  localparam int unsigned WaitCountW = 3;
  localparam logic [WaitCountW-1:0] WaitCountMax = '1;

  logic                  formal_cmd_out_q;
  logic [           1:0] formal_cmd_age_q;
  logic                  formal_lkp_stall;
  logic [           1:0] formal_port_reads;
  logic [WaitCountW-1:0] formal_stall_count;
  logic [WaitCountW-1:0] formal_read_count;
  logic [WaitCountW-1:0] formal_stall_count_q;
  logic [WaitCountW-1:0] formal_read_count_q;

  assign formal_lkp_stall  = nyl_trk_ctx.lkp_valid & ~lkp_ready & ready_q;
  assign formal_port_reads = 2'(est_rd_grant) + 2'(apb_rd_take);

  always_comb begin
    formal_stall_count = formal_stall_count_q;
    if (formal_lkp_stall && formal_stall_count_q != WaitCountMax) begin
      formal_stall_count = formal_stall_count_q + 1'b1;
    end
    if ({1'b0, formal_read_count_q} + WaitCountW'(formal_port_reads) > {1'b0, WaitCountMax}) begin
      formal_read_count = WaitCountMax;
    end else begin
      formal_read_count = formal_read_count_q + WaitCountW'(formal_port_reads);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formal_cmd_out_q     <= 1'b0;
      formal_cmd_age_q     <= '0;
      formal_stall_count_q <= '0;
      formal_read_count_q  <= '0;
    end else begin
      formal_cmd_out_q <= regs_ctx_cmd_valid | (formal_cmd_out_q & ~ctx_regs_cmd_done);
      if (regs_ctx_cmd_valid) begin
        formal_cmd_age_q <= 2'd1;
      end else if (formal_cmd_out_q && formal_cmd_age_q != '1) begin
        formal_cmd_age_q <= formal_cmd_age_q + 1'b1;
      end
      if (lkp_take || !nyl_trk_ctx.lkp_valid) begin
        formal_stall_count_q <= '0;
        formal_read_count_q  <= '0;
      end else begin
        formal_stall_count_q <= formal_stall_count;
        formal_read_count_q  <= formal_read_count;
      end
    end
  end

  a_hold_no_land :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wr_land |->
                   !(est_rd_grant && est_ctx_rd_ctx == regs_ctx_cmd.ctx) &&
                   !(est_ctx_hold && est_ctx_hold_ctx == regs_ctx_cmd.ctx));

  a_waiting_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_ctx_rd_valid && apb_wr_wait && regs_ctx_cmd.ctx == est_ctx_rd_ctx |->
                   apb_wr_land);

  a_land_writes :
  assert property (@(posedge clk) disable iff (!rst_n) apb_wr_land |->
                   wr_en && wr_ctx == regs_ctx_cmd.ctx && wr_word == regs_ctx_cmd.word &&
                   !est_ctx_wr_valid);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_regs_cmd_done |-> formal_cmd_out_q);

  a_command_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   formal_cmd_out_q |-> ctx_regs_cmd_done != cmd_wait_q);

  a_write_waits_for_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_wr_wait && !est_ctx_wr_valid &&
                   !(est_ctx_hold && est_ctx_hold_ctx == regs_ctx_cmd.ctx) |-> apb_wr_land);

  a_read_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   formal_cmd_out_q && !regs_ctx_cmd.write && formal_cmd_age_q == 2'd2 |->
                   ctx_regs_cmd_done);

  a_lookup_wait :
  assert property (@(posedge clk) disable iff (!rst_n) formal_stall_count <= formal_read_count);

  // ===========================================================================
  // Formal proof properties, words seen by reads
  // ===========================================================================

  // Every context is shadowed here. A bit flip of the fault hook is caught by
  // parity, so a word is compared only when no parity error is reported.
  typedef struct packed {
    logic         check;
    logic         written;
    logic         valid;
    nyl_trk_ctx_t word;
  } read_expect_t;

  nyl_trk_ctx_t                   shadow_word_q     [ TrkContexts];
  logic         [TrkContexts-1:0] shadow_written_q;
  read_expect_t                   lkp_expect_q      [TrkLookupLat];
  read_expect_t                   est_expect_q      [           2];
  read_expect_t                   apb_expect_q;
  read_expect_t                   lkp_expect;
  nyl_trk_dac_t                   lkp_expect_offset;

  // A read sees a write of its own cycle
  function automatic read_expect_t read_expect(input logic take,
                                               input logic [TrkCtxW-1:0] read_ctx);
    read_expect_t expect_word;
    expect_word.check   = take;
    expect_word.written = shadow_written_q[read_ctx] | (wr_en && wr_ctx == read_ctx);
    expect_word.valid   = valid_q[read_ctx] | (apb_wr_land && regs_ctx_cmd.ctx == read_ctx);
    expect_word.word    = (wr_en && wr_ctx == read_ctx) ? wr_word : shadow_word_q[read_ctx];
    return expect_word;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_written_q <= '0;
      lkp_expect_q     <= '{default: '0};
      est_expect_q     <= '{default: '0};
      apb_expect_q     <= '0;
    end else begin
      if (wr_en) begin
        shadow_written_q[wr_ctx] <= 1'b1;
      end
      lkp_expect_q[0] <= read_expect(lkp_take, nyl_trk_ctx.lkp_ctx);
      for (int stage = 1; stage < TrkLookupLat; stage++) begin
        lkp_expect_q[stage] <= lkp_expect_q[stage-1];
      end
      est_expect_q[0] <= read_expect(est_rd_grant, est_ctx_rd_ctx);
      est_expect_q[1] <= est_expect_q[0];
      apb_expect_q    <= read_expect(apb_rd_take, regs_ctx_cmd.ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      shadow_word_q[wr_ctx] <= wr_word;
    end
  end

  // Round half up, then saturate
  assign lkp_expect = lkp_expect_q[TrkLookupLat-1];

  always_comb begin
    logic signed [TrkOffsetW:0] rounded;
    rounded = (TrkOffsetW + 1)'(lkp_expect.word.offset) + (TrkOffsetW + 1)'(1 << (TrkFracW - 1));
    rounded = rounded >>> TrkFracW;
    if (rounded > (TrkOffsetW + 1)'((1 << (TrkDacW - 1)) - 1)) begin
      lkp_expect_offset = TrkDacW'((1 << (TrkDacW - 1)) - 1);
    end else if (rounded < -(TrkOffsetW + 1)'(1 << (TrkDacW - 1))) begin
      lkp_expect_offset = TrkDacW'(1 << (TrkDacW - 1));
    end else begin
      lkp_expect_offset = TrkDacW'(rounded);
    end
  end

  a_lookup_word :
  assert property (@(posedge clk) disable iff (!rst_n) lkp_rsp_valid && lkp_expect.check |->
                   (lkp_expect.valid || lkp_rsp_error) &&
                   (lkp_rsp_error || (lkp_expect.written && lkp_rsp_offset == lkp_expect_offset)));

  a_est_word :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_est_rsp_valid && est_expect_q[1].check |->
                   nyl_trk_ctx.ctx_est_rsp.valid == est_expect_q[1].valid &&
                   (!est_expect_q[1].written || nyl_trk_ctx.ctx_est_rsp.perr ||
                    nyl_trk_ctx.ctx_est_rsp.word == est_expect_q[1].word));

  a_apb_word :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_regs_cmd_done && apb_expect_q.check |->
                   nyl_trk_ctx.ctx_regs_rsp.valid == apb_expect_q.valid &&
                   (!apb_expect_q.written || nyl_trk_ctx.ctx_regs_rsp.perr ||
                    nyl_trk_ctx.ctx_regs_rsp.word == apb_expect_q.word));

endmodule

bind nyl_trk_ctx nyl_trk_ctx_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .est_ctx_rd_valid  (est_ctx_rd_valid),
    .est_ctx_rd_ctx    (est_ctx_rd_ctx),
    .ctx_est_rd_ready  (ctx_est_rd_ready),
    .ctx_est_rsp_valid (ctx_est_rsp_valid),
    .est_ctx_wr_valid  (est_ctx_wr_valid),
    .est_ctx_hold      (est_ctx_hold),
    .est_ctx_hold_ctx  (est_ctx_hold_ctx),
    .regs_ctx_cmd_valid(regs_ctx_cmd_valid),
    .regs_ctx_cmd      (regs_ctx_cmd),
    .ctx_regs_cmd_done (ctx_regs_cmd_done),
    .lkp_ready         (lkp_ready),
    .lkp_rsp_valid     (lkp_rsp_valid),
    .lkp_rsp_offset    (lkp_rsp_offset),
    .lkp_rsp_error     (lkp_rsp_error),
    .ready_q           (ready_q),
    .cmd_wait_q        (cmd_wait_q),
    .apb_wr_wait       (apb_wr_wait),
    .apb_wr_land       (apb_wr_land),
    .apb_rd_take       (apb_rd_take),
    .est_rd_grant      (est_rd_grant),
    .lkp_take          (lkp_take),
    .rd_request        (rd_request),
    .rd_ctx            (rd_ctx),
    .wr_en             (wr_en),
    .wr_ctx            (wr_ctx),
    .wr_word           (wr_word),
    .table_rd_en       (table_rd_en),
    .rd_word           (rd_rsp.word),
    .rd_perr           (rd_rsp.perr),
    .valid_q           (valid_q)
);
