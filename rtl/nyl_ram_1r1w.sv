// =============================================================================
// nyl_ram_1r1w.sv
// One-read one-write memory with granule parity
// =============================================================================

module nyl_ram_1r1w #(
    parameter int unsigned Depth   = 128,
    parameter int unsigned Width   = 64,
    parameter int unsigned Granule = 64,
    parameter int unsigned Pack    = 1,
    parameter bit          WrStage = 1'b0,
    parameter bit          WrEarly = 1'b0,
    parameter bit          RdStage = 1'b0,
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
  // Stored word and row
  // ===========================================================================

  // Pack words share one stored row, each with its own parity and write mask.
  // Pack must be a power of two, so the low address bits select the word.
  localparam int unsigned Granules = Width / Granule;
  localparam int unsigned StoredW = Width + Granules;
  localparam int unsigned SlotW = $clog2(Pack);
  localparam int unsigned SlotSelW = (Pack > 1) ? SlotW : 1;
  localparam int unsigned Rows = (Depth + Pack - 1) / Pack;
  localparam int unsigned RowAddrW = (Rows > 1) ? $clog2(Rows) : 1;

`ifdef NYL_ASAP7_MACROS
  localparam bit UseMacro = Rows * Pack * StoredW > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (Pack != (1 << SlotW)) begin : gen_pack_check
    $error("nyl_ram_1r1w: Pack must be a power of two");
  end

  if (WrEarly && (WrStage || Pack > 1)) begin : gen_early_check
    $error("nyl_ram_1r1w: WrEarly takes neither WrStage nor Pack above one");
  end

  typedef struct packed {
    logic [Granules-1:0] parity;
    logic [Width-1:0]    data;
  } stored_t;

  typedef stored_t [Pack-1:0] row_t;

  stored_t                              wr_word;
  stored_t                              rd_word;
  row_t                                 wr_row_word;
  row_t                                 rd_row_word;
  logic    [    Pack-1:0][Granules-1:0] wr_row_mask;
  logic    [RowAddrW-1:0]               wr_row;
  logic    [RowAddrW-1:0]               rd_row;
  logic    [SlotSelW-1:0]               wr_slot;
  logic    [SlotSelW-1:0]               rd_slot;

  assign wr_word.data = wr_data;

  assign wr_row = RowAddrW'(int'(wr_addr) >> SlotW);
  assign rd_row = RowAddrW'(int'(rd_addr) >> SlotW);
  assign wr_slot = SlotSelW'(int'(wr_addr) & (Pack - 1));
  assign rd_slot = SlotSelW'(int'(rd_addr) & (Pack - 1));

  always_comb begin
    for (int unsigned slot = 0; slot < Pack; slot++) begin
      wr_row_mask[slot] = (wr_slot == SlotSelW'(slot)) ? wr_mask : '0;
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // With WrStage the write lands one cycle after the request, in the array and
  // in every macro tile alike. The row and word are kept, so that two wrappers
  // fed by the same request each drive their own tiles. With WrEarly the enable
  // and address come one cycle ahead of the mask and data.
  logic                                     mem_wr_en;
  logic    [RowAddrW-1:0]                   mem_wr_row;
  logic    [    Pack-1:0][Granules-1:0]     mem_wr_row_mask;
  stored_t                                  mem_wr_word;

  if (WrStage) begin : gen_wr_stage
    (* keep *) logic    [RowAddrW-1:0] wr_row_q;
    (* keep *) stored_t                wr_word_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_row_q  <= '0;
        wr_word_q <= '0;
      end else if (wr_en) begin
        wr_row_q  <= wr_row;
        wr_word_q <= wr_word;
      end
    end

    assign mem_wr_row  = wr_row_q;
    assign mem_wr_word = wr_word_q;
  end else if (WrEarly) begin : gen_wr_early
    logic unused_row_mask;
    assign unused_row_mask = ^wr_row_mask;

    assign mem_wr_row_mask = wr_mask;
    assign mem_wr_word     = wr_word;
  end else begin : gen_no_wr_stage
    assign mem_wr_en       = wr_en;
    assign mem_wr_row      = wr_row;
    assign mem_wr_row_mask = wr_row_mask;
    assign mem_wr_word     = wr_word;
  end

  // Array write controls
  // Only the flop array registers one shared enable (and mask or row) here.
  // The macro tiles register their own copies per tile or group instead, and
  // the landed write is rebuilt from those copies (see below).
  if (!UseMacro && WrStage) begin : gen_array_wr_stage
    logic                          wr_en_q;
    logic [Pack-1:0][Granules-1:0] wr_row_mask_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_en_q       <= 1'b0;
        wr_row_mask_q <= '0;
      end else begin
        wr_en_q <= wr_en;
        if (wr_en) begin
          wr_row_mask_q <= wr_row_mask;
        end
      end
    end

    assign mem_wr_en       = wr_en_q;
    assign mem_wr_row_mask = wr_row_mask_q;
  end else if (!UseMacro && WrEarly) begin : gen_array_wr_early
    logic                wr_en_q;
    logic [RowAddrW-1:0] wr_row_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_en_q  <= 1'b0;
        wr_row_q <= '0;
      end else begin
        wr_en_q <= wr_en;
        if (wr_en) begin
          wr_row_q <= wr_row;
        end
      end
    end

    assign mem_wr_en  = wr_en_q;
    assign mem_wr_row = wr_row_q;
  end

  assign wr_row_word = {Pack{mem_wr_word}};

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // With RdStage the array is read one cycle after the request, and the data
  // comes the cycle after that. The macro tiles take their own copies of the
  // request (see below), so the user can give a request computed from its next
  // state and have the read enable and address leave flops.
  logic                mem_rd_en;
  logic [RowAddrW-1:0] mem_rd_row;
  logic [SlotSelW-1:0] mem_rd_slot;

  if (RdStage) begin : gen_rd_stage
    logic                rd_en_q;
    logic [RowAddrW-1:0] rd_row_q;
    logic [SlotSelW-1:0] rd_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_en_q   <= 1'b0;
        rd_row_q  <= '0;
        rd_slot_q <= '0;
      end else begin
        rd_en_q <= rd_en;
        if (rd_en) begin
          rd_row_q  <= rd_row;
          rd_slot_q <= rd_slot;
        end
      end
    end

    assign mem_rd_en   = rd_en_q;
    assign mem_rd_row  = rd_row_q;
    assign mem_rd_slot = rd_slot_q;
  end else begin : gen_no_rd_stage
    assign mem_rd_en   = rd_en;
    assign mem_rd_row  = rd_row;
    assign mem_rd_slot = rd_slot;
  end

  // ===========================================================================
  // Word select
  // ===========================================================================

  if (Pack > 1) begin : gen_slot
    logic [SlotSelW-1:0] rd_slot_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_slot_q <= '0;
      end else if (mem_rd_en) begin
        rd_slot_q <= mem_rd_slot;
      end
    end

    assign rd_word = rd_row_word[rd_slot_q];
  end else begin : gen_no_slot
    logic unused_slot;

    assign unused_slot = mem_rd_slot[0];
    assign rd_word     = rd_row_word[0];
  end

  // ===========================================================================
  // Parity
  // ===========================================================================

  // Only the word read is checked, so unwritten words of its row raise nothing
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
  row_t mem[Rows];

  if (!UseMacro) begin : gen_flops
    always @(posedge clk) begin
      if (mem_wr_en) begin
        for (int unsigned slot = 0; slot < Pack; slot++) begin
          for (int unsigned g = 0; g < Granules; g++) begin
            if (mem_wr_row_mask[slot][g]) begin
              mem[mem_wr_row][slot].data[g*Granule+:Granule] <= wr_row_word[slot].data[g*Granule+:Granule];
              mem[mem_wr_row][slot].parity[g] <= wr_row_word[slot].parity[g];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (mem_rd_en) begin
        rd_row_word <= mem[mem_rd_row];
      end
    end
  end

  // ===========================================================================
  // Macro tiles
  // ===========================================================================

`ifdef NYL_ASAP7_MACROS
  // Tiles are fakeregfile_128x64
  localparam int unsigned RowW = Pack * StoredW;
  localparam int unsigned TileDepth = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrW = 7;
  localparam int unsigned TileBitW = 6;
  localparam int unsigned RowTiles = (Rows + TileDepth - 1) / TileDepth;
  localparam int unsigned ColTiles = (RowW + TileWidth - 1) / TileWidth;
  localparam int unsigned PaddedW = ColTiles * TileWidth;
  localparam int unsigned TileSelW = (RowTiles > 1) ? $clog2(RowTiles) : 1;
  localparam int unsigned CopyTiles = 4;
  localparam int unsigned ColGroups = (ColTiles + CopyTiles - 1) / CopyTiles;
  localparam int unsigned Ports = 2;
  localparam int unsigned WritePort = 0;
  localparam int unsigned ReadPort = 1;
  localparam bit [Ports-1:0] PortCopied = {RdStage, WrEarly};

  typedef struct packed {
    logic                 en;
    logic [TileSelW-1:0]  tile;
    logic [TileAddrW-1:0] addr;
  } pin_request_t;

