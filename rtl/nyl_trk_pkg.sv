// =============================================================================
// nyl_trk_pkg.sv
// Tracking engine widths, structs, statuses and registers
// =============================================================================

package nyl_trk_pkg;

  // Not every unit uses every constant, and the register offsets are shared
  // with the firmware header.
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Limits
  // ===========================================================================

  localparam int unsigned TrkContexts = 256;
  localparam int unsigned TrkJobDepth = 8;
  localparam int unsigned TrkCplDepth = 8;
  localparam int unsigned TrkMaxCols = 152;
  localparam int unsigned TrkMaxPlanes = 3;
  localparam int unsigned TrkLevels = 7;
  localparam int unsigned TrkHardLevel = 3;
  localparam int unsigned TrkSoftLevels = 6;
  localparam int unsigned TrkLanes = 256;

  // Cycles from an accepted lookup to its response
  localparam int unsigned TrkLookupLat = 3;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned TrkTagW = 8;
  localparam int unsigned TrkCtxW = 8;
  localparam int unsigned TrkPlanesW = 2;
  localparam int unsigned TrkColW = 8;
  localparam int unsigned TrkCountW = 16;
  localparam int unsigned TrkMinErrW = 8;
  localparam int unsigned TrkQueueW = 3;
  localparam int unsigned TrkQueueCntW = 4;

  // Voltages are in DAC steps, integer at the ports and with four fractional
  // bits inside the engine
  localparam int unsigned TrkDacW = 8;
  localparam int unsigned TrkFracW = 4;
  localparam int unsigned TrkOffsetW = TrkDacW + TrkFracW;
  localparam int unsigned TrkSigmaW = 10;
  localparam int unsigned TrkGainW = 3;
  localparam int unsigned TrkStepW = 8;
  localparam int unsigned TrkPagesW = 14;

  typedef logic signed [TrkDacW-1:0] nyl_trk_dac_t;
  typedef logic signed [TrkOffsetW-1:0] nyl_trk_offset_t;
  typedef logic [TrkCountW-1:0] nyl_trk_count_t;

  // ===========================================================================
  // Context word
  // ===========================================================================

  // 63 bits, so the word and its parity bit fill one 64-bit macro row. The
  // low 31 bits are CTX_WDATA0 and CTX_RDATA0, the high 32 bits the second
  // register of each pair.
  typedef struct packed {
    logic [TrkPagesW-1:0] pages;
    logic [TrkStepW-1:0]  max_step;
    logic [TrkSigmaW-1:0] sigma;
    logic [TrkGainW-1:0]  gain;
    nyl_trk_offset_t      offset;
    nyl_trk_dac_t         upper;
    nyl_trk_dac_t         lower;
  } nyl_trk_ctx_t;

  localparam int unsigned TrkCtxWordW = $bits(nyl_trk_ctx_t);
  localparam int unsigned TrkCtxLowW = 31;

  // ===========================================================================
  // Jobs
  // ===========================================================================

  // Level offsets from the hard level, for levels 0 to 2 and 4 to 6
  typedef nyl_trk_dac_t [TrkSoftLevels-1:0] nyl_trk_soft_t;

  typedef struct packed {
    logic [TrkTagW-1:0]    tag;
    logic [TrkCtxW-1:0]    ctx;
    logic [TrkPlanesW-1:0] planes;
    logic [TrkColW-1:0]    cols;
    logic                  update;
    nyl_trk_dac_t          read_offset;
    logic [TrkMinErrW-1:0] min_err;
    nyl_trk_soft_t         soft_offset;
  } nyl_trk_job_t;

  // Job offered by nyl_trk_regs to nyl_trk_hist
  typedef struct packed {
    nyl_trk_job_t job;
    logic         aborted;
  } nyl_trk_offer_t;

  // Counts of one page with the fields of its job, nyl_trk_hist to
  // nyl_trk_est. Counts of levels that the job does not use are zero.
  typedef struct packed {
    nyl_trk_job_t                     job;
    logic                             aborted;
    logic                             input_error;
    nyl_trk_count_t                   n0;
    nyl_trk_count_t                   n1;
    nyl_trk_count_t [TrkLevels-1:0]   e10;
    nyl_trk_count_t [TrkLevels-1:0]   e01;
  } nyl_trk_page_t;

  // ===========================================================================
  // Completion records
  // ===========================================================================

  typedef enum logic [2:0] {
    TrkUpdated     = 3'd0,
    TrkClean       = 3'd1,
    TrkOneSided    = 3'd2,
    TrkNoUpdate    = 3'd3,
    TrkNoContext   = 3'd4,
    TrkInputError  = 3'd5,
    TrkParityError = 3'd6,
    TrkAborted     = 3'd7
  } nyl_trk_status_e;

  typedef struct packed {
    logic [TrkTagW-1:0] tag;
    logic [TrkCtxW-1:0] ctx;
    nyl_trk_status_e    status;
    nyl_trk_count_t     e10;
    nyl_trk_count_t     e01;
    nyl_trk_offset_t    estimate;
    nyl_trk_offset_t    offset;
  } nyl_trk_cpl_t;

  // ===========================================================================
  // APB context commands
  // ===========================================================================

  typedef struct packed {
    logic               write;
    logic [TrkCtxW-1:0] ctx;
    nyl_trk_ctx_t       word;
  } nyl_trk_ctx_cmd_t;

  // Read result of a context, to the estimator or to the APB read registers
  typedef struct packed {
    nyl_trk_ctx_t word;
    logic         valid;
    logic         perr;
  } nyl_trk_ctx_rsp_t;

  // ===========================================================================
  // Register map (byte offsets)
  // ===========================================================================

  localparam int unsigned TrkApbAddrW = 12;
  localparam int unsigned TrkApbDataW = 32;

  localparam logic [TrkApbAddrW-1:0] TrkRegId = 12'h000;
  localparam logic [TrkApbAddrW-1:0] TrkRegCapability = 12'h004;
  localparam logic [TrkApbAddrW-1:0] TrkRegJobCfg = 12'h010;
  localparam logic [TrkApbAddrW-1:0] TrkRegJobLevel = 12'h014;
  localparam logic [TrkApbAddrW-1:0] TrkRegJobSoft0 = 12'h018;
  localparam logic [TrkApbAddrW-1:0] TrkRegJobSoft1 = 12'h01C;
  localparam logic [TrkApbAddrW-1:0] TrkRegSubmit = 12'h020;
  localparam logic [TrkApbAddrW-1:0] TrkRegQueueStatus = 12'h024;
  localparam logic [TrkApbAddrW-1:0] TrkRegAbort = 12'h028;
  localparam logic [TrkApbAddrW-1:0] TrkRegCplHead0 = 12'h030;
  localparam logic [TrkApbAddrW-1:0] TrkRegCplHead1 = 12'h034;
  localparam logic [TrkApbAddrW-1:0] TrkRegCplHead2 = 12'h038;
  localparam logic [TrkApbAddrW-1:0] TrkRegCplPop = 12'h03C;
  localparam logic [TrkApbAddrW-1:0] TrkRegIrqStatus = 12'h040;
  localparam logic [TrkApbAddrW-1:0] TrkRegIrqEnable = 12'h044;
  localparam logic [TrkApbAddrW-1:0] TrkRegErrStatus = 12'h048;
  localparam logic [TrkApbAddrW-1:0] TrkRegCtxCmd = 12'h050;
  localparam logic [TrkApbAddrW-1:0] TrkRegCtxStatus = 12'h054;
  localparam logic [TrkApbAddrW-1:0] TrkRegCtxWdata0 = 12'h058;
  localparam logic [TrkApbAddrW-1:0] TrkRegCtxWdata1 = 12'h05C;
  localparam logic [TrkApbAddrW-1:0] TrkRegCtxRdata0 = 12'h060;
  localparam logic [TrkApbAddrW-1:0] TrkRegCtxRdata1 = 12'h064;

  // "NYT" and engine version 1
  localparam logic [TrkApbDataW-1:0] TrkIdValue = 32'h4E59_5401;

  // Error status bits
  localparam int unsigned TrkErrSubmitFull = 0;
  localparam int unsigned TrkErrSubmitTag = 1;
  localparam int unsigned TrkErrSubmitRange = 2;
  localparam int unsigned TrkErrBadAccess = 3;
  localparam int unsigned TrkErrUnknownFrame = 4;
  localparam int unsigned TrkErrPopEmpty = 5;
  localparam int unsigned TrkErrCtxBusy = 6;
  localparam int unsigned TrkNumErr = 7;

  // Interrupt causes
  localparam int unsigned TrkIrqCplReady = 0;
  localparam int unsigned TrkIrqError = 1;
  localparam int unsigned TrkNumIrq = 2;

  /* verilator lint_on UNUSEDPARAM */

endpackage
