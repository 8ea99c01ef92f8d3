// =============================================================================
// nyl_trk_top.sv
// Read-threshold tracking engine top level
// =============================================================================

module nyl_trk_top
  import nyl_trk_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // APB4
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [  TrkApbAddrW-1:0] paddr,
    input  logic [  TrkApbDataW-1:0] pwdata,
    input  logic [TrkApbDataW/8-1:0] pstrb,
    input  logic [              2:0] pprot,
    output logic [  TrkApbDataW-1:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    // decoded bits and sense planes in
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic [     TrkLanes-1:0] s_axis_tdata,
    input  logic                     s_axis_tlast,
    input  logic [      TrkTagW-1:0] s_axis_tid,
    // lookups
    input  logic                     lkp_valid,
    output logic                     lkp_ready,
    input  logic [      TrkCtxW-1:0] lkp_ctx,
    output logic                     lkp_rsp_valid,
    output logic [      TrkDacW-1:0] lkp_rsp_offset,
    output logic                     lkp_rsp_error,
    output logic                     irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;

  nyl_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================

  // offer and abort
  logic                           regs_hist_offer_valid;
  nyl_trk_offer_t                 regs_hist_offer;
  logic                           hist_regs_offer_take;
  logic                           hist_regs_unknown;
  logic                           regs_units_abort;

  // page handoff
  logic                           hist_est_page_valid;
  nyl_trk_page_t                  hist_est_page;
  logic                           est_hist_page_ready;
  logic                           est_hist_page_release;

  // completion
  logic                           regs_est_cpl_room;
  logic                           est_regs_cpl_reserve;
  logic                           est_regs_cpl_valid;
  nyl_trk_cpl_t                   est_regs_cpl;

  // context table
  logic                           est_ctx_rd_valid;
  logic             [TrkCtxW-1:0] est_ctx_rd_ctx;
  logic                           ctx_est_rd_ready;
  logic                           ctx_est_rsp_valid;
  nyl_trk_ctx_rsp_t               ctx_est_rsp;
  logic                           est_ctx_wr_valid;
  logic             [TrkCtxW-1:0] est_ctx_wr_ctx;
  nyl_trk_ctx_t                   est_ctx_wr_word;
  logic                           est_ctx_hold;
  logic             [TrkCtxW-1:0] est_ctx_hold_ctx;
  logic                           regs_ctx_cmd_valid;
  nyl_trk_ctx_cmd_t               regs_ctx_cmd;
  logic                           ctx_regs_cmd_done;
  nyl_trk_ctx_rsp_t               ctx_regs_rsp;

  // ===========================================================================
  // Registers, job and completion queues
  // ===========================================================================

  nyl_trk_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .irq                  (irq),
      .regs_hist_offer_valid(regs_hist_offer_valid),
      .regs_hist_offer      (regs_hist_offer),
      .hist_regs_offer_take (hist_regs_offer_take),
      .hist_regs_unknown    (hist_regs_unknown),
      .regs_units_abort     (regs_units_abort),
      .regs_est_cpl_room    (regs_est_cpl_room),
      .est_regs_cpl_reserve (est_regs_cpl_reserve),
      .est_regs_cpl_valid   (est_regs_cpl_valid),
      .est_regs_cpl         (est_regs_cpl),
      .regs_ctx_cmd_valid   (regs_ctx_cmd_valid),
      .regs_ctx_cmd         (regs_ctx_cmd),
      .ctx_regs_cmd_done    (ctx_regs_cmd_done),
      .ctx_regs_rsp         (ctx_regs_rsp)
  );

  // ===========================================================================
  // Frame matching and page counts
  // ===========================================================================

  nyl_trk_hist u_hist (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tlast         (s_axis_tlast),
      .s_axis_tid           (s_axis_tid),
      .regs_hist_offer_valid(regs_hist_offer_valid),
      .regs_hist_offer      (regs_hist_offer),
      .hist_regs_offer_take (hist_regs_offer_take),
      .hist_regs_unknown    (hist_regs_unknown),
      .regs_units_abort     (regs_units_abort),
      .hist_est_page_valid  (hist_est_page_valid),
      .hist_est_page        (hist_est_page),
      .est_hist_page_ready  (est_hist_page_ready),
      .est_hist_page_release(est_hist_page_release)
  );

  // ===========================================================================
  // Page estimate and context update
  // ===========================================================================

  nyl_trk_est u_est (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .hist_est_page_valid  (hist_est_page_valid),
      .hist_est_page        (hist_est_page),
      .est_hist_page_ready  (est_hist_page_ready),
      .est_hist_page_release(est_hist_page_release),
      .regs_units_abort     (regs_units_abort),
      .regs_est_cpl_room    (regs_est_cpl_room),
      .est_regs_cpl_reserve (est_regs_cpl_reserve),
      .est_regs_cpl_valid   (est_regs_cpl_valid),
      .est_regs_cpl         (est_regs_cpl),
      .est_ctx_rd_valid     (est_ctx_rd_valid),
      .est_ctx_rd_ctx       (est_ctx_rd_ctx),
      .ctx_est_rd_ready     (ctx_est_rd_ready),
      .ctx_est_rsp_valid    (ctx_est_rsp_valid),
      .ctx_est_rsp          (ctx_est_rsp),
      .est_ctx_wr_valid     (est_ctx_wr_valid),
      .est_ctx_wr_ctx       (est_ctx_wr_ctx),
      .est_ctx_wr_word      (est_ctx_wr_word),
      .est_ctx_hold         (est_ctx_hold),
      .est_ctx_hold_ctx     (est_ctx_hold_ctx)
  );

  // ===========================================================================
  // Context table and lookups
  // ===========================================================================

  nyl_trk_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_sync_n),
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

endmodule
