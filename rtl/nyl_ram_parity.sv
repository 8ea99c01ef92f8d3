// =============================================================================
// nyl_ram_parity.sv
// Granule parity for the memory wrappers
// =============================================================================

module nyl_ram_parity #(
    parameter int unsigned Width   = 64,
    parameter int unsigned Granule = 64
) (
    input  logic [        Width-1:0] wr_data,
    output logic [Width/Granule-1:0] wr_parity,
    input  logic [        Width-1:0] rd_data,
    input  logic [Width/Granule-1:0] rd_parity,
    output logic                     rd_perr
);

  localparam int unsigned Granules = Width / Granule;

  logic [Granules-1:0] granule_error;

  // Even parity per granule
  always_comb begin
    for (int unsigned g = 0; g < Granules; g++) begin
      wr_parity[g]     = ^wr_data[g*Granule+:Granule];
      granule_error[g] = rd_parity[g] ^ (^rd_data[g*Granule+:Granule]);
    end
  end

  assign rd_perr = |granule_error;

endmodule
