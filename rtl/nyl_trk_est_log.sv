// =============================================================================
// nyl_trk_est_log.sv
// Base-2 logarithm of a page count
// =============================================================================

module nyl_trk_est_log
  import nyl_trk_pkg::*;
  import nyl_trk_tables::*;
#(
    parameter int unsigned LogW = 12
) (
    input nyl_trk_count_t count,
    output logic [LogW-1:0] log2_count
);

  localparam int unsigned ExpW = $clog2(TrkCountW);
  localparam int unsigned MantW = 4;
  localparam int unsigned FracW = 8;

  logic [ ExpW-1:0] lead;
  logic [MantW-1:0] mantissa;

  // Leading one
  always_comb begin
    lead = '0;
    for (int i = 0; i < TrkCountW; i++) begin
      if (count[i]) begin
        lead = ExpW'(i);
      end
    end
  end

  // Four bits below the leading one
  assign mantissa   = MantW'((count << (ExpW'(TrkCountW - 1) - lead)) >> (TrkCountW - 1 - MantW));

  assign log2_count = {lead, FracW'(0)} + LogW'(TrkLogTable[mantissa]);

endmodule
