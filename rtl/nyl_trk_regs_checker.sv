// =============================================================================
// nyl_trk_regs_checker.sv
// Assertions for the tracking engine registers
// =============================================================================

module nyl_trk_regs_checker
  import nyl_trk_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // APB4
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic             [  TrkApbAddrW-1:0] paddr,
    input logic             [  TrkApbDataW-1:0] pwdata,
    input logic             [TrkApbDataW/8-1:0] pstrb,
    input logic                                 pready,
    input logic                                 pslverr,
    input logic                                 irq,
    // Unit ports
    input logic                                 regs_hist_offer_valid,
    input logic                                 regs_units_abort,
    input logic                                 regs_est_cpl_room,
    input logic                                 regs_ctx_cmd_valid,
    input nyl_trk_ctx_cmd_t                     regs_ctx_cmd,
    input logic                                 ctx_regs_cmd_done,
    // APB phases
    input logic                                 apb_start,
    input logic                                 apb_access,
    input logic                                 apb_error,
    input logic                                 write_submit,
    input logic                                 write_pop,
    input logic                                 write_err_status,
    // Errors and commands
    input logic                                 ctx_busy_q,
    input logic             [    TrkNumErr-1:0] err_q,
    input logic             [    TrkNumIrq-1:0] irq_status,
    input logic             [    TrkNumIrq-1:0] irq_enable_q,
    input logic             [  TrkCtxWordW-1:0] ctx_wdata
);

  // ===========================================================================
  // History
  // ===========================================================================

  logic                                                       apb_access_q;
  logic                                                       apb_setup_q;
  logic                                                       abort_setup_q;
  logic             [TrkApbAddrW+TrkApbDataW+TrkApbDataW/8:0] apb_request_q;
  logic                                                       apb_error_q;
  logic                                                       busy_held_q;
  nyl_trk_ctx_cmd_t                                           cmd_q;
  logic             [                          TrkNumErr-1:0] err_prev_q;
  logic                                                       err_clear_q;
  logic             [                          TrkNumIrq-1:0] irq_enable_prev_q;
  logic             [                        TrkCtxWordW-1:0] ctx_wdata_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_access_q      <= 1'b0;
      apb_setup_q       <= 1'b0;
      abort_setup_q     <= 1'b0;
      apb_request_q     <= '0;
      apb_error_q       <= 1'b0;
      busy_held_q       <= 1'b0;
      cmd_q             <= '0;
      err_prev_q        <= '0;
      err_clear_q       <= 1'b0;
      irq_enable_prev_q <= '0;
      ctx_wdata_prev_q  <= '0;
    end else begin
      apb_access_q      <= apb_access;
      apb_setup_q       <= apb_start;
      abort_setup_q     <= apb_start && pwrite && paddr == TrkRegAbort && pstrb == '1;
      apb_request_q     <= {paddr, pwrite, pwdata, pstrb};
      apb_error_q       <= apb_error;
      busy_held_q       <= ctx_busy_q & ~regs_ctx_cmd_valid;
      cmd_q             <= regs_ctx_cmd;
      err_prev_q        <= err_q;
      err_clear_q       <= write_err_status;
      irq_enable_prev_q <= irq_enable_q;
      ctx_wdata_prev_q  <= ctx_wdata;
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
  assert property (@(posedge clk) rst_n || !$past(
      !rst_n
  ) || (!pready && !pslverr && !irq && !regs_hist_offer_valid && !regs_units_abort &&
        regs_est_cpl_room && !regs_ctx_cmd_valid && err_q == '0 && !ctx_busy_q));
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // APB timing
  // ===========================================================================

  // A master that keeps psel after setup moves to access and holds its
  // request. One that drops psel abandons the transfer, which the engine
  // tolerates, so that traffic can be cut ahead of a reset.
  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !apb_setup_q || !psel ||
                   (penable && {paddr, pwrite, pwdata, pstrb} == apb_request_q));

  // One wait state: setup, a first access cycle that acts and a second that
  // completes
  a_apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) pready == apb_access_q);

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_access || (psel && penable));

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !pslverr || pready);

  a_apb_error_registered :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr == apb_error_q);

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_error || apb_access);

  a_submit_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) !write_submit || (apb_access && pwrite));

  a_pop_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) !write_pop || (apb_access && pwrite));

  a_abort_from_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_units_abort == (abort_setup_q && apb_access));

  // A setup phase alone has no effect, because a master may drop it
  a_abort_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_units_abort || apb_access);

  a_writes_after_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_access_q || (irq_enable_q == irq_enable_prev_q &&
                                    ctx_wdata == ctx_wdata_prev_q && !regs_ctx_cmd_valid));

  // ===========================================================================
  // Context commands
  // ===========================================================================

  a_command_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_ctx_cmd_valid || ctx_busy_q);

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !ctx_regs_cmd_done || (ctx_busy_q && !regs_ctx_cmd_valid));

  a_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_held_q || regs_ctx_cmd == cmd_q);

  // ===========================================================================
  // Errors and interrupt
  // ===========================================================================

  a_err_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) err_clear_q || (err_prev_q & ~err_q) == '0);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable_q));

endmodule

bind nyl_trk_regs nyl_trk_regs_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pwrite               (pwrite),
    .paddr                (paddr),
    .pwdata               (pwdata),
    .pstrb                (pstrb),
    .pready               (pready),
    .pslverr              (pslverr),
    .irq                  (irq),
    .regs_hist_offer_valid(regs_hist_offer_valid),
    .regs_units_abort     (regs_units_abort),
    .regs_est_cpl_room    (regs_est_cpl_room),
    .regs_ctx_cmd_valid   (regs_ctx_cmd_valid),
    .regs_ctx_cmd         (regs_ctx_cmd),
    .ctx_regs_cmd_done    (ctx_regs_cmd_done),
    .apb_start            (apb_start),
    .apb_access           (apb_access),
    .apb_error            (apb_error),
    .write_submit         (write_submit),
    .write_pop            (write_pop),
    .write_err_status     (write_err_status),
    .ctx_busy_q           (ctx_busy_q),
    .err_q                (err_q),
    .irq_status           (irq_status),
    .irq_enable_q         (irq_enable_q),
    .ctx_wdata            ({ctx_wdata_high_q, ctx_wdata_low_q})
);
