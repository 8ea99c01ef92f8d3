// =============================================================================
// nyl_tb_if.sv
// Testbench bus interfaces
// =============================================================================

// =============================================================================
// APB4
// =============================================================================

interface nyl_apb_if (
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
// AXI4-Stream, widest lane count
// =============================================================================

interface nyl_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic         tlast;
  logic [  7:0] tid;
  logic         tuser;
endinterface

// =============================================================================
// Reset and interrupt
// =============================================================================

interface nyl_ctrl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface

// =============================================================================
// Internal hand-overs named in the microarchitecture specification
// =============================================================================

interface nyl_probe_if (
    input logic clk
);
  logic       core_take;
  logic [7:0] core_take_tag;
  logic       out_take;
  logic [7:0] out_take_tag;
  logic       cpl_push;
  logic [7:0] cpl_push_tag;
  logic       bank_claim;
  logic       bank_release;
endinterface
