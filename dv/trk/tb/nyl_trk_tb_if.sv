// =============================================================================
// nyl_trk_tb_if.sv
// Tracking engine testbench bus interfaces
// =============================================================================

// =============================================================================
// APB4
// =============================================================================

interface nyl_trk_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

// =============================================================================
// Input stream
// =============================================================================

interface nyl_trk_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
  logic [  7:0] tid;
endinterface

// =============================================================================
// Lookup port
// =============================================================================

interface nyl_trk_lkp_if (
    input logic clk
);
  logic       valid;
  logic       ready;
  logic [7:0] ctx;
  logic       rsp_valid;
  logic [7:0] rsp_offset;
  logic       rsp_error;
endinterface

// =============================================================================
// Reset and interrupt
// =============================================================================

interface nyl_trk_ctrl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
  // Reset as the logic sees it, through the synchronizer
  logic in_reset;
endinterface
