// =============================================================================
// nyl_gls_flops.sv
// ASAP7 flop models for the Verilator netlist build
// =============================================================================

// The platform's flop primitives update within the clock edge when compiled
// by Verilator, so a behavioural macro model clocked by the same edge samples
// the new value. These models take the function of the two flops the netlist
// uses from their Liberty cells and update with a nonblocking assignment.

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) Q <= D;

endmodule

// SETN takes priority over RESETN, as in the platform model
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end

endmodule
