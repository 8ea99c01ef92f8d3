// =============================================================================
// nyl_trk_est_checker.sv
// Assertions for the tracking estimator
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset

module nyl_trk_est_checker
  import nyl_trk_pkg::*;
  import nyl_trk_est_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    // Unit ports
    input logic                             hist_est_page_valid,
    input logic                             hist_est_page_aborted,
    input logic                             hist_est_page_input_error,
    input logic                             est_hist_page_ready,
    input logic                             regs_units_abort,
    input logic                             regs_est_cpl_room,
    input logic                             est_regs_cpl_reserve,
    input logic                             est_regs_cpl_valid,
    input nyl_trk_cpl_t                     est_regs_cpl,
    input logic                             est_ctx_rd_valid,
    input logic         [      TrkCtxW-1:0] est_ctx_rd_ctx,
    input logic                             ctx_est_rd_ready,
    input logic                             ctx_est_rsp_valid,
    input logic                             est_ctx_wr_valid,
    input logic         [      TrkCtxW-1:0] est_ctx_wr_ctx,
    input logic                             est_ctx_hold,
    input logic         [      TrkCtxW-1:0] est_ctx_hold_ctx,
    // Job state
    input logic                             rsv_want,
    input logic                             mul_valid,
    input logic                             fit_start,
    input logic                             fit_started_q,
    input logic                             fit_mul_free,
    input logic                             sigma_done_q,
    input logic                             fin_done_q,
    input logic signed  [TrkSigmaProdW-1:0] product,
    input logic         [      TrkTagW-1:0] job_tag,
    input logic         [      TrkCtxW-1:0] job_ctx,
    input logic         [   TrkPlanesW-1:0] job_planes
);

  // Cycles from take to push, waits for room and for the grant not counted
  localparam int unsigned CyclesOnePlane = 12;
  localparam int unsigned CyclesTwoPlanes = 36;
  localparam int unsigned CyclesThreePlanes = 43;
  localparam int unsigned CyclesSkipped = 3;
  localparam int unsigned CycleW = 8;

  logic              take;
  logic              grant;
  logic              wait_cycle;
  logic              page_open_q;
  logic              reserved_q;
  logic              granted_q;
  logic              abort_seen_q;
  logic              skipped_q;
  logic [CycleW-1:0] cycles_q;
  logic [CycleW-1:0] limit;
  logic              writes_status;
  logic              empty_status;

  assign take = hist_est_page_valid & est_hist_page_ready;
  assign grant = est_ctx_rd_valid & ctx_est_rd_ready;
  assign wait_cycle = (rsv_want & ~regs_est_cpl_room) | (est_ctx_rd_valid & ~ctx_est_rd_ready);

  assign writes_status = (est_regs_cpl.status == TrkUpdated) | (est_regs_cpl.status == TrkOneSided);
  assign empty_status  = (est_regs_cpl.status == TrkAborted) | (est_regs_cpl.status == TrkInputError);

  always_comb begin
    if (skipped_q) begin
      limit = CycleW'(CyclesSkipped);
    end else begin
      case (job_planes)
        2'd3:    limit = CycleW'(CyclesThreePlanes);
        2'd2:    limit = CycleW'(CyclesTwoPlanes);
        default: limit = CycleW'(CyclesOnePlane);
      endcase
    end
  end

  // ===========================================================================
  // Job bookkeeping
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_open_q  <= 1'b0;
      reserved_q   <= 1'b0;
      granted_q    <= 1'b0;
      abort_seen_q <= 1'b0;
      skipped_q    <= 1'b0;
      cycles_q     <= '0;
    end else begin
      page_open_q <= take | (page_open_q & ~est_regs_cpl_valid);
      reserved_q  <= est_regs_cpl_reserve | (reserved_q & ~est_regs_cpl_valid);
      granted_q   <= grant | (granted_q & ~est_regs_cpl_valid);
      if (take) begin
        abort_seen_q <= regs_units_abort | hist_est_page_aborted;
        skipped_q    <= regs_units_abort | hist_est_page_aborted | hist_est_page_input_error;
        cycles_q     <= CycleW'(1);
      end else if (page_open_q && !est_regs_cpl_valid) begin
        abort_seen_q <= abort_seen_q | regs_units_abort;
        if (!wait_cycle && cycles_q != '1) begin
          cycles_q <= cycles_q + CycleW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Page handoff and completion
  // ===========================================================================

  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !page_open_q || est_regs_cpl_valid);

  a_one_record_per_page :
  assert property (@(posedge clk) disable iff (!rst_n) est_regs_cpl_valid |-> page_open_q);

  a_reserve_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) est_regs_cpl_reserve |-> regs_est_cpl_room);

  a_one_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) est_regs_cpl_reserve |-> !reserved_q && page_open_q);

  a_push_into_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) est_regs_cpl_valid |-> reserved_q);

  a_record_of_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_regs_cpl_valid |-> est_regs_cpl.tag == job_tag &&
                   est_regs_cpl.ctx == job_ctx);

  a_aborted_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_regs_cpl_valid && abort_seen_q |-> est_regs_cpl.status == TrkAborted);

  a_empty_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_regs_cpl_valid && empty_status |-> est_regs_cpl.e10 == '0 &&
                   est_regs_cpl.e01 == '0 && est_regs_cpl.estimate == '0 &&
                   est_regs_cpl.offset == '0);

  a_cycles_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) est_regs_cpl_valid |-> cycles_q <= limit);

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  a_product_in_free_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   mul_valid && (fit_start || fit_started_q) |-> fit_mul_free);

  a_sigma_product_held :
  assert property (@(posedge clk) disable iff (!rst_n) sigma_done_q && !$rose(
      sigma_done_q
  ) && !fin_done_q |-> $stable(
      product
  ));

  // ===========================================================================
  // Context read, hold and write
  // ===========================================================================

  a_read_after_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_rd_valid |-> reserved_q);

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_ctx_rd_valid && !ctx_est_rd_ready |=> est_ctx_rd_valid &&
                   $stable(
      est_ctx_rd_ctx
  ));

  a_one_read_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_rd_valid |-> !granted_q);

  a_read_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_rd_valid |-> est_ctx_rd_ctx == job_ctx);

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_rd_valid |-> !est_ctx_wr_valid);

  a_response_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_est_rsp_valid |-> granted_q);

  a_hold_covers_job :
  assert property (@(posedge clk) disable iff (!rst_n)
                   granted_q |-> est_ctx_hold && est_ctx_hold_ctx == job_ctx);

  a_hold_ends_at_push :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_hold |-> granted_q);

  a_write_with_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_ctx_wr_valid |-> est_regs_cpl_valid && writes_status && granted_q);

  a_write_of_held :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_wr_valid |-> est_ctx_wr_ctx == est_ctx_hold_ctx);

  a_no_write_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) est_ctx_wr_valid |-> !abort_seen_q);

  a_updates_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   est_regs_cpl_valid && writes_status |-> est_ctx_wr_valid);

