// =============================================================================
// fakeram7_256x256.sv
// Simulation model of the 256x256 one-port SRAM macro
// =============================================================================

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned Words = 256;
  localparam int unsigned Bits = 256;

  logic [Bits-1:0] mem       [Words];
  logic            read_held;

  // Unknown in a four-state simulator that starts every flop unknown
  function automatic logic [Bits-1:0] random_word();
    logic [Bits-1:0] word;
`ifdef NYL_MACRO_X_START
    word = 'x;
`else
    for (int unsigned part = 0; part < Bits / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
`endif
    return word;
  endfunction

  // ===========================================================================
  // Contents
  // ===========================================================================

  // Unwritten words read as unknown, modelled as random in a two-state simulator
  initial begin
    for (int unsigned word = 0; word < Words; word++) begin
      mem[word] = random_word();
    end
    rd_out = random_word();
    read_held = 1'b0;
  end

  // ===========================================================================
  // Port
  // ===========================================================================

  // The Liberty arc from clk to rd_out has no condition, so the output may
  // change on any clock edge. It turns random on the first edge without a read,
  // and a write is such an edge.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end

    if (ce_in && !we_in) begin
      rd_out    <= mem[addr_in];
      read_held <= 1'b1;
    end else if (read_held) begin
      rd_out    <= random_word();
      read_held <= 1'b0;
    end
  end

  // ===========================================================================
  // Fault hook
  // ===========================================================================

  function automatic void fault_flip(input int unsigned word, input int unsigned bit_index);
    if (word >= Words || bit_index >= Bits) begin
      $fatal(1, "%m: fault_flip(%0d, %0d) is outside the macro", word, bit_index);
    end
    mem[word][bit_index] = ~mem[word][bit_index];
  endfunction

endmodule
