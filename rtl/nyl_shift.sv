// =============================================================================
// nyl_shift.sv
// Two-stage cyclic lane shifter
// =============================================================================

module nyl_shift #(
    parameter int unsigned Lanes   = 256,
    parameter int unsigned Width   = 8,
    parameter bit          Inverse = 1'b0
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  advance,
    input  logic [nyl_pkg::ShiftW-1:0]            shift_s0,
    input  logic [          Lanes-1:0][Width-1:0] data_s0,
    output logic [          Lanes-1:0][Width-1:0] data_s2
);

  localparam int unsigned LanesW = $clog2(Lanes);
  localparam int unsigned LowW = (LanesW + 1) / 2;
  localparam int unsigned HighW = LanesW - LowW;

  typedef logic [Lanes-1:0][Width-1:0] word_t;

  // Shift bits base to base + levels - 1, one mux level each
  function automatic word_t rotate(word_t data, logic [LanesW-1:0] amount, int unsigned base,
                                   int unsigned levels);
    word_t result;
    word_t stepped;
    result = data;
    for (int unsigned level = 0; level < levels; level++) begin
      int unsigned distance;
      distance = 1 << (base + level);
      if (amount[base+level]) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (Inverse) begin
            stepped[(lane+distance)%Lanes] = result[lane];
          end else begin
            stepped[lane] = result[(lane+distance)%Lanes];
          end
        end
        result = stepped;
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Stage 1, low shift bits
  // ===========================================================================

  logic  [LanesW-1:0] amount_s0;
  logic  [LanesW-1:0] amount_s1;
  word_t              data_s1;

  assign amount_s0 = shift_s0[LanesW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amount_s1 <= '0;
    end else if (advance) begin
      amount_s1 <= amount_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      data_s1 <= rotate(data_s0, amount_s0, 0, LowW);
    end
  end

  // ===========================================================================
  // Stage 2, high shift bits
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (advance) begin
      data_s2 <= rotate(data_s1, amount_s1, LowW, HighW);
    end
  end

  // Shift bits above log2(Lanes) are ignored in reduced builds
  logic unused_shift;
  assign unused_shift = ^shift_s0;

endmodule
