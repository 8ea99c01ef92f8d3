// =============================================================================
// nyl_ram_1r1w.sv
// One-read one-write memory with granule parity
// =============================================================================

module nyl_ram_1r1w #(
    parameter int unsigned Depth   = 128,
    parameter int unsigned Width   = 64,
    parameter int unsigned Granule = 64,
    parameter int unsigned AddrW   = $clog2(Depth)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [        AddrW-1:0] wr_addr,
    input  logic [Width/Granule-1:0] wr_mask,
    input  logic [        Width-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [        AddrW-1:0] rd_addr,
    output logic [        Width-1:0] rd_data,
    output logic                     rd_perr
);

  // ===========================================================================
  // Stored word
  // ===========================================================================

  localparam int unsigned Granules = Width / Granule;
  localparam int unsigned StoredW = Width + Granules;

`ifdef NYL_ASAP7_MACROS
  localparam bit UseMacro = Depth * StoredW > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  typedef struct packed {
    logic [Granules-1:0] parity;
    logic [Width-1:0]    data;
  } stored_t;

  stored_t wr_word;
  stored_t rd_word;

  assign wr_word.data = wr_data;

  // ===========================================================================
  // Parity
  // ===========================================================================

  nyl_ram_parity #(
      .Width  (Width),
      .Granule(Granule)
  ) u_parity (
      .wr_data  (wr_data),
      .wr_parity(wr_word.parity),
      .rd_data  (rd_word.data),
      .rd_parity(rd_word.parity),
      .rd_perr  (rd_perr)
  );

  assign rd_data = rd_word.data;

  // ===========================================================================
  // Flop array
  // ===========================================================================

  // The array is written from a plain always block so that the fault hook can
  // also write it. It has no reset, so a word reads with random parity until it
  // is first written.
  stored_t mem[Depth];

  if (!UseMacro) begin : gen_flops
    always @(posedge clk) begin
      if (wr_en) begin
        for (int unsigned g = 0; g < Granules; g++) begin
          if (wr_mask[g]) begin
            mem[wr_addr].data[g*Granule+:Granule] <= wr_word.data[g*Granule+:Granule];
            mem[wr_addr].parity[g] <= wr_word.parity[g];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_word <= mem[rd_addr];
      end
    end

    logic unused_reset;
    assign unused_reset = rst_n;
  end

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

`ifdef NYL_ASAP7_MACROS
  if (UseMacro) begin : gen_macros
    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrW = 7;
    localparam int unsigned RowTiles = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned ColTiles = (StoredW + TileWidth - 1) / TileWidth;
    localparam int unsigned PaddedW = ColTiles * TileWidth;
    localparam int unsigned RowSelW = (RowTiles > 1) ? $clog2(RowTiles) : 1;

    logic [ PaddedW-1:0]              tile_wdata;
    logic [ PaddedW-1:0]              tile_wmask;
    logic [RowTiles-1:0][PaddedW-1:0] tile_rdata;
    logic [ RowSelW-1:0]              wr_row;
    logic [ RowSelW-1:0]              rd_row;
    logic [ RowSelW-1:0]              rd_row_q;

    always_comb begin
      tile_wdata = PaddedW'(wr_word);
      tile_wmask = '0;
      for (int unsigned g = 0; g < Granules; g++) begin
        tile_wmask[g*Granule+:Granule] = {Granule{wr_mask[g]}};
        tile_wmask[Width+g] = wr_mask[g];
      end
    end

    assign wr_row = RowSelW'(int'(wr_addr) >> TileAddrW);
    assign rd_row = RowSelW'(int'(rd_addr) >> TileAddrW);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_row_q <= '0;
      end else if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < RowTiles; row++) begin : gen_row
      for (genvar col = 0; col < ColTiles; col++) begin : gen_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (rd_en && (rd_row == RowSelW'(row))),
            .raddr_in (TileAddrW'(rd_addr)),
            .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (wr_en && (wr_row == RowSelW'(row))),
            .waddr_in (TileAddrW'(wr_addr)),
            .wdata_in (tile_wdata[col*TileWidth+:TileWidth]),
            .wmask_in (tile_wmask[col*TileWidth+:TileWidth])
        );
      end
    end

    // The tile output holds between reads, so the word needs no extra register
    assign rd_word = StoredW'(tile_rdata[rd_row_q]);

    logic unused_flops;
    assign unused_flops = ^mem[0];
  end
`endif

  // ===========================================================================
  // Fault hook
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic void fault_flip(input int unsigned word_addr, input int unsigned bit_index);
    if (UseMacro) begin
      $fatal(1, "%m: fault_flip needs the flop model of this array");
    end else if (word_addr >= Depth || bit_index >= StoredW) begin
      $fatal(1, "%m: fault_flip(%0d, %0d) is outside the array", word_addr, bit_index);
    end else if (bit_index < Width) begin
      mem[word_addr].data[bit_index] = ~mem[word_addr].data[bit_index];
    end else begin
      mem[word_addr].parity[bit_index-Width] = ~mem[word_addr].parity[bit_index-Width];
    end
  endfunction
`endif

endmodule