`ifndef SYNTHESIS
  // Fault flips queued per tile, applied by the tile block in the same step
  typedef struct packed {
    logic [31:0] word;
    logic [31:0] bit_index;
  } flip_t;

  flip_t tile_flips[RowTiles*ColTiles][$];
  event tile_flip_event;
`endif

  if (UseMacro) begin : gen_macros
    logic [ PaddedW-1:0]                            tile_wdata;
    logic [RowTiles-1:0][ColGroups-1:0]             tile_wen;
    logic [RowTiles-1:0][ColGroups-1:0][TileAddrW-1:0] tile_waddr;
    logic [RowTiles-1:0][Pack-1:0][Granules-1:0]    tile_row_mask;
    logic [RowTiles-1:0][ PaddedW-1:0]              tile_wmask;
    logic [RowTiles-1:0][ PaddedW-1:0]              tile_rdata;
    logic [RowTiles-1:0][ColGroups-1:0]             tile_ren;
    logic [RowTiles-1:0][ColGroups-1:0][TileAddrW-1:0] tile_raddr;
    logic [TileSelW-1:0]                            wr_tile;
    logic [TileSelW-1:0]                            rd_tile;
    logic [TileSelW-1:0]                            rd_request_tile;
    logic [TileSelW-1:0]                            rd_tile_q;

    assign tile_wdata = PaddedW'(wr_row_word);

    assign wr_tile         = TileSelW'(int'(wr_row) >> TileAddrW);
    assign rd_tile         = TileSelW'(int'(mem_rd_row) >> TileAddrW);
    assign rd_request_tile = TileSelW'(int'(rd_row) >> TileAddrW);

    // Pin copies
    // A copied port (the write pins with WrEarly, the read pins with RdStage)
    // gives every group of CopyTiles tiles its own registered enable and
    // address, so that one flop drives the pins of a few tiles only
    pin_request_t [Ports-1:0]                                             pin_request;
    logic         [Ports-1:0][RowTiles-1:0][ColGroups-1:0]                pin_en_q;
    logic         [Ports-1:0][RowTiles-1:0][ColGroups-1:0][TileAddrW-1:0] pin_addr_q;

    assign pin_request[WritePort] = '{en: wr_en, tile: wr_tile, addr: TileAddrW'(wr_row)};
    assign pin_request[ReadPort]  = '{en: rd_en, tile: rd_request_tile, addr: TileAddrW'(rd_row)};

    for (genvar port = 0; port < Ports; port++) begin : gen_pin_copy
      if (PortCopied[port]) begin : gen_copy
        for (genvar row = 0; row < RowTiles; row++) begin : gen_tile_row
          for (genvar group = 0; group < ColGroups; group++) begin : gen_group
            (* keep *) logic                 en_q;
            (* keep *) logic [TileAddrW-1:0] addr_q;

            (* keep *)
            always_ff @(posedge clk or negedge rst_n) begin
              if (!rst_n) begin
                en_q   <= 1'b0;
                addr_q <= '0;
              end else begin
                en_q <= pin_request[port].en && (pin_request[port].tile == TileSelW'(row));
                if (pin_request[port].en) begin
                  addr_q <= pin_request[port].addr;
                end
              end
            end

            assign pin_en_q[port][row][group]   = en_q;
            assign pin_addr_q[port][row][group] = addr_q;
          end
        end
      end else begin : gen_no_copy
        assign pin_en_q[port]   = '0;
        assign pin_addr_q[port] = '0;
      end
    end

    // Tile enables and masks
    for (genvar row = 0; row < RowTiles; row++) begin : gen_tile_write
      if (WrStage) begin : gen_stage
        // Every tile keeps its own registered enable and mask, so that one
        // flop drives the mask pins of one tile only
        (* keep *) logic                          wen_q;
        (* keep *) logic [Pack-1:0][Granules-1:0] row_mask_q;

        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wen_q <= 1'b0;
          end else begin
            wen_q <= wr_en && (wr_tile == TileSelW'(row));
          end
        end

        (* keep *)
        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            row_mask_q <= '0;
          end else if (wr_en) begin
            row_mask_q <= wr_row_mask;
          end
        end

        assign tile_wen[row]      = {ColGroups{wen_q}};
        assign tile_waddr[row]    = {ColGroups{TileAddrW'(mem_wr_row)}};
        assign tile_row_mask[row] = row_mask_q;
      end else if (WrEarly) begin : gen_early
        assign tile_wen[row]      = pin_en_q[WritePort][row];
        assign tile_waddr[row]    = pin_addr_q[WritePort][row];
        assign tile_row_mask[row] = mem_wr_row_mask;
      end else begin : gen_direct
        assign tile_wen[row]      = {ColGroups{wr_en && (wr_tile == TileSelW'(row))}};
        assign tile_waddr[row]    = {ColGroups{TileAddrW'(mem_wr_row)}};
        assign tile_row_mask[row] = wr_row_mask;
      end

      always_comb begin
        tile_wmask[row] = '0;
        for (int unsigned slot = 0; slot < Pack; slot++) begin
          for (int unsigned g = 0; g < Granules; g++) begin
            tile_wmask[row][slot*StoredW+g*Granule+:Granule] = {Granule{tile_row_mask[row][slot][g]}};
            tile_wmask[row][slot*StoredW+Width+g] = tile_row_mask[row][slot][g];
          end
        end
      end
    end

    // Landed write
    // The macro variant registers no shared write enable beside the tile copies,
    // so the write that reaches the tiles is rebuilt from them for the row
    // check. Every tile row holds the same mask.
    if (WrStage) begin : gen_landed_stage
      logic [RowTiles-1:0] tile_row_wen;

      for (genvar row = 0; row < RowTiles; row++) begin : gen_tile_row
        assign tile_row_wen[row] = tile_wen[row][0];
      end

      assign mem_wr_en       = |tile_row_wen;
      assign mem_wr_row_mask = tile_row_mask[0];
    end else if (WrEarly) begin : gen_landed_early
      always_comb begin
        mem_wr_en  = 1'b0;
        mem_wr_row = '0;
        for (int unsigned row = 0; row < RowTiles; row++) begin
          if (tile_wen[row][0]) begin
            mem_wr_en  = 1'b1;
            mem_wr_row = RowAddrW'(row * TileDepth + int'(tile_waddr[row][0]));
          end
        end
      end
    end

    // Tile read enables and addresses
    for (genvar row = 0; row < RowTiles; row++) begin : gen_tile_read
      for (genvar group = 0; group < ColGroups; group++) begin : gen_group
        if (RdStage) begin : gen_stage
          assign tile_ren[row][group]   = pin_en_q[ReadPort][row][group];
          assign tile_raddr[row][group] = pin_addr_q[ReadPort][row][group];
        end else begin : gen_direct
          assign tile_ren[row][group]   = mem_rd_en && (rd_tile == TileSelW'(row));
          assign tile_raddr[row][group] = TileAddrW'(mem_rd_row);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_tile_q <= '0;
      end else if (mem_rd_en) begin
        rd_tile_q <= rd_tile;
      end
    end

    for (genvar row = 0; row < RowTiles; row++) begin : gen_row
      for (genvar col = 0; col < ColTiles; col++) begin : gen_col
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (tile_ren[row][col/CopyTiles]),
            .raddr_in (tile_raddr[row][col/CopyTiles]),
            .rdata_out(tile_rdata[row][col*TileWidth+:TileWidth]),
            .wclk     (clk),
            .wen_in   (tile_wen[row][col/CopyTiles]),
            .waddr_in (tile_waddr[row][col/CopyTiles]),
            .wdata_in (tile_wdata[col*TileWidth+:TileWidth]),
            .wmask_in (tile_wmask[row][col*TileWidth+:TileWidth])
        );

`ifndef SYNTHESIS
        always @(tile_flip_event) begin
          while (tile_flips[row*ColTiles+col].size() != 0) begin
            flip_t flip;
            flip = tile_flips[row*ColTiles+col].pop_front();
            u_tile.fault_flip(flip.word, flip.bit_index);
          end
        end
`endif
      end
    end

    // The tile output is valid only in the cycle after a read, which is when
    // the users take it
    assign rd_row_word = RowW'(tile_rdata[rd_tile_q]);

    logic unused_signals;
    assign unused_signals = ^{
      mem[0], mem_wr_en, mem_wr_row, mem_wr_row_mask, pin_request, pin_en_q, pin_addr_q
    };
  end
`endif

  logic unused_reset;
  assign unused_reset = rst_n;

  // ===========================================================================
  // Fault hook
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic void fault_flip(input int unsigned word_addr, input int unsigned bit_index);
    int unsigned slot;
    slot = word_addr & (Pack - 1);
    if (word_addr >= Depth || bit_index >= StoredW) begin
      $fatal(1, "%m: fault_flip(%0d, %0d) is outside the array", word_addr, bit_index);
    end else if (!UseMacro) begin
      mem[word_addr>>SlotW][slot][bit_index] = ~mem[word_addr>>SlotW][slot][bit_index];
    end else begin
`ifdef NYL_ASAP7_MACROS
      int unsigned row;
      int unsigned row_bit;
      flip_t       flip;
      row            = word_addr >> SlotW;
      row_bit        = slot * StoredW + bit_index;
      flip.word      = 32'(row & (TileDepth - 1));
      flip.bit_index = 32'(row_bit & (TileWidth - 1));
      tile_flips[(row>>TileAddrW)*ColTiles+(row_bit>>TileBitW)].push_back(flip);
      ->tile_flip_event;
`endif
    end
  endfunction
`endif

endmodule
