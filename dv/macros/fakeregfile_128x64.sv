// =============================================================================
// fakeregfile_128x64.sv
// Simulation model of the 128x64 register file macro
// =============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Words = 128;
  localparam int unsigned Bits = 64;

  logic [Bits-1:0] mem       [Words];
  logic            read_held;

  // Unknown in a four-state simulator that starts every flop unknown
  function automatic logic [Bits-1:0] random_word();
`ifdef NYL_MACRO_X_START
    return 'x;
`else
    return {$urandom, $urandom};
`endif
  endfunction

  // ===========================================================================
  // Contents
  // ===========================================================================

  // Unwritten words read as unknown, modelled as random in a two-state simulator
  initial begin
    for (int unsigned word = 0; word < Words; word++) begin
      mem[word] = random_word();
    end
    rdata_out = random_word();
    read_held = 1'b0;
  end

  // Bit write mask, one bit per data bit
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // ===========================================================================
  // Read port
  // ===========================================================================

  // The Liberty arc from rclk to rdata_out has no condition, so the output may
  // change on any clock edge. It turns random on the first edge without a read.
  // A read of the word written in the same cycle is also random, because the
  // Liberty file gives no read-during-write behaviour.
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= random_word();
      end else begin
        rdata_out <= mem[raddr_in];
      end
      read_held <= 1'b1;
    end else if (read_held) begin
      rdata_out <= random_word();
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