endmodule

bind nyl_trk_est nyl_trk_est_checker u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .hist_est_page_valid      (hist_est_page_valid),
    .hist_est_page_aborted    (hist_est_page.aborted),
    .hist_est_page_input_error(hist_est_page.input_error),
    .est_hist_page_ready      (est_hist_page_ready),
    .regs_units_abort         (regs_units_abort),
    .regs_est_cpl_room        (regs_est_cpl_room),
    .est_regs_cpl_reserve     (est_regs_cpl_reserve),
    .est_regs_cpl_valid       (est_regs_cpl_valid),
    .est_regs_cpl             (est_regs_cpl),
    .est_ctx_rd_valid         (est_ctx_rd_valid),
    .est_ctx_rd_ctx           (est_ctx_rd_ctx),
    .ctx_est_rd_ready         (ctx_est_rd_ready),
    .ctx_est_rsp_valid        (ctx_est_rsp_valid),
    .est_ctx_wr_valid         (est_ctx_wr_valid),
    .est_ctx_wr_ctx           (est_ctx_wr_ctx),
    .est_ctx_hold             (est_ctx_hold),
    .est_ctx_hold_ctx         (est_ctx_hold_ctx),
    .rsv_want                 (rsv_want),
    .mul_valid                (mul_valid),
    .fit_start                (fit_start),
    .fit_started_q            (fit_started_q),
    .fit_mul_free             (fit_mul_free),
    .sigma_done_q             (sigma_done_q),
    .fin_done_q               (fin_done_q),
    .product                  (product),
    .job_tag                  (page_q.job.tag),
    .job_ctx                  (page_q.job.ctx),
    .job_planes               (page_q.job.planes)
);
