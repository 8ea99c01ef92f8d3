// =============================================================================
// nyl_popcount.sv
// Three-stage pipelined population count
// =============================================================================

module nyl_popcount #(
    parameter int unsigned Width  = 256,
    parameter int unsigned CountW = $clog2(Width + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [ Width-1:0] in_bits,
    output logic              out_valid,
    output logic [CountW-1:0] out_count
);

  // ===========================================================================
  // Tree shape
  // ===========================================================================

  // Stage 1 counts 16-bit groups, stage 2 adds groups of four, stage 3 the rest
  localparam int unsigned GroupBits = 16;
  localparam int unsigned GroupLevels = 4;
  localparam int unsigned Groups = (Width + GroupBits - 1) / GroupBits;
  localparam int unsigned PadBits = Groups * GroupBits;
  localparam int unsigned QuadLevels = 2;
  localparam int unsigned Quads = (Groups + 3) / 4;
  localparam int unsigned FinalLevels = (Quads > 1) ? $clog2(Quads) : 0;
  localparam int unsigned FinalLeaves = 1 << FinalLevels;

  typedef logic [CountW-1:0] count_t;

  // ===========================================================================
  // Valid chain
  // ===========================================================================

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  assign out_valid = valid_s3;

  // ===========================================================================
  // Stage 1, group counts
  // ===========================================================================

  logic   [PadBits-1:0] bits_s0;
  count_t [ Groups-1:0] group_s0;
  count_t [ Groups-1:0] group_s1;

  assign bits_s0 = PadBits'(in_bits);

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      count_t node[GroupBits];
      for (int unsigned b = 0; b < GroupBits; b++) begin
        node[b] = count_t'(bits_s0[g*GroupBits+b]);
      end
      for (int unsigned level = 1; level <= GroupLevels; level++) begin
        for (int unsigned i = 0; i < (GroupBits >> level); i++) begin
          node[i] = node[2*i] + node[2*i+1];
        end
      end
      group_s0[g] = node[0];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      group_s1 <= group_s0;
    end
  end

  // ===========================================================================
  // Stage 2, sums of four groups
  // ===========================================================================

  count_t [Quads-1:0] quad_s1;
  count_t [Quads-1:0] quad_s2;

  always_comb begin
    for (int unsigned q = 0; q < Quads; q++) begin
      count_t node[4];
      for (int unsigned g = 0; g < 4; g++) begin
        node[g] = (4 * q + g < Groups) ? group_s1[4*q+g] : '0;
      end
      for (int unsigned level = 1; level <= QuadLevels; level++) begin
        for (int unsigned i = 0; i < (4 >> level); i++) begin
          node[i] = node[2*i] + node[2*i+1];
        end
      end
      quad_s1[q] = node[0];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      quad_s2 <= quad_s1;
    end
  end

  // ===========================================================================
  // Stage 3, total
  // ===========================================================================

  count_t total_s2;

  always_comb begin
    count_t node[FinalLeaves];
    for (int unsigned q = 0; q < FinalLeaves; q++) begin
      node[q] = (q < Quads) ? quad_s2[q] : '0;
    end
    for (int unsigned level = 1; level <= FinalLevels; level++) begin
      for (int unsigned i = 0; i < (FinalLeaves >> level); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    total_s2 = node[0];
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      out_count <= total_s2;
    end
  end

endmodule
