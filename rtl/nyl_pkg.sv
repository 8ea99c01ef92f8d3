// =============================================================================
// nyl_pkg.sv
// Shared widths, structs, status codes and registers
// =============================================================================

package nyl_pkg;

  // Not every build or unit uses every constant, and the register offsets are
  // shared with the firmware header.
  /* verilator lint_off UNUSEDPARAM */

  // ===========================================================================
  // Code limits
  // ===========================================================================

  localparam int unsigned MaxRows = 20;
  localparam int unsigned MaxCols = 152;
  localparam int unsigned MaxDeg = 40;
  localparam int unsigned MaxEdges = 800;
  localparam int unsigned NumCodes = 4;
  localparam int unsigned MinRows = 4;
  localparam int unsigned MinDeg = 4;
  localparam int unsigned DefaultLanes = 256;

  // The information bits of a codeword end with its CRC-32
  localparam int unsigned CrcW = 32;

  localparam int unsigned RowW = 5;
  localparam int unsigned ColW = 8;
  localparam int unsigned DegW = 6;
  localparam int unsigned EdgeW = 10;
  localparam int unsigned ShiftW = 8;
  localparam int unsigned CodeW = 2;
  localparam int unsigned LaneCntW = 9;

  // ===========================================================================
  // Fixed point
  // ===========================================================================

  localparam int unsigned PostW = 8;
  localparam int unsigned MagW = 5;
  localparam int unsigned LlrW = 8;
  localparam int signed PostMax = 127;
  localparam int unsigned MagMax = 31;

  // ===========================================================================
  // Jobs
  // ===========================================================================

  localparam int unsigned TagW = 8;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned SlotW = 4;
  localparam int unsigned CplDepth = 16;
  localparam int unsigned IterW = 8;
  localparam int unsigned UnsatW = 13;
  localparam int unsigned StallW = 4;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned NumThr = 4;
  localparam int unsigned ThrW = 7;
  localparam int unsigned NumLlr = 8;
  localparam int unsigned PlanesW = 2;
  localparam int unsigned SeqW = 4;

  // ===========================================================================
  // Core pipeline contract
  // ===========================================================================

  // Cycles from the issue of a layer's last read to the first write-pass pop
  localparam int unsigned LastReadToPop = 6;
  // Cycles from a write-pass pop to its posterior commit
  localparam int unsigned PopToCommit = 5;
  // Q FIFO entries (two layers of the widest row)
  localparam int unsigned QFifoDepth = 80;
  // Latency of nyl_popcount
  localparam int unsigned PopcountLat = 3;

  // ===========================================================================
  // Status and memory codes
  // ===========================================================================

  typedef enum logic [2:0] {
    StSuccess     = 3'd0,
    StCrcFail     = 3'd1,
    StLimit       = 3'd2,
    StStall       = 3'd3,
    StAborted     = 3'd4,
    StParityError = 3'd5,
    StInputError  = 3'd6
  } nyl_status_e;

  typedef enum logic [2:0] {
    MemNone      = 3'd0,
    MemPosterior = 3'd1,
    MemSign      = 3'd2,
    MemMagnitude = 3'd3,
    MemQFifo     = 3'd4,
    MemCodeA     = 3'd5,
    MemCodeB     = 3'd6
  } nyl_mem_e;

  // ===========================================================================
  // Memory lanes
  // ===========================================================================

  typedef logic signed [PostW-1:0] nyl_post_t;

  // Posterior bank lane (the frozen bit is stored only with early decision)
  typedef struct packed {
    logic      frozen;
    nyl_post_t post;
  } nyl_post_lane_t;

  // Q FIFO lane (applied carries the sign-memory applied bit to the write pass)
  typedef struct packed {
    logic      applied;
    logic      frozen;
    logic      read_sign;
    nyl_post_t q;
  } nyl_q_lane_t;

  // Sign memory lane (the applied bit is stored only with early decision)
  typedef struct packed {
    logic applied;
    logic sign;
  } nyl_sign_lane_t;

  // Magnitude memory lane
  typedef struct packed {
    logic [MagW-1:0] min1;
    logic [MagW-1:0] min2;
    logic [DegW-1:0] index;
  } nyl_mag_lane_t;

  // Finished check record lane
  typedef struct packed {
    nyl_mag_lane_t mag;
    logic          parity;
    logic          check;
  } nyl_rec_lane_t;

  // ===========================================================================
  // Code tables
  // ===========================================================================

  typedef struct packed {
    logic [ColW-1:0]   column;
    logic [ShiftW-1:0] shift;
  } nyl_ct_entry_t;

  typedef struct packed {
    logic [CodeW-1:0] code;
    logic [EdgeW-1:0] entry;
  } nyl_ct_addr_t;

  typedef struct packed {
    logic                           valid;
    logic [RowW-1:0]                rows;
    logic [ColW-1:0]                cols;
    logic [MaxRows-1:0][DegW-1:0]   degree;
  } nyl_code_hdr_t;

  // ===========================================================================
  // Jobs, tokens and completions
  // ===========================================================================

  typedef struct packed {
    logic [TagW-1:0]               tag;
    logic [CodeW-1:0]              code;
    logic [PlanesW-1:0]            planes;
    logic [OffsetW-1:0]            offset;
    logic                          ed_enable;
    logic [IterW-1:0]              limit;
    logic [StallW-1:0]             stall_window;
    logic [NumLlr-1:0][LlrW-1:0]   llr;
    logic [NumThr-1:0][ThrW-1:0]   threshold;
  } nyl_job_desc_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    nyl_job_desc_t    desc;
  } nyl_job_t;

  // Bank token passed nyl_ingest -> core -> nyl_out
  typedef struct packed {
    nyl_job_t          job;
    logic              bank;
    logic              loaded;
    logic              clean;
    nyl_status_e       status;
    nyl_mem_e          mem;
    logic [IterW-1:0]  iterations;
    logic [UnsatW-1:0] unsat;
  } nyl_token_t;

  typedef struct packed {
    logic [TagW-1:0]   tag;
    nyl_status_e       status;
    nyl_mem_e          mem;
    logic [IterW-1:0]  iterations;
    logic [UnsatW-1:0] unsat;
  } nyl_cpl_t;

  // ===========================================================================
  // Core operations and reports
  // ===========================================================================

  typedef struct packed {
    logic [SeqW-1:0]   seq;
    logic [RowW-1:0]   layer;
    logic [IterW-1:0]  iteration;
    logic [EdgeW-1:0]  edge_index;
    logic [DegW-1:0]   position;
    logic [ColW-1:0]   column;
    logic [ShiftW-1:0] shift;
    logic              first;
    logic              last;
    logic              fresh;
    logic              final_layer;
    logic              void_op;
  } nyl_op_t;

  typedef struct packed {
    logic [SeqW-1:0]  seq;
    logic [RowW-1:0]  layer;
    logic [IterW-1:0] iteration;
    logic             final_layer;
  } nyl_layer_id_t;

  typedef enum logic [2:0] {
    StopNone      = 3'd0,
    StopConverged = 3'd1,
    StopLimit     = 3'd2,
    StopStall     = 3'd3,
    StopAbort     = 3'd4,
    StopParity    = 3'd5
  } nyl_stop_e;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    nyl_stop_e       stop;
  } nyl_verdict_t;

  typedef struct packed {
    logic                busy;
    logic                useful;
    logic                stall;
    logic [LaneCntW-1:0] post_lanes;
    logic [LaneCntW-1:0] sign_lanes;
    logic [LaneCntW-1:0] mag_lanes;
  } nyl_perf_t;

  // ===========================================================================
  // Register map (byte offsets)
  // ===========================================================================

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCapability = 12'h004;
  localparam logic [ApbAddrW-1:0] RegLimits = 12'h008;
  localparam logic [ApbAddrW-1:0] RegJobCfg = 12'h010;
  localparam logic [ApbAddrW-1:0] RegJobLlr0 = 12'h014;
  localparam logic [ApbAddrW-1:0] RegJobLlr1 = 12'h018;
  localparam logic [ApbAddrW-1:0] RegJobThr = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegSubmit = 12'h020;
  localparam logic [ApbAddrW-1:0] RegQueueStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] RegAbort = 12'h028;
  localparam logic [ApbAddrW-1:0] RegTagRelease = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegCplHead0 = 12'h030;
  localparam logic [ApbAddrW-1:0] RegCplHead1 = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCplPop = 12'h038;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h040;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h044;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h048;
  localparam logic [ApbAddrW-1:0] RegCtAddr = 12'h050;
  localparam logic [ApbAddrW-1:0] RegCtData = 12'h054;
  localparam logic [ApbAddrW-1:0] RegCodeBase = 12'h080;
  localparam logic [ApbAddrW-1:0] RegCodeStride = 12'h020;
  localparam logic [ApbAddrW-1:0] RegCodeCfg = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCodeDeg0 = 12'h004;
  localparam int unsigned CodeDegWords = 4;
  localparam int unsigned DegPerWord = 5;
  localparam logic [ApbAddrW-1:0] RegPerfCtrl = 12'h100;
  localparam logic [ApbAddrW-1:0] RegPerfBusy = 12'h104;
  localparam logic [ApbAddrW-1:0] RegPerfUseful = 12'h108;
  localparam logic [ApbAddrW-1:0] RegPerfStall = 12'h10C;
  localparam logic [ApbAddrW-1:0] RegPerfPostWr = 12'h110;
  localparam logic [ApbAddrW-1:0] RegPerfSignWr = 12'h114;
  localparam logic [ApbAddrW-1:0] RegPerfMagWr = 12'h118;
  localparam logic [ApbAddrW-1:0] RegPerfJobs = 12'h11C;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4E59_4C01;

  // Error status bits
  localparam int unsigned ErrSubmitFull = 0;
  localparam int unsigned ErrSubmitTag = 1;
  localparam int unsigned ErrSubmitCode = 2;
  localparam int unsigned ErrSubmitFeature = 3;
  localparam int unsigned ErrSubmitFenced = 4;
  localparam int unsigned ErrCodeLocked = 5;
  localparam int unsigned ErrCodeHeader = 6;
  localparam int unsigned ErrBadAccess = 7;
  localparam int unsigned ErrUnknownFrame = 8;
  localparam int unsigned ErrAbortMiss = 9;
  localparam int unsigned ErrLateAbort = 10;
  localparam int unsigned ErrPopEmpty = 11;
  localparam int unsigned ErrCtClearing = 12;
  localparam int unsigned NumErr = 13;

  // Interrupt causes
  localparam int unsigned IrqCplReady = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned NumIrq = 2;

  /* verilator lint_on UNUSEDPARAM */

endpackage
