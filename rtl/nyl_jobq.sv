// =============================================================================
// nyl_jobq.sv
// APB register file, code slots and job control
// =============================================================================

module nyl_jobq
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1,
    parameter bit          SoftInput     = 1'b1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // APB4
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic          [  ApbAddrW-1:0] paddr,
    input  logic          [  ApbDataW-1:0] pwdata,
    input  logic          [ApbDataW/8-1:0] pstrb,
    input  logic          [           2:0] pprot,
    output logic          [  ApbDataW-1:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    output logic                           irq,
    // Jobs to nyl_ingest
    output logic                           jobq_ingest_job_valid,
    output nyl_job_t                       jobq_ingest_job,
    input  logic                           ingest_jobq_job_ready,
    input  logic          [      TagW-1:0] ingest_jobq_lookup_tag,
    output logic                           jobq_ingest_tag_waiting,
    output logic                           jobq_ingest_tag_fenced,
    input  logic                           ingest_jobq_fence_set_valid,
    input  logic          [      TagW-1:0] ingest_jobq_fence_set_tag,
    input  logic                           ingest_jobq_fence_clear_valid,
    input  logic          [      TagW-1:0] ingest_jobq_fence_clear_tag,
    input  logic                           ingest_jobq_unknown_frame,
    // Abort flags and code slots to every unit
    output logic          [QueueDepth-1:0] jobq_abort,
    output nyl_code_hdr_t                  jobq_code_hdr                [NumCodes],
    // Code table writes, both copies
    output logic                           jobq_ct_wr_valid,
    output nyl_ct_addr_t                   jobq_ct_wr_addr,
    output nyl_ct_entry_t                  jobq_ct_wr_data,
    input  logic                           ct_jobq_clear_busy,
    // Completions from nyl_out
    input  logic                           out_jobq_cpl_valid,
    input  nyl_cpl_t                       out_jobq_cpl,
    input  logic          [     SlotW-1:0] out_jobq_cpl_slot,
    input  logic                           out_jobq_cpl_late_abort,
    output logic                           jobq_out_cpl_ready,
    // Counter events from the core
    input  nyl_perf_t                      core_jobq_perf
);

  // ===========================================================================
  // Register layouts
  // ===========================================================================

  typedef struct packed {
    logic [13:0]         reserved_hi;
    logic                soft_input;
    logic                early_decision;
    logic [6:0]          reserved_lo;
    logic [LaneCntW-1:0] lanes;
  } capability_reg_t;

  typedef struct packed {
    logic [2:0]      reserved_3;
    logic [4:0]      queue_depth;
    logic [1:0]      reserved_2;
    logic [DegW-1:0] degree;
    logic [ColW-1:0] cols;
    logic [2:0]      reserved_1;
    logic [RowW-1:0] rows;
  } limits_reg_t;

  typedef struct packed {
    logic [11:0]        reserved;
    logic [StallW-1:0]  stall_window;
    logic [IterW-1:0]   limit;
    logic               ed_enable;
    logic [OffsetW-1:0] offset;
    logic [PlanesW-1:0] planes;
    logic [CodeW-1:0]   code;
  } job_cfg_reg_t;

  typedef struct packed {
    logic [12:0] reserved_hi;
    logic        ct_clearing;
    logic        cpl_empty;
    logic        job_full;
    logic [2:0]  reserved_2;
    logic [4:0]  cpl_count;
    logic [2:0]  reserved_1;
    logic [4:0]  job_count;
  } queue_status_reg_t;

  typedef struct packed {
    logic             valid;
    logic [6:0]       reserved_3;
    logic [IterW-1:0] iterations;
    logic             reserved_2;
    nyl_mem_e         mem;
    logic             reserved_1;
    nyl_status_e      status;
    logic [TagW-1:0]  tag;
  } cpl_head0_reg_t;

  typedef struct packed {
    logic [13:0]      reserved_hi;
    logic [CodeW-1:0] code;
    logic [5:0]       reserved_lo;
    logic [EdgeW-1:0] entry;
  } ct_addr_reg_t;

  typedef struct packed {
    logic [15:0]       reserved;
    logic [ShiftW-1:0] shift;
    logic [ColW-1:0]   column;
  } ct_data_reg_t;

  typedef struct packed {
    logic            valid;
    logic [14:0]     reserved_2;
    logic [ColW-1:0] cols;
    logic [2:0]      reserved_1;
    logic [RowW-1:0] rows;
  } code_cfg_reg_t;

  localparam int unsigned AbortAllBit = 8;
  localparam int unsigned PerfClearBit = 0;
  localparam int unsigned NumPerf = 7;
  localparam int unsigned WordLsb = 2;
  localparam int unsigned WordW = 3;
  localparam int unsigned CodeSlotLsb = $clog2(RegCodeStride);
  localparam int unsigned CodeRegionLsb = CodeSlotLsb + CodeW;
  localparam int unsigned PerfRegionLsb = WordLsb + WordW;
  localparam int unsigned DegWordBits = DegPerWord * DegW;

  // A code must leave at least one payload bit ahead of the CRC (two
  // information columns at Z = 32)
  localparam int unsigned MinInfoCols = CrcW / Lanes + 1;

  typedef enum logic [2:0] {
    PerfBusy   = 3'd0,
    PerfUseful = 3'd1,
    PerfStall  = 3'd2,
    PerfPostWr = 3'd3,
    PerfSignWr = 3'd4,
    PerfMagWr  = 3'd5,
    PerfJobs   = 3'd6
  } perf_e;

  // ===========================================================================
  // Address decode
  // ===========================================================================

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelCapability,
    SelLimits,
    SelJobCfg,
    SelJobLlr0,
    SelJobLlr1,
    SelJobThr,
    SelSubmit,
    SelQueueStatus,
    SelAbort,
    SelTagRelease,
    SelCplHead0,
    SelCplHead1,
    SelCplPop,
    SelIrqStatus,
    SelIrqEnable,
    SelErrStatus,
    SelCtAddr,
    SelCtData,
    SelCodeCfg,
    SelCodeDeg,
    SelPerfCtrl,
    SelPerfCount
  } reg_sel_e;

  reg_sel_e             apb_sel;
  logic     [WordW-1:0] apb_word;
  logic     [CodeW-1:0] apb_code;
  logic     [WordW-1:0] apb_deg_word;
  logic     [WordW-1:0] apb_perf_index;
  logic                 apb_aligned;
  logic                 apb_read_only;

  assign apb_word       = paddr[WordLsb+:WordW];
  assign apb_code       = paddr[CodeSlotLsb+:CodeW];
  assign apb_deg_word   = apb_word - RegCodeDeg0[WordLsb+:WordW];
  assign apb_perf_index = apb_word - RegPerfBusy[WordLsb+:WordW];
  assign apb_aligned    = paddr[WordLsb-1:0] == '0;

  always_comb begin
    apb_sel = SelNone;
    case (paddr)
      RegId:          apb_sel = SelId;
      RegCapability:  apb_sel = SelCapability;
      RegLimits:      apb_sel = SelLimits;
      RegJobCfg:      apb_sel = SelJobCfg;
      RegJobLlr0:     apb_sel = SelJobLlr0;
      RegJobLlr1:     apb_sel = SelJobLlr1;
      RegJobThr:      apb_sel = SelJobThr;
      RegSubmit:      apb_sel = SelSubmit;
      RegQueueStatus: apb_sel = SelQueueStatus;
      RegAbort:       apb_sel = SelAbort;
      RegTagRelease:  apb_sel = SelTagRelease;
      RegCplHead0:    apb_sel = SelCplHead0;
      RegCplHead1:    apb_sel = SelCplHead1;
      RegCplPop:      apb_sel = SelCplPop;
      RegIrqStatus:   apb_sel = SelIrqStatus;
      RegIrqEnable:   apb_sel = SelIrqEnable;
      RegErrStatus:   apb_sel = SelErrStatus;
      RegCtAddr:      apb_sel = SelCtAddr;
      RegCtData:      apb_sel = SelCtData;
      default: begin
        if (apb_aligned &&
            paddr[ApbAddrW-1:CodeRegionLsb] == RegCodeBase[ApbAddrW-1:CodeRegionLsb]) begin
          if (apb_word == RegCodeCfg[WordLsb+:WordW]) begin
            apb_sel = SelCodeCfg;
          end else if (apb_deg_word < WordW'(CodeDegWords)) begin
            apb_sel = SelCodeDeg;
          end
        end else if (apb_aligned &&
                     paddr[ApbAddrW-1:PerfRegionLsb] == RegPerfCtrl[ApbAddrW-1:PerfRegionLsb]) begin
          apb_sel = (apb_word == RegPerfCtrl[WordLsb+:WordW]) ? SelPerfCtrl : SelPerfCount;
        end
      end
    endcase
  end

  always_comb begin
    unique case (apb_sel)
      SelId, SelCapability, SelLimits, SelQueueStatus, SelCplHead0, SelCplHead1, SelIrqStatus,
      SelPerfCount:
      apb_read_only = 1'b1;
      default: apb_read_only = 1'b0;
    endcase
  end

  // ===========================================================================
  // APB phases
  // ===========================================================================

  // Low through reset, so a transfer begun before the logic is out of reset
  // waits in its access phase
  logic apb_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  // Every transfer has one wait state. Checks and side effects take place in
  // the first access cycle and the response is registered for the second, so
  // no APB input reaches pready, pslverr or prdata in the same cycle.
  logic apb_access;
  logic apb_capture;
  logic apb_response_q;
  logic bad_access;
  logic reg_write;

  assign apb_access = psel & penable & apb_ready_q & ~apb_response_q;
  assign apb_capture = psel & ~apb_access & ~apb_response_q;
  assign bad_access = apb_access & ((apb_sel == SelNone) ||
                                    (pwrite && (apb_read_only || pstrb != '1)));
  assign reg_write = apb_access & pwrite & ~bad_access;

  logic write_job_cfg;
  logic write_job_llr0;
  logic write_job_llr1;
  logic write_job_thr;
  logic write_submit;
  logic write_abort;
  logic write_release;
  logic write_pop;
  logic write_irq_enable;
  logic write_err_status;
  logic write_ct_addr;
  logic write_ct_data;
  logic write_code_cfg;
  logic write_code_deg;
  logic write_perf_ctrl;

  assign write_job_cfg    = reg_write && apb_sel == SelJobCfg;
  assign write_job_llr0   = reg_write && apb_sel == SelJobLlr0;
  assign write_job_llr1   = reg_write && apb_sel == SelJobLlr1;
  assign write_job_thr    = reg_write && apb_sel == SelJobThr;
  assign write_submit     = reg_write && apb_sel == SelSubmit;
  assign write_abort      = reg_write && apb_sel == SelAbort;
  assign write_release    = reg_write && apb_sel == SelTagRelease;
  assign write_pop        = reg_write && apb_sel == SelCplPop;
  assign write_irq_enable = reg_write && apb_sel == SelIrqEnable;
  assign write_err_status = reg_write && apb_sel == SelErrStatus;
  assign write_ct_addr    = reg_write && apb_sel == SelCtAddr;
  assign write_ct_data    = reg_write && apb_sel == SelCtData;
  assign write_code_cfg   = reg_write && apb_sel == SelCodeCfg;
  assign write_code_deg   = reg_write && apb_sel == SelCodeDeg;
  assign write_perf_ctrl  = reg_write && apb_sel == SelPerfCtrl;

  // ===========================================================================
  // Staged job
  // ===========================================================================

  job_cfg_reg_t                        job_cfg_q;
  logic         [NumLlr-1:0][LlrW-1:0] job_llr_q;
  logic         [NumThr-1:0][ThrW-1:0] job_threshold_q;
  job_cfg_reg_t                        job_cfg_write;

  always_comb begin
    job_cfg_write          = job_cfg_reg_t'(pwdata);
    job_cfg_write.reserved = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cfg_q       <= '0;
      job_llr_q       <= '0;
      job_threshold_q <= '0;
    end else begin
      if (write_job_cfg) begin
        job_cfg_q <= job_cfg_write;
      end
      if (write_job_llr0) begin
        job_llr_q[NumLlr/2-1:0] <= pwdata;
      end
      if (write_job_llr1) begin
        job_llr_q[NumLlr-1:NumLlr/2] <= pwdata;
      end
      if (write_job_thr) begin
        for (int k = 0; k < NumThr; k++) begin
          job_threshold_q[k] <= pwdata[8*k+:ThrW];
        end
      end
    end
  end

  nyl_job_desc_t submit_desc;

  always_comb begin
    submit_desc              = '0;
    submit_desc.tag          = pwdata[TagW-1:0];
    submit_desc.code         = job_cfg_q.code;
    submit_desc.planes       = job_cfg_q.planes;
    submit_desc.offset       = job_cfg_q.offset;
    submit_desc.ed_enable    = job_cfg_q.ed_enable;
    submit_desc.limit        = job_cfg_q.limit;
    submit_desc.stall_window = job_cfg_q.stall_window;
    submit_desc.llr          = job_llr_q;
    submit_desc.threshold    = job_threshold_q;
  end

  // ===========================================================================
  // Code slots
  // ===========================================================================

  nyl_code_hdr_t                code_hdr_q      [NumCodes];
  ct_addr_reg_t                 ct_addr_q;
  logic          [NumCodes-1:0] code_busy;
  logic          [ MaxRows-1:0] code_deg_ok     [NumCodes];
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the written word
  code_cfg_reg_t                code_cfg_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         code_cfg_ok;
  logic                         code_locked;
  logic                         code_header_bad;
  logic                         ct_data_ok;
  logic                         ct_data_clearing;

  assign code_cfg_write = code_cfg_reg_t'(pwdata);

  always_comb begin
    for (int code = 0; code < NumCodes; code++) begin
      for (int row = 0; row < MaxRows; row++) begin
        code_deg_ok[code][row] = code_hdr_q[code].degree[row] >= DegW'(MinDeg) &&
            code_hdr_q[code].degree[row] <= DegW'(MaxDeg);
      end
    end
  end

  // Header range check
  always_comb begin
    code_cfg_ok = code_cfg_write.rows >= RowW'(MinRows) && code_cfg_write.rows <= RowW'(MaxRows) &&
        code_cfg_write.cols >= ColW'(code_cfg_write.rows) + ColW'(MinInfoCols) &&
        code_cfg_write.cols <= ColW'(MaxCols);
    for (int row = 0; row < MaxRows; row++) begin
      if (RowW'(row) < code_cfg_write.rows && !code_deg_ok[apb_code][row]) begin
        code_cfg_ok = 1'b0;
      end
    end
  end

  always_comb begin
    code_locked     = 1'b0;
    code_header_bad = 1'b0;
    if (write_code_cfg) begin
      code_locked     = code_busy[apb_code];
      code_header_bad = !code_busy[apb_code] && code_cfg_write.valid && !code_cfg_ok;
    end
    if (write_code_deg) begin
      code_locked = code_hdr_q[apb_code].valid;
    end
    if (write_ct_data && !ct_jobq_clear_busy) begin
      code_locked     = code_hdr_q[ct_addr_q.code].valid;
      code_header_bad = !code_hdr_q[ct_addr_q.code].valid && ct_addr_q.entry >= EdgeW'(MaxEdges);
    end
  end

  assign ct_data_clearing = write_ct_data & ct_jobq_clear_busy;
  assign ct_data_ok = write_ct_data & ~code_locked & ~code_header_bad & ~ct_jobq_clear_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int code = 0; code < NumCodes; code++) begin
        code_hdr_q[code] <= '0;
      end
    end else begin
      for (int code = 0; code < NumCodes; code++) begin
        if (write_code_cfg && apb_code == CodeW'(code) && !code_locked && !code_header_bad) begin
          code_hdr_q[code].valid <= code_cfg_write.valid;
          code_hdr_q[code].rows  <= code_cfg_write.rows;
          code_hdr_q[code].cols  <= code_cfg_write.cols;
        end
        for (int word = 0; word < CodeDegWords; word++) begin
          if (write_code_deg && apb_code == CodeW'(code) && apb_deg_word == WordW'(word) &&
              !code_locked) begin
            code_hdr_q[code].degree[word*DegPerWord+:DegPerWord] <= pwdata[DegWordBits-1:0];
          end
        end
      end
    end
  end

  assign jobq_code_hdr = code_hdr_q;

  // ===========================================================================
  // Code table window
  // ===========================================================================

  ct_addr_reg_t  ct_addr_write;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the written word
  ct_data_reg_t  ct_data_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          ct_wr_valid_q;
  nyl_ct_addr_t  ct_wr_addr_q;
  nyl_ct_entry_t ct_wr_data_q;

  always_comb begin
    ct_addr_write             = ct_addr_reg_t'(pwdata);
    ct_addr_write.reserved_hi = '0;
    ct_addr_write.reserved_lo = '0;
  end

  assign ct_data_write = ct_data_reg_t'(pwdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_addr_q     <= '0;
      ct_wr_valid_q <= 1'b0;
    end else begin
      if (write_ct_addr) begin
        ct_addr_q <= ct_addr_write;
      end else if (ct_data_ok) begin
        ct_addr_q.entry <= ct_addr_q.entry + 1'b1;
      end
      ct_wr_valid_q <= ct_data_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (ct_data_ok) begin
      ct_wr_addr_q.code   <= ct_addr_q.code;
      ct_wr_addr_q.entry  <= ct_addr_q.entry;
      ct_wr_data_q.column <= ct_data_write.column;
      ct_wr_data_q.shift  <= ct_data_write.shift;
    end
  end

  assign jobq_ct_wr_valid = ct_wr_valid_q;
  assign jobq_ct_wr_addr  = ct_wr_addr_q;
  assign jobq_ct_wr_data  = ct_wr_data_q;

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic                          submit_ok;
  logic                          pop_ok;
  logic                          queue_full;
  logic                          tag_live;
  logic                          tag_fenced;
  logic                          abort_miss;
  logic     [           SlotW:0] job_count;
  logic     [$clog2(CplDepth):0] cpl_count;
  logic                          cpl_pending_next;
  nyl_cpl_t                      cpl_head;
  logic                          cpl_push;

  nyl_jobq_queue u_queue (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .jobq_queue_submit_valid      (submit_ok),
      .jobq_queue_submit_desc       (submit_desc),
      .jobq_queue_tag               (pwdata[TagW-1:0]),
      .jobq_queue_abort_valid       (write_abort),
      .jobq_queue_abort_all         (pwdata[AbortAllBit]),
      .jobq_queue_release_valid     (write_release),
      .jobq_queue_pop_valid         (pop_ok),
      .queue_jobq_full              (queue_full),
      .queue_jobq_tag_live          (tag_live),
      .queue_jobq_tag_fenced        (tag_fenced),
      .queue_jobq_abort_miss        (abort_miss),
      .queue_jobq_code_busy         (code_busy),
      .queue_jobq_job_count         (job_count),
      .queue_jobq_cpl_count         (cpl_count),
      .queue_jobq_cpl_pending_next  (cpl_pending_next),
      .queue_jobq_cpl_head          (cpl_head),
      .queue_jobq_cpl_push          (cpl_push),
      .jobq_ingest_job_valid        (jobq_ingest_job_valid),
      .jobq_ingest_job              (jobq_ingest_job),
      .ingest_jobq_job_ready        (ingest_jobq_job_ready),
      .ingest_jobq_lookup_tag       (ingest_jobq_lookup_tag),
      .jobq_ingest_tag_waiting      (jobq_ingest_tag_waiting),
      .jobq_ingest_tag_fenced       (jobq_ingest_tag_fenced),
      .ingest_jobq_fence_set_valid  (ingest_jobq_fence_set_valid),
      .ingest_jobq_fence_set_tag    (ingest_jobq_fence_set_tag),
      .ingest_jobq_fence_clear_valid(ingest_jobq_fence_clear_valid),
      .ingest_jobq_fence_clear_tag  (ingest_jobq_fence_clear_tag),
      .jobq_abort                   (jobq_abort),
      .out_jobq_cpl_valid           (out_jobq_cpl_valid),
      .out_jobq_cpl                 (out_jobq_cpl),
      .jobq_out_cpl_ready           (jobq_out_cpl_ready)
  );

  // Completions always name the head slot, which the checker asserts
  logic unused_cpl_slot;
  assign unused_cpl_slot = ^out_jobq_cpl_slot;

  // ===========================================================================
  // Submit and pop checks
  // ===========================================================================

  logic [NumErr-1:0] submit_error;
  logic              submit_feature_bad;
  logic              pop_empty;

  assign submit_feature_bad = job_cfg_q.planes == '0 ||
      (!SoftInput && job_cfg_q.planes > PlanesW'(1)) || (!EarlyDecision && job_cfg_q.ed_enable);

  // First refusal in documented order
  always_comb begin
    submit_error = '0;
    if (write_submit) begin
      if (queue_full) begin
        submit_error[ErrSubmitFull] = 1'b1;
      end else if (tag_live) begin
        submit_error[ErrSubmitTag] = 1'b1;
      end else if (!code_hdr_q[job_cfg_q.code].valid) begin
        submit_error[ErrSubmitCode] = 1'b1;
      end else if (submit_feature_bad) begin
        submit_error[ErrSubmitFeature] = 1'b1;
      end else if (tag_fenced) begin
        submit_error[ErrSubmitFenced] = 1'b1;
      end
    end

    // The table clearing after reset comes first
    if (write_submit && ct_jobq_clear_busy) begin
      submit_error                = '0;
      submit_error[ErrCtClearing] = 1'b1;
    end
  end

  assign submit_ok = write_submit & ~|submit_error;
  assign pop_empty = write_pop & (cpl_count == '0);
  assign pop_ok    = write_pop & ~pop_empty;

  // ===========================================================================
  // Errors and interrupt
  // ===========================================================================

  logic [NumErr-1:0] err_q;
  logic [NumErr-1:0] err_set;
  logic [NumErr-1:0] err_clear;
  logic [NumErr-1:0] err_d;
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_enable_d;
  logic [NumIrq-1:0] irq_status;
  logic [NumIrq-1:0] irq_status_d;
  logic              irq_q;

  always_comb begin
    err_set                  = submit_error;
    err_set[ErrCodeLocked]   = code_locked;
    err_set[ErrCodeHeader]   = code_header_bad;
    err_set[ErrBadAccess]    = bad_access;
    err_set[ErrUnknownFrame] = ingest_jobq_unknown_frame;
    err_set[ErrAbortMiss]    = abort_miss;
    err_set[ErrLateAbort]    = cpl_push & out_jobq_cpl_late_abort;
    err_set[ErrPopEmpty]     = pop_empty;
    err_set[ErrCtClearing]   = submit_error[ErrCtClearing] | ct_data_clearing;
  end

  // A new event wins over a write-one-to-clear of the same bit
  assign err_clear = write_err_status ? pwdata[NumErr-1:0] : '0;
  assign err_d = err_set | (err_q & ~err_clear);
  assign irq_enable_d = write_irq_enable ? pwdata[NumIrq-1:0] : irq_enable_q;

  always_comb begin
    irq_status                = '0;
    irq_status[IrqCplReady]   = cpl_count != '0;
    irq_status[IrqError]      = |err_q;
    irq_status_d              = '0;
    irq_status_d[IrqCplReady] = cpl_pending_next;
    irq_status_d[IrqError]    = |err_d;
  end

  // The interrupt flop loads from next-state values, so irq follows
  // IRQ_STATUS and IRQ_ENABLE in the same cycle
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

  logic apb_error;
  logic apb_error_q;

  assign apb_error = bad_access | (|submit_error) | code_locked | code_header_bad | pop_empty |
      ct_data_clearing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_response_q <= 1'b0;
      apb_error_q    <= 1'b0;
    end else begin
      apb_response_q <= apb_access;
      apb_error_q    <= apb_error;
    end
  end

  assign irq     = irq_q;
  assign pready  = apb_response_q;
  assign pslverr = apb_error_q;

  // ===========================================================================
  // Performance counters
  // ===========================================================================

  logic [ApbDataW-1:0] perf_count_q[NumPerf];
  logic [LaneCntW-1:0] perf_step   [NumPerf];
  logic                perf_clear;

  assign perf_clear = write_perf_ctrl & pwdata[PerfClearBit];

  always_comb begin
    perf_step[PerfBusy]   = LaneCntW'(core_jobq_perf.busy);
    perf_step[PerfUseful] = LaneCntW'(core_jobq_perf.useful);
    perf_step[PerfStall]  = LaneCntW'(core_jobq_perf.stall);
    perf_step[PerfPostWr] = core_jobq_perf.post_lanes;
    perf_step[PerfSignWr] = core_jobq_perf.sign_lanes;
    perf_step[PerfMagWr]  = core_jobq_perf.mag_lanes;
    perf_step[PerfJobs]   = LaneCntW'(cpl_push);
  end

  // A clear wins over the events of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NumPerf; index++) begin
        perf_count_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NumPerf; index++) begin
        if (perf_clear) begin
          perf_count_q[index] <= '0;
        end else if (perf_step[index] != '0) begin
          perf_count_q[index] <= perf_count_q[index] + ApbDataW'(perf_step[index]);
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  capability_reg_t                     capability;
  limits_reg_t                         limits;
  queue_status_reg_t                   queue_status;
  cpl_head0_reg_t                      cpl_head0;
  code_cfg_reg_t                       code_cfg_read;
  logic              [DegWordBits-1:0] code_deg_read;
  logic              [   ApbDataW-1:0] read_data;
  logic              [   ApbDataW-1:0] read_data_q;

  always_comb begin
    capability                = '0;
    capability.lanes          = LaneCntW'(Lanes);
    capability.early_decision = EarlyDecision;
    capability.soft_input     = SoftInput;

    limits                    = '0;
    limits.rows               = RowW'(MaxRows);
    limits.cols               = ColW'(MaxCols);
    limits.degree             = DegW'(MaxDeg);
    limits.queue_depth        = 5'(QueueDepth);

    queue_status              = '0;
    queue_status.job_count    = job_count;
    queue_status.cpl_count    = cpl_count;
    queue_status.job_full     = job_count == (SlotW + 1)'(QueueDepth);
    queue_status.cpl_empty    = cpl_count == '0;
    queue_status.ct_clearing  = ct_jobq_clear_busy;

    cpl_head0                 = '0;
    if (cpl_count != '0) begin
      cpl_head0.valid      = 1'b1;
      cpl_head0.iterations = cpl_head.iterations;
      cpl_head0.mem        = cpl_head.mem;
      cpl_head0.status     = cpl_head.status;
      cpl_head0.tag        = cpl_head.tag;
    end

    code_cfg_read       = '0;
    code_cfg_read.valid = code_hdr_q[apb_code].valid;
    code_cfg_read.rows  = code_hdr_q[apb_code].rows;
    code_cfg_read.cols  = code_hdr_q[apb_code].cols;
    code_deg_read       = code_hdr_q[apb_code].degree[apb_deg_word*DegPerWord+:DegPerWord];
  end

  // Write-only and write-action registers read as zero
  always_comb begin
    read_data = '0;
    case (apb_sel)
      SelId:          read_data = IdValue;
      SelCapability:  read_data = capability;
      SelLimits:      read_data = limits;
      SelJobCfg:      read_data = job_cfg_q;
      SelJobLlr0:     read_data = job_llr_q[NumLlr/2-1:0];
      SelJobLlr1:     read_data = job_llr_q[NumLlr-1:NumLlr/2];
      SelJobThr: begin
        for (int k = 0; k < NumThr; k++) begin
          read_data[8*k+:ThrW] = job_threshold_q[k];
        end
      end
      SelQueueStatus: read_data = queue_status;
      SelCplHead0:    read_data = cpl_head0;
      SelCplHead1: begin
        if (cpl_count != '0) begin
          read_data[UnsatW-1:0] = cpl_head.unsat;
        end
      end
      SelIrqStatus:   read_data[NumIrq-1:0] = irq_status;
      SelIrqEnable:   read_data[NumIrq-1:0] = irq_enable_q;
      SelErrStatus:   read_data[NumErr-1:0] = err_q;
      SelCtAddr:      read_data = ct_addr_q;
      SelCodeCfg:     read_data = code_cfg_read;
      SelCodeDeg:     read_data[DegWordBits-1:0] = code_deg_read;
      SelPerfCount:   read_data = perf_count_q[apb_perf_index];
      default:        read_data = '0;
    endcase
  end

  // Read data is captured in the setup phase, so a read returns the register
  // as it stood then
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (apb_capture) begin
      read_data_q <= read_data;
    end
  end

  assign prdata = read_data_q;

  // Unused inputs
  logic unused_pprot;
  assign unused_pprot = ^pprot;

endmodule
