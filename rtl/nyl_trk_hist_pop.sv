// =============================================================================
// nyl_trk_hist_pop.sv
// Registered population count of the input unit
// =============================================================================

module nyl_trk_hist_pop #(
    parameter int unsigned Width  = 256,
    parameter int unsigned CountW = $clog2(Width + 1)
) (
    input  logic              clk,
    input  logic [ Width-1:0] in_bits,
    output logic [CountW-1:0] out_count
);

  // ===========================================================================
  // Group sums
  // ===========================================================================

  // Each group is summed as one chain of single-bit adds, which synthesis
  // maps to a full-adder compression tree. The flops take every cycle,
  // because validity travels beside them.
  localparam int unsigned GroupBits = 64;
  localparam int unsigned Groups = Width / GroupBits;
  localparam int unsigned GroupW = $clog2(GroupBits + 1);

  if (Width % GroupBits != 0) begin : gen_width_check
    $error("Width must be a multiple of %0d", GroupBits);
  end

  typedef logic [GroupW-1:0] group_t;

  group_t [Groups-1:0] group_s0;
  group_t [Groups-1:0] group_s1;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      group_s0[group] = '0;
      for (int unsigned bit_index = 0; bit_index < GroupBits; bit_index++) begin
        group_s0[group] = group_s0[group] + GroupW'(in_bits[group*GroupBits+bit_index]);
      end
    end
  end

  always_ff @(posedge clk) begin
    group_s1 <= group_s0;
  end

  // ===========================================================================
  // Total
  // ===========================================================================

  // The total goes to the accumulators without a flop of its own
  always_comb begin
    out_count = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      out_count = out_count + CountW'(group_s1[group]);
    end
  end

endmodule
