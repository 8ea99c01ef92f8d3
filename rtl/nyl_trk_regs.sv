// =============================================================================
// nyl_trk_regs.sv
// Tracking engine registers, job and completion queues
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
    logic [7:0]            reserved_4;
    logic [TrkColW-1:0]    cols;
    logic [2:0]            reserved_3;
    logic                  update;
    logic [1:0]            reserved_2;
    logic [TrkPlanesW-1:0] planes;
    logic [TrkCtxW-1:0]    ctx;
  } job_cfg_reg_t;

  typedef struct packed {
    logic [15:0]           reserved;
    logic [TrkMinErrW-1:0] min_err;
    nyl_trk_dac_t          read_offset;
  } job_level_reg_t;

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
  localparam logic [TrkQueueCntW-1:0] CplFull = TrkQueueCntW'(TrkCplDepth);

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
  // Staged job
  // ===========================================================================

  job_cfg_reg_t   job_cfg_q;
  job_level_reg_t job_level_q;
  nyl_trk_soft_t  job_soft_q;
  job_cfg_reg_t   job_cfg_write;
  job_level_reg_t job_level_write;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the written word
  job_soft_reg_t  job_soft_write;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job_cfg_write            = job_cfg_reg_t'(pwdata);
    job_cfg_write.reserved_4 = '0;
    job_cfg_write.reserved_3 = '0;
    job_cfg_write.reserved_2 = '0;
    job_level_write          = job_level_reg_t'(pwdata);
    job_level_write.reserved = '0;
    job_soft_write           = job_soft_reg_t'(pwdata);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cfg_q   <= '0;
      job_level_q <= '0;
      job_soft_q  <= '0;
    end else begin
      if (write_job_cfg) begin
        job_cfg_q <= job_cfg_write;
      end
      if (write_job_level) begin
        job_level_q <= job_level_write;
      end
      if (write_job_soft0) begin
        job_soft_q[2:0] <= job_soft_write.offset;
      end
      if (write_job_soft1) begin
        job_soft_q[5:3] <= job_soft_write.offset;
      end
    end
  end

  nyl_trk_job_t submit_job;

  always_comb begin
    submit_job.tag         = pwdata[TrkTagW-1:0];
    submit_job.ctx         = job_cfg_q.ctx;
    submit_job.planes      = job_cfg_q.planes;
    submit_job.cols        = job_cfg_q.cols;
    submit_job.update      = job_cfg_q.update;
    submit_job.read_offset = job_level_q.read_offset;
    submit_job.min_err     = job_level_q.min_err;
    submit_job.soft_offset = job_soft_q;
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================

  // Entries from head to offer have been taken, entries from offer to tail
  // are queued. Pointers carry a wrap bit.
  nyl_trk_job_t                      job_q           [TrkJobDepth];
  logic           [ TrkJobDepth-1:0] job_aborted_q;
  logic           [TrkQueueCntW-1:0] job_head_q;
  logic           [TrkQueueCntW-1:0] job_offer_q;
  logic           [TrkQueueCntW-1:0] job_tail_q;
  logic           [TrkQueueCntW-1:0] job_count;
  logic           [TrkQueueCntW-1:0] job_queued;
  logic           [TrkQueueCntW-1:0] job_offer_d;
  logic           [TrkQueueCntW-1:0] job_tail_d;
  logic           [ TrkJobDepth-1:0] job_outstanding;
  logic           [ TrkJobDepth-1:0] job_untaken;
  nyl_trk_job_t                      job_d           [TrkJobDepth];
  logic           [ TrkJobDepth-1:0] job_aborted_d;
  logic                              submit_ok;
  logic                              job_take;
  logic                              job_push;
  logic                              abort_q;
  logic                              setup_abort;
  logic                              offer_valid_q;
  nyl_trk_offer_t                    offer_q;

  // An abort with every strobe set has no refusal, so it is decoded in the
  // setup phase and its flop marks the first access cycle, the abort cycle
  assign setup_abort = apb_start & pwrite & (apb_sel == SelAbort) & (pstrb == '1);

  assign job_take = hist_regs_offer_take;
  assign job_push = est_regs_cpl_valid;
  assign job_count = job_tail_q - job_head_q;
  assign job_queued = job_tail_q - job_offer_q;

  // Distances from head and offer are taken modulo the depth before the
  // compare
  always_comb begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      logic [TrkQueueW-1:0] from_head;
      logic [TrkQueueW-1:0] from_offer;
      from_head              = TrkQueueW'(entry) - job_head_q[TrkQueueW-1:0];
      from_offer             = TrkQueueW'(entry) - job_offer_q[TrkQueueW-1:0];
      job_outstanding[entry] = {1'b0, from_head} < job_count;
      job_untaken[entry]     = {1'b0, from_offer} < job_queued;
    end
  end

  // The abort marks every job not yet taken, and a job taken in the abort
  // cycle is marked by nyl_trk_hist
  always_comb begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      job_d[entry]         = job_q[entry];
      job_aborted_d[entry] = job_aborted_q[entry] | (abort_q & job_untaken[entry]);
      if (submit_ok && job_tail_q[TrkQueueW-1:0] == TrkQueueW'(entry)) begin
        job_d[entry]         = submit_job;
        job_aborted_d[entry] = 1'b0;
      end
    end
  end

  assign job_offer_d = job_offer_q + TrkQueueCntW'(job_take);
  assign job_tail_d  = job_tail_q + TrkQueueCntW'(submit_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head_q    <= '0;
      job_offer_q   <= '0;
      job_tail_q    <= '0;
      job_aborted_q <= '0;
      abort_q       <= 1'b0;
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
    end else begin
      job_head_q      <= job_head_q + TrkQueueCntW'(job_push);
      job_offer_q     <= job_offer_d;
      job_tail_q      <= job_tail_d;
      job_aborted_q   <= job_aborted_d;
      abort_q         <= setup_abort;
      offer_valid_q   <= job_offer_d != job_tail_d;
      offer_q.job     <= job_d[job_offer_d[TrkQueueW-1:0]];
      offer_q.aborted <= job_aborted_d[job_offer_d[TrkQueueW-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      if (submit_ok && job_tail_q[TrkQueueW-1:0] == TrkQueueW'(entry)) begin
        job_q[entry] <= submit_job;
      end
    end
  end

  assign regs_hist_offer_valid = offer_valid_q;
  assign regs_hist_offer       = offer_q;
  assign regs_units_abort      = abort_q;

  // ===========================================================================
  // Submit checks
  // ===========================================================================

  // A record pushed in the submit's cycle is seen first, so its job no longer
  // counts as outstanding
  logic         [TrkJobDepth-1:0] tag_match;
  logic                           submit_full;
  logic                           submit_tag;
  logic                           submit_range;
  logic                           levels_ascending;
  nyl_trk_dac_t                   level_offset     [TrkLevels];

  always_comb begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      tag_match[entry] = job_outstanding[entry] && job_q[entry].tag == pwdata[TrkTagW-1:0] &&
          !(job_push && job_head_q[TrkQueueW-1:0] == TrkQueueW'(entry));
    end
  end

  // Level offsets from level 0 up, with the hard level at zero
  always_comb begin
    for (int level = 0; level < TrkLevels; level++) begin
      if (level < TrkHardLevel) begin
        level_offset[level] = job_soft_q[level];
      end else if (level == TrkHardLevel) begin
        level_offset[level] = '0;
      end else begin
        level_offset[level] = job_soft_q[level-1];
      end
    end
  end

  always_comb begin
    case (job_cfg_q.planes)
      2'd2:
      levels_ascending = level_offset[1] < level_offset[3] && level_offset[3] < level_offset[5];
      2'd3: begin
        levels_ascending = 1'b1;
        for (int level = 1; level < TrkLevels; level++) begin
          if (level_offset[level-1] >= level_offset[level]) begin
            levels_ascending = 1'b0;
          end
        end
      end
      default: levels_ascending = 1'b1;
    endcase
  end

  assign submit_full = job_count == JobFull && !job_push;
  assign submit_tag = |tag_match;
  assign submit_range = job_cfg_q.planes == '0 || job_cfg_q.cols == '0 ||
      job_cfg_q.cols > TrkColW'(TrkMaxCols) || job_level_q.min_err == '0 || !levels_ascending;

  logic [TrkNumErr-1:0] submit_error;

  // First refusal in table order
  always_comb begin
    submit_error = '0;
    if (write_submit) begin
      if (submit_full) begin
        submit_error[TrkErrSubmitFull] = 1'b1;
      end else if (submit_tag) begin
        submit_error[TrkErrSubmitTag] = 1'b1;
      end else if (submit_range) begin
        submit_error[TrkErrSubmitRange] = 1'b1;
      end
    end
  end

  assign submit_ok = write_submit & ~|submit_error;

  // ===========================================================================
  // Completion queue
  // ===========================================================================

  nyl_trk_cpl_t                    cpl_q          [TrkCplDepth];
  logic         [   TrkQueueW-1:0] cpl_read_q;
  logic         [   TrkQueueW-1:0] cpl_write_q;
  logic         [TrkQueueCntW-1:0] cpl_count_q;
  logic         [TrkQueueCntW-1:0] cpl_count_d;
  logic         [TrkQueueCntW-1:0] cpl_reserved_q;
  logic         [TrkQueueCntW-1:0] cpl_reserved_d;
  logic                            cpl_room_q;
  logic                            pop_empty;
  logic                            pop_ok;
  nyl_trk_cpl_t                    cpl_head;

  assign pop_empty = write_pop & (cpl_count_q == '0);
  assign pop_ok = write_pop & ~pop_empty;

  assign cpl_count_d = cpl_count_q + TrkQueueCntW'(job_push) - TrkQueueCntW'(pop_ok);
  assign cpl_reserved_d = cpl_reserved_q + TrkQueueCntW'(est_regs_cpl_reserve) -
      TrkQueueCntW'(job_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_read_q     <= '0;
      cpl_write_q    <= '0;
      cpl_count_q    <= '0;
      cpl_reserved_q <= '0;
      cpl_room_q     <= 1'b1;
    end else begin
      cpl_read_q     <= cpl_read_q + TrkQueueW'(pop_ok);
      cpl_write_q    <= cpl_write_q + TrkQueueW'(job_push);
      cpl_count_q    <= cpl_count_d;
      cpl_reserved_q <= cpl_reserved_d;
      cpl_room_q     <= cpl_count_d + cpl_reserved_d < CplFull;
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      cpl_q[cpl_write_q] <= est_regs_cpl;
    end
  end

  assign cpl_head          = cpl_q[cpl_read_q];
  assign regs_est_cpl_room = cpl_room_q;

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
    err_set                     = submit_error;
    err_set[TrkErrBadAccess]    = bad_access;
    err_set[TrkErrUnknownFrame] = hist_regs_unknown;
    err_set[TrkErrPopEmpty]     = pop_empty;
    err_set[TrkErrCtxBusy]      = ctx_cmd_refused;
  end

  // A new event wins over a clear of the same bit
  assign err_clear    = write_err_status ? pwdata[TrkNumErr-1:0] : '0;
  assign err_d        = err_set | (err_q & ~err_clear);
  assign irq_enable_d = write_irq_enable ? pwdata[TrkNumIrq-1:0] : irq_enable_q;

  always_comb begin
    irq_status                   = '0;
    irq_status[TrkIrqCplReady]   = cpl_count_q != '0;
    irq_status[TrkIrqError]      = |err_q;
    irq_status_d                 = '0;
    irq_status_d[TrkIrqCplReady] = cpl_count_d != '0;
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
  assign apb_error = bad_access | (|submit_error) | pop_empty | ctx_cmd_refused;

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
    queue_status.job_count = job_count;
    queue_status.cpl_count = cpl_count_q;
    queue_status.job_full  = job_count == JobFull;
    queue_status.cpl_empty = cpl_count_q == '0;

    // Every head register reads zero while the queue is empty
    cpl_head0              = '0;
    cpl_head1              = '0;
    cpl_head2              = '0;
    if (cpl_count_q != '0) begin
      cpl_head0.valid    = 1'b1;
      cpl_head0.status   = cpl_head.status;
      cpl_head0.ctx      = cpl_head.ctx;
      cpl_head0.tag      = cpl_head.tag;
      cpl_head1.e01      = cpl_head.e01;
      cpl_head1.e10      = cpl_head.e10;
      cpl_head2.offset   = cpl_head.offset;
      cpl_head2.estimate = cpl_head.estimate;
    end

    ctx_status            = '0;
    ctx_status.ctx        = ctx_cmd_q.ctx;
    ctx_status.perr       = ctx_perr_q;
    ctx_status.invalid    = ctx_invalid_q;
    ctx_status.busy       = ctx_busy_q;

    job_soft0_read        = '0;
    job_soft0_read.offset = job_soft_q[2:0];
    job_soft1_read        = '0;
    job_soft1_read.offset = job_soft_q[5:3];
  end

  // Write-action registers read as zero
  always_comb begin
    read_data = '0;
    case (apb_sel)
      SelId:          read_data = TrkIdValue;
      SelCapability:  read_data = capability;
      SelJobCfg:      read_data = job_cfg_q;
      SelJobLevel:    read_data = job_level_q;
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
