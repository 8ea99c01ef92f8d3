// =============================================================================
// nyl_crc32.sv
// Parallel reflected CRC-32 with a variable beat length
// =============================================================================

module nyl_crc32 #(
    parameter int unsigned Width = 256
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic                       in_valid,
    input  logic [          Width-1:0] in_data,
    input  logic [$clog2(Width+1)-1:0] in_bits,
    output logic                       out_valid,
    output logic [               31:0] out_crc
);

  // ===========================================================================
  // Constant matrices
  // ===========================================================================

  localparam int unsigned CountW = $clog2(Width + 1);
  localparam logic [31:0] Poly = 32'hEDB8_8320;
  localparam logic [31:0] Seed = 32'hFFFF_FFFF;
  localparam int unsigned FineSteps = 8;
  localparam int unsigned MidSteps = 4;
  localparam int unsigned CoarseSteps = Width / 32 + 1;
  localparam int unsigned CoarseSelW = (CoarseSteps > 1) ? $clog2(CoarseSteps) : 1;
  localparam int unsigned TableSize = (CoarseSteps > FineSteps) ? CoarseSteps : FineSteps;

  // Row i of a matrix masks the state bits that XOR into bit i
  typedef logic [31:0][31:0] matrix_t;
  typedef logic [31:0][Width-1:0] data_matrix_t;
  typedef matrix_t [TableSize-1:0] table_t;

  // One shift of the register with a zero data bit
  function automatic logic [31:0] step(logic [31:0] state);
    return {1'b0, state[31:1]} ^ (state[0] ? Poly : 32'h0);
  endfunction

  // Matrices of 0, Stride, 2 Stride ... zero steps
  function automatic table_t powers(int unsigned stride);
    table_t table_out;
    for (int unsigned col = 0; col < 32; col++) begin
      logic [31:0] state;
      state = 32'h1 << col;
      for (int unsigned k = 0; k < TableSize; k++) begin
        for (int unsigned row = 0; row < 32; row++) begin
          table_out[k][row][col] = state[row];
        end
        for (int unsigned s = 0; s < stride; s++) begin
          state = step(state);
        end
      end
    end
    return table_out;
  endfunction

  // Data bit j of a full beat is injected at step j and advanced Width-1-j times
  function automatic data_matrix_t data_power();
    data_matrix_t matrix;
    logic [31:0] term;
    term = Poly;
    for (int unsigned back = 0; back < Width; back++) begin
      for (int unsigned row = 0; row < 32; row++) begin
        matrix[row][Width-1-back] = term[row];
      end
      term = step(term);
    end
    return matrix;
  endfunction

  function automatic logic [31:0] apply(matrix_t matrix, logic [31:0] state);
    logic [31:0] result;
    for (int unsigned row = 0; row < 32; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  localparam table_t FineTable = powers(1);
  localparam table_t MidTable = powers(8);
  localparam table_t CoarseTable = powers(32);
  localparam data_matrix_t DataMatrix = data_power();

  // ===========================================================================
  // Stage 1, data term
  // ===========================================================================

  // The valid bits are moved to the end of the beat behind leading zeros, so a
  // fixed full-beat matrix gives the data term of any length
  logic [ Width-1:0] aligned_s0;
  logic [      31:0] data_term_s0;
  logic [      31:0] data_term_s1;
  logic [CountW-1:0] bits_s1;
  logic              start_s1;
  logic              valid_s1;
  logic              valid_s2;

  assign aligned_s0 = Width'({in_data, {Width{1'b0}}} >> in_bits);

  always_comb begin
    for (int unsigned row = 0; row < 32; row++) begin
      data_term_s0[row] = ^(DataMatrix[row] & aligned_s0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      data_term_s1 <= data_term_s0;
      bits_s1      <= in_bits;
      start_s1     <= start;
    end
  end

  // ===========================================================================
  // Stage 2, register update
  // ===========================================================================

  // The state advances by in_bits zero steps, split as 32 q + 8 h + l
  logic [           31:0]       crc_q;
  logic [           31:0]       base_s1;
  logic [            2:0]       fine_sel_s1;
  logic [            1:0]       mid_sel_s1;
  logic [ CoarseSelW-1:0]       coarse_sel_s1;
  logic [  FineSteps-1:0][31:0] fine_s1;
  logic [   MidSteps-1:0][31:0] mid_s1;
  logic [CoarseSteps-1:0][31:0] coarse_s1;

  assign base_s1 = start_s1 ? Seed : crc_q;
  assign fine_sel_s1 = 3'(32'(bits_s1));
  assign mid_sel_s1 = 2'(32'(bits_s1) >> 3);
  assign coarse_sel_s1 = CoarseSelW'(32'(bits_s1) >> 5);

  always_comb begin
    for (int unsigned k = 0; k < FineSteps; k++) begin
      fine_s1[k] = apply(FineTable[k], base_s1);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MidSteps; k++) begin
      mid_s1[k] = apply(MidTable[k], fine_s1[fine_sel_s1]);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CoarseSteps; k++) begin
      coarse_s1[k] = apply(CoarseTable[k], mid_s1[mid_sel_s1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= Seed;
    end else if (valid_s1) begin
      crc_q <= coarse_s1[coarse_sel_s1] ^ data_term_s1;
    end
  end

  // Two cycles from in_valid to out_valid
  assign out_valid = valid_s2;
  assign out_crc   = crc_q;

endmodule
