// =============================================================================
// nyl_trk_regs.sv
// Tracking engine registers, interrupt and context commands
// =============================================================================

module nyl_trk_regs
  import nyl_trk_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // APB4
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic             [  TrkApbAddrW-1:0] paddr,
    input  logic             [  TrkApbDataW-1:0] pwdata,
    input  logic             [TrkApbDataW/8-1:0] pstrb,
    input  logic             [              2:0] pprot,
    output logic             [  TrkApbDataW-1:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 irq,
    // Offer and abort
    output logic                                 regs_hist_offer_valid,
    output nyl_trk_offer_t                       regs_hist_offer,
    input  logic                                 hist_regs_offer_take,
    input  logic                                 hist_regs_unknown,
    output logic                                 regs_units_abort,
    // Completion
    output logic                                 regs_est_cpl_room,
    input  logic                                 est_regs_cpl_reserve,
    input  logic                                 est_regs_cpl_valid,
    input  nyl_trk_cpl_t                         est_regs_cpl,
    // Context commands
    output logic                                 regs_ctx_cmd_valid,
    output nyl_trk_ctx_cmd_t                     regs_ctx_cmd,
    input  logic                                 ctx_regs_cmd_done,
    input  nyl_trk_ctx_rsp_t                     ctx_regs_rsp
);

  // ===========================================================================
  // Register layouts
  // ===========================================================================

  typedef struct packed {
    logic [TrkColW-1:0] cols;
    logic [1:0]         reserved_3;
    logic [1:0]         planes;
    logic [3:0]         cpl_depth;
    logic [3:0]         job_depth;
    logic [2:0]         reserved_1;
    logic [TrkCtxW:0]   contexts;
  } capability_reg_t;

  typedef struct packed {
    logic [7:0]         reserved;
    nyl_trk_dac_t [2:0] offset;
  } job_soft_reg_t;

  typedef struct packed {
    logic [13:0]             reserved_3;
    logic                    cpl_empty;
    logic                    job_full;
    logic [3:0]              reserved_2;
    logic [TrkQueueCntW-1:0] cpl_count;
    logic [3:0]              reserved_1;
    logic [TrkQueueCntW-1:0] job_count;
  } queue_status_reg_t;

  typedef struct packed {
    logic               valid;
    logic [11:0]        reserved;
    nyl_trk_status_e    status;
    logic [TrkCtxW-1:0] ctx;
    logic [TrkTagW-1:0] tag;
  } cpl_head0_reg_t;

  typedef struct packed {
    nyl_trk_count_t e01;
    nyl_trk_count_t e10;
  } cpl_head1_reg_t;

  typedef struct packed {
    logic [3:0]      reserved_2;
    nyl_trk_offset_t offset;
    logic [3:0]      reserved_1;
    nyl_trk_offset_t estimate;
  } cpl_head2_reg_t;

  typedef struct packed {
    logic [22:0]        reserved;
    logic               write;
    logic [TrkCtxW-1:0] ctx;
  } ctx_cmd_reg_t;

  typedef struct packed {
    logic [15:0]        reserved_2;
    logic [TrkCtxW-1:0] ctx;
    logic [4:0]         reserved_1;
    logic               perr;
    logic               invalid;
    logic               busy;
  } ctx_status_reg_t;

  localparam int unsigned CtxHighW = TrkCtxWordW - TrkCtxLowW;
  localparam logic [TrkQueueCntW-1:0] JobFull = TrkQueueCntW'(TrkJobDepth);

  // ===========================================================================
  // Address decode
  // ===========================================================================

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelCapability,
    SelJobCfg,
    SelJobLevel,
    SelJobSoft0,
    SelJobSoft1,
    SelSubmit,
    SelQueueStatus,
    SelAbort,
    SelCplHead0,
    SelCplHead1,
    SelCplHead2,
    SelCplPop,
    SelIrqStatus,
    SelIrqEnable,
    SelErrStatus,
    SelCtxCmd,
    SelCtxStatus,
    SelCtxWdata0,
    SelCtxWdata1,
    SelCtxRdata0,
    SelCtxRdata1
  } reg_sel_e;

  reg_sel_e apb_sel;
  logic     apb_read_only;

  // Unaligned offsets match no register
  always_comb begin
    case (paddr)
      TrkRegId:          apb_sel = SelId;
      TrkRegCapability:  apb_sel = SelCapability;
      TrkRegJobCfg:      apb_sel = SelJobCfg;
      TrkRegJobLevel:    apb_sel = SelJobLevel;
      TrkRegJobSoft0:    apb_sel = SelJobSoft0;
      TrkRegJobSoft1:    apb_sel = SelJobSoft1;
      TrkRegSubmit:      apb_sel = SelSubmit;
      TrkRegQueueStatus: apb_sel = SelQueueStatus;
      TrkRegAbort:       apb_sel = SelAbort;
      TrkRegCplHead0:    apb_sel = SelCplHead0;
      TrkRegCplHead1:    apb_sel = SelCplHead1;
      TrkRegCplHead2:    apb_sel = SelCplHead2;
      TrkRegCplPop:      apb_sel = SelCplPop;
      TrkRegIrqStatus:   apb_sel = SelIrqStatus;
      TrkRegIrqEnable:   apb_sel = SelIrqEnable;
      TrkRegErrStatus:   apb_sel = SelErrStatus;
      TrkRegCtxCmd:      apb_sel = SelCtxCmd;
      TrkRegCtxStatus:   apb_sel = SelCtxStatus;
      TrkRegCtxWdata0:   apb_sel = SelCtxWdata0;
      TrkRegCtxWdata1:   apb_sel = SelCtxWdata1;
      TrkRegCtxRdata0:   apb_sel = SelCtxRdata0;
      TrkRegCtxRdata1:   apb_sel = SelCtxRdata1;
      default:           apb_sel = SelNone;
    endcase
  end

  always_comb begin
    case (apb_sel)
      SelId, SelCapability, SelQueueStatus, SelCplHead0, SelCplHead1, SelCplHead2, SelIrqStatus,
      SelCtxStatus, SelCtxRdata0, SelCtxRdata1:
      apb_read_only = 1'b1;
      default: apb_read_only = 1'b0;
    endcase
  end

  // ===========================================================================
  // APB phases
  // ===========================================================================

  // A transfer starts in any cycle with psel high and none in progress, which
  // is its setup phase whatever penable shows. Out of reset this completes a
  // transfer that was cut by reset from a fresh setup cycle.
  logic apb_start;
  logic apb_access;
  logic apb_access_wait_q;
  logic apb_response_q;
  logic apb_error_q;
  logic apb_error;
  logic bad_access;
  logic reg_write;

  assign apb_start = psel & ~apb_access_wait_q & ~apb_response_q;
  assign apb_access = apb_access_wait_q & psel & penable;
  assign bad_access = apb_access & ((apb_sel == SelNone) ||
                                    (pwrite && (apb_read_only || pstrb != '1)));
  assign reg_write = apb_access & pwrite & ~bad_access;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_access_wait_q <= 1'b0;
      apb_response_q    <= 1'b0;
      apb_error_q       <= 1'b0;
    end else begin
      apb_access_wait_q <= apb_start | (apb_access_wait_q & psel & ~penable);
      apb_response_q    <= apb_access;
      apb_error_q       <= apb_error;
    end
  end

  assign pready  = apb_response_q;
  assign pslverr = apb_error_q;

  logic write_job_cfg;
  logic write_job_level;
  logic write_job_soft0;
  logic write_job_soft1;
  logic write_submit;
  logic write_pop;
  logic write_irq_enable;
  logic write_err_status;
  logic write_ctx_cmd;
  logic write_ctx_wdata0;
  logic write_ctx_wdata1;

  assign write_job_cfg    = reg_write && apb_sel == SelJobCfg;
  assign write_job_level  = reg_write && apb_sel == SelJobLevel;
  assign write_job_soft0  = reg_write && apb_sel == SelJobSoft0;
  assign write_job_soft1  = reg_write && apb_sel == SelJobSoft1;
  assign write_submit     = reg_write && apb_sel == SelSubmit;
  assign write_pop        = reg_write && apb_sel == SelCplPop;
  assign write_irq_enable = reg_write && apb_sel == SelIrqEnable;
  assign write_err_status = reg_write && apb_sel == SelErrStatus;
  assign write_ctx_cmd    = reg_write && apb_sel == SelCtxCmd;
  assign write_ctx_wdata0 = reg_write && apb_sel == SelCtxWdata0;
  assign write_ctx_wdata1 = reg_write && apb_sel == SelCtxWdata1;

  // ===========================================================================
  // Abort
  // ===========================================================================

  // An abort with every strobe set has no refusal, so it is decoded in the
  // setup phase, and the flop is gated by the first access cycle, the abort
  // cycle. A setup phase that is dropped before penable rises aborts nothing.
  logic abort_setup_q;
  logic abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_setup_q <= 1'b0;
    end else if (apb_start) begin
      abort_setup_q <= pwrite & (apb_sel == SelAbort) & (pstrb == '1);
    end
  end

  assign abort            = abort_setup_q & apb_access;
  assign regs_units_abort = abort;

  // ===========================================================================
  // Staged job, job and completion queues
  // ===========================================================================

  logic          [ TrkApbDataW-1:0] queue_regs_job_cfg;
  logic          [ TrkApbDataW-1:0] queue_regs_job_level;
  nyl_trk_soft_t                    queue_regs_job_soft;
  logic          [   TrkNumErr-1:0] queue_regs_submit_error;
  logic                             queue_regs_pop_empty;
  logic          [TrkQueueCntW-1:0] queue_regs_job_count;
  logic          [TrkQueueCntW-1:0] queue_regs_cpl_count;
  logic          [TrkQueueCntW-1:0] queue_regs_cpl_count_next;
  nyl_trk_cpl_t                     queue_regs_cpl_head;

  nyl_trk_queue u_queue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_queue_wdata         (pwdata),
      .regs_queue_cfg_write     (write_job_cfg),
      .regs_queue_level_write   (write_job_level),
      .regs_queue_soft0_write   (write_job_soft0),
      .regs_queue_soft1_write   (write_job_soft1),
      .regs_queue_submit        (write_submit),
      .regs_queue_pop           (write_pop),
      .regs_queue_abort         (abort),
      .queue_regs_job_cfg       (queue_regs_job_cfg),
      .queue_regs_job_level     (queue_regs_job_level),
      .queue_regs_job_soft      (queue_regs_job_soft),
      .queue_regs_submit_error  (queue_regs_submit_error),
      .queue_regs_pop_empty     (queue_regs_pop_empty),
      .queue_regs_job_count     (queue_regs_job_count),
      .queue_regs_cpl_count     (queue_regs_cpl_count),
      .queue_regs_cpl_count_next(queue_regs_cpl_count_next),
      .queue_regs_cpl_head      (queue_regs_cpl_head),
      .regs_hist_offer_valid    (regs_hist_offer_valid),
      .regs_hist_offer          (regs_hist_offer),
      .hist_regs_offer_take     (hist_regs_offer_take),
      .regs_est_cpl_room        (regs_est_cpl_room),
      .est_regs_cpl_reserve     (est_regs_cpl_reserve),
      .est_regs_cpl_valid       (est_regs_cpl_valid),
      .est_regs_cpl             (est_regs_cpl)
  );

  // ===========================================================================
  // Context commands
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the written word
  ctx_cmd_reg_t                      ctx_cmd_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              ctx_busy_q;
  logic                              ctx_invalid_q;
  logic                              ctx_perr_q;
  logic                              ctx_cmd_valid_q;
  nyl_trk_ctx_cmd_t                  ctx_cmd_q;
  logic             [TrkCtxLowW-1:0] ctx_wdata_low_q;
  logic             [  CtxHighW-1:0] ctx_wdata_high_q;
  nyl_trk_ctx_t                      ctx_rdata_q;
  logic                              ctx_cmd_refused;
  logic                              ctx_cmd_start;

  assign ctx_cmd_write   = ctx_cmd_reg_t'(pwdata);
  assign ctx_cmd_refused = write_ctx_cmd & ctx_busy_q;
  assign ctx_cmd_start   = write_ctx_cmd & ~ctx_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy_q       <= 1'b0;
      ctx_invalid_q    <= 1'b0;
      ctx_perr_q       <= 1'b0;
      ctx_cmd_valid_q  <= 1'b0;
      ctx_cmd_q        <= '0;
      ctx_wdata_low_q  <= '0;
      ctx_wdata_high_q <= '0;
      ctx_rdata_q      <= '0;
    end else begin
      ctx_cmd_valid_q <= ctx_cmd_start;
      if (write_ctx_wdata0) begin
        ctx_wdata_low_q <= pwdata[TrkCtxLowW-1:0];
      end
      if (write_ctx_wdata1) begin
        ctx_wdata_high_q <= pwdata[CtxHighW-1:0];
      end
      if (ctx_cmd_start) begin
        ctx_busy_q      <= 1'b1;
        ctx_cmd_q.write <= ctx_cmd_write.write;
        ctx_cmd_q.ctx   <= ctx_cmd_write.ctx;
        ctx_cmd_q.word  <= {ctx_wdata_high_q, ctx_wdata_low_q};
        if (!ctx_cmd_write.write) begin
          ctx_invalid_q <= 1'b0;
          ctx_perr_q    <= 1'b0;
        end
      end else if (ctx_regs_cmd_done) begin
        ctx_busy_q <= 1'b0;
        if (!ctx_cmd_q.write) begin
          ctx_invalid_q <= ~ctx_regs_rsp.valid;
          ctx_perr_q    <= ctx_regs_rsp.perr & ctx_regs_rsp.valid;
          ctx_rdata_q   <= ctx_regs_rsp.word;
        end
      end
    end
  end

  assign regs_ctx_cmd_valid = ctx_cmd_valid_q;
  assign regs_ctx_cmd       = ctx_cmd_q;

  // ===========================================================================
  // Errors and interrupt
  // ===========================================================================

  logic [TrkNumErr-1:0] err_q;
  logic [TrkNumErr-1:0] err_set;
  logic [TrkNumErr-1:0] err_clear;
  logic [TrkNumErr-1:0] err_d;
  logic [TrkNumIrq-1:0] irq_enable_q;
  logic [TrkNumIrq-1:0] irq_enable_d;
  logic [TrkNumIrq-1:0] irq_status;
  logic [TrkNumIrq-1:0] irq_status_d;
  logic                 irq_q;

  always_comb begin
    err_set                     = queue_regs_submit_error;
    err_set[TrkErrBadAccess]    = bad_access;
    err_set[TrkErrUnknownFrame] = hist_regs_unknown;
    err_set[TrkErrPopEmpty]     = queue_regs_pop_empty;
    err_set[TrkErrCtxBusy]      = ctx_cmd_refused;
  end

  // A new event wins over a clear of the same bit
  assign err_clear    = write_err_status ? pwdata[TrkNumErr-1:0] : '0;
  assign err_d        = err_set | (err_q & ~err_clear);
  assign irq_enable_d = write_irq_enable ? pwdata[TrkNumIrq-1:0] : irq_enable_q;

  always_comb begin
    irq_status                   = '0;
    irq_status[TrkIrqCplReady]   = queue_regs_cpl_count != '0;
    irq_status[TrkIrqError]      = |err_q;
    irq_status_d                 = '0;
    irq_status_d[TrkIrqCplReady] = queue_regs_cpl_count_next != '0;
    irq_status_d[TrkIrqError]    = |err_d;
  end

  // Loaded from next-state values, so irq follows IRQ_STATUS and IRQ_ENABLE
  // in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q        <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      err_q        <= err_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq = irq_q;
  assign apb_error = bad_access | (|queue_regs_submit_error) | queue_regs_pop_empty | ctx_cmd_refused;

  // ===========================================================================
  // Read data
  // ===========================================================================

  capability_reg_t                     capability;
  queue_status_reg_t                   queue_status;
  cpl_head0_reg_t                      cpl_head0;
  cpl_head1_reg_t                      cpl_head1;
  cpl_head2_reg_t                      cpl_head2;
  ctx_status_reg_t                     ctx_status;
  job_soft_reg_t                       job_soft0_read;
  job_soft_reg_t                       job_soft1_read;
  logic              [TrkApbDataW-1:0] read_data;
  logic              [TrkApbDataW-1:0] read_data_q;

  always_comb begin
    capability             = '0;
    capability.contexts    = (TrkCtxW + 1)'(TrkContexts);
    capability.job_depth   = 4'(TrkJobDepth);
    capability.cpl_depth   = 4'(TrkCplDepth);
    capability.planes      = 2'(TrkMaxPlanes);
    capability.cols        = TrkColW'(TrkMaxCols);

    queue_status           = '0;
    queue_status.job_count = queue_regs_job_count;
    queue_status.cpl_count = queue_regs_cpl_count;
    queue_status.job_full  = queue_regs_job_count == JobFull;
    queue_status.cpl_empty = queue_regs_cpl_count == '0;

    // Every head register reads zero while the queue is empty
    cpl_head0              = '0;
    cpl_head1              = '0;
    cpl_head2              = '0;
    if (queue_regs_cpl_count != '0) begin
      cpl_head0.valid    = 1'b1;
      cpl_head0.status   = queue_regs_cpl_head.status;
      cpl_head0.ctx      = queue_regs_cpl_head.ctx;
      cpl_head0.tag      = queue_regs_cpl_head.tag;
      cpl_head1.e01      = queue_regs_cpl_head.e01;
      cpl_head1.e10      = queue_regs_cpl_head.e10;
      cpl_head2.offset   = queue_regs_cpl_head.offset;
      cpl_head2.estimate = queue_regs_cpl_head.estimate;
    end

    ctx_status            = '0;
    ctx_status.ctx        = ctx_cmd_q.ctx;
    ctx_status.perr       = ctx_perr_q;
    ctx_status.invalid    = ctx_invalid_q;
    ctx_status.busy       = ctx_busy_q;

    job_soft0_read        = '0;
    job_soft0_read.offset = queue_regs_job_soft[2:0];
    job_soft1_read        = '0;
    job_soft1_read.offset = queue_regs_job_soft[5:3];
  end

  // Write-action registers read as zero
  always_comb begin
    read_data = '0;
    case (apb_sel)
      SelId:          read_data = TrkIdValue;
      SelCapability:  read_data = capability;
      SelJobCfg:      read_data = queue_regs_job_cfg;
      SelJobLevel:    read_data = queue_regs_job_level;
      SelJobSoft0:    read_data = job_soft0_read;
      SelJobSoft1:    read_data = job_soft1_read;
      SelQueueStatus: read_data = queue_status;
      SelCplHead0:    read_data = cpl_head0;
      SelCplHead1:    read_data = cpl_head1;
      SelCplHead2:    read_data = cpl_head2;
      SelIrqStatus:   read_data[TrkNumIrq-1:0] = irq_status;
      SelIrqEnable:   read_data[TrkNumIrq-1:0] = irq_enable_q;
      SelErrStatus:   read_data[TrkNumErr-1:0] = err_q;
      SelCtxStatus:   read_data = ctx_status;
      SelCtxWdata0:   read_data[TrkCtxLowW-1:0] = ctx_wdata_low_q;
      SelCtxWdata1:   read_data[CtxHighW-1:0] = ctx_wdata_high_q;
      SelCtxRdata0:   read_data[TrkCtxLowW-1:0] = ctx_rdata_q[TrkCtxLowW-1:0];
      SelCtxRdata1:   read_data[CtxHighW-1:0] = ctx_rdata_q[TrkCtxWordW-1:TrkCtxLowW];
      default:        read_data = '0;
    endcase
  end

  // Read data is captured in the setup phase, so a read returns the register
  // as it stood then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (apb_start) begin
      read_data_q <= read_data;
    end
  end

  assign prdata = read_data_q;

  logic unused_pprot;
  assign unused_pprot = ^pprot;

endmodule
