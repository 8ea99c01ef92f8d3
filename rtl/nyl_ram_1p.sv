// =============================================================================
// nyl_ram_1p.sv
// One-port memory with granule parity
// =============================================================================

module nyl_ram_1p #(
    parameter int unsigned Depth   = 64,
    parameter int unsigned Width   = 256,
    parameter int unsigned Granule = 256,
    parameter int unsigned AddrW   = $clog2(Depth)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [        AddrW-1:0] addr,
    input  logic [Width/Granule-1:0] wr_mask,
    input  logic [        Width-1:0] wr_data,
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
  logic    wr_fire;
  logic    rd_fire;

  assign wr_fire = en && we;
  assign rd_fire = en && !we;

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
      if (wr_fire) begin
        for (int unsigned g = 0; g < Granules; g++) begin
          if (wr_mask[g]) begin
            mem[addr].data[g*Granule+:Granule] <= wr_word.data[g*Granule+:Granule];
            mem[addr].parity[g] <= wr_word.parity[g];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rd_fire) begin
        rd_word <= mem[addr];
      end
    end

    logic unused_reset;
    assign unused_reset = rst_n;
  end

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

`ifdef NYL_ASAP7_MACROS
  // Tiles are fakeram7_64x256 up to 64 words and fakeram7_256x256 beyond
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 256;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned TileWidth = 256;
  localparam int unsigned TileBitW = 8;
  localparam int unsigned RowTiles = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned ColTiles = (StoredW + TileWidth - 1) / TileWidth;
  localparam int unsigned PaddedW = ColTiles * TileWidth;
  localparam int unsigned RowSelW = (RowTiles > 1) ? $clog2(RowTiles) : 1;

`ifndef SYNTHESIS
  // Fault flips queued per tile, applied by the tile block in the same step
  typedef struct packed {
    logic [31:0] word;
    logic [31:0] bit_index;
  } flip_t;

  flip_t tile_flips[RowTiles*ColTiles][$];
  event tile_flip_event;
`endif

  // The macros have no write mask, so every write stores the whole word and a
  // partial wr_mask is honored only by the flop array
  if (UseMacro) begin : gen_macros
    logic [ PaddedW-1:0]              tile_wdata;
    logic [RowTiles-1:0][PaddedW-1:0] tile_rdata;
    logic [ RowSelW-1:0]              row;
    logic [ RowSelW-1:0]              rd_row_q;

    assign tile_wdata = PaddedW'(wr_word);
    assign row = RowSelW'(int'(addr) >> TileAddrW);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_row_q <= '0;
      end else if (rd_fire) begin
        rd_row_q <= row;
      end
    end

    for (genvar tile_row = 0; tile_row < RowTiles; tile_row++) begin : gen_row
      logic tile_ce;
      assign tile_ce = en && (row == RowSelW'(tile_row)) && (!we || |wr_mask);

      for (genvar col = 0; col < ColTiles; col++) begin : gen_col
        if (TileDepth == 64) begin : gen_small
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(TileAddrW'(addr)),
              .wd_in  (tile_wdata[col*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[tile_row][col*TileWidth+:TileWidth])
          );

`ifndef SYNTHESIS
          always @(tile_flip_event) begin
            while (tile_flips[tile_row*ColTiles+col].size() != 0) begin
              flip_t flip;
              flip = tile_flips[tile_row*ColTiles+col].pop_front();
              u_tile.fault_flip(flip.word, flip.bit_index);
            end
          end
`endif
        end else begin : gen_large
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(TileAddrW'(addr)),
              .wd_in  (tile_wdata[col*TileWidth+:TileWidth]),
              .rd_out (tile_rdata[tile_row][col*TileWidth+:TileWidth])
          );

`ifndef SYNTHESIS
          always @(tile_flip_event) begin
            while (tile_flips[tile_row*ColTiles+col].size() != 0) begin
              flip_t flip;
              flip = tile_flips[tile_row*ColTiles+col].pop_front();
              u_tile.fault_flip(flip.word, flip.bit_index);
            end
          end
`endif
        end
      end
    end

    // The tile output is valid only in the cycle after a read, which is when
    // the users take it
    assign rd_word = StoredW'(tile_rdata[rd_row_q]);

`ifndef SYNTHESIS
    always @(posedge clk) begin
      if (wr_fire && |wr_mask && !(&wr_mask)) begin
        $error("%m: partial write mask %b on a macro-mapped array", wr_mask);
      end
    end
`endif

    logic unused_flops;
    assign unused_flops = ^mem[0];
  end
`endif

  // ===========================================================================
  // Fault hook
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic void fault_flip(input int unsigned word_addr, input int unsigned bit_index);
    if (word_addr >= Depth || bit_index >= StoredW) begin
      $fatal(1, "%m: fault_flip(%0d, %0d) is outside the array", word_addr, bit_index);
    end else if (!UseMacro) begin
      mem[word_addr][bit_index] = ~mem[word_addr][bit_index];
    end else begin
`ifdef NYL_ASAP7_MACROS
      flip_t flip;
      flip.word      = 32'(word_addr & (TileDepth - 1));
      flip.bit_index = 32'(bit_index & (TileWidth - 1));
      tile_flips[(word_addr>>TileAddrW)*ColTiles+(bit_index>>TileBitW)].push_back(flip);
      ->tile_flip_event;
`endif
    end
  endfunction
`endif

endmodule
