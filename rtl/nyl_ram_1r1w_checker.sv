// =============================================================================
// nyl_ram_1r1w_checker.sv
// One-read one-write memory port assertions
// =============================================================================

module nyl_ram_1r1w_checker #(
    parameter int unsigned Depth   = 128,
    parameter int unsigned Width   = 64,
    parameter int unsigned Granule = 64,
    parameter int unsigned Pack    = 1,
    parameter bit          WrEarly = 1'b0,
    parameter bit          RdStage = 1'b0,
    parameter int unsigned AddrW   = $clog2(Depth)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_en,
    input logic [AddrW-1:0] wr_addr,
    input logic             mem_wr_en,
    input logic [AddrW-1:0] mem_wr_row,
    input logic             rd_en,
    input logic [AddrW-1:0] rd_addr,
    input logic             mem_rd_en,
    input logic [AddrW-1:0] mem_rd_row
);

  localparam int unsigned StoredW = Width + Width / Granule;
  localparam int unsigned SlotW = $clog2(Pack);
  localparam int unsigned Rows = (Depth + Pack - 1) / Pack;
  localparam bit MacroSized = Rows * Pack * StoredW > 4096;

  // The register file macro gives no read-during-write behaviour, so an array
  // that synthesis maps to macros must never read the row written in the same
  // cycle. The check holds on the flop array too, whose builds still map the
  // array to macros in synthesis.
  if (MacroSized) begin : gen_macro_sized
    // With a write or read stage, or an early write request, the row is
    // written or read a cycle after the request, so the rows are also
    // compared where the array is used
    a_no_read_of_row_staged :
    assert property (@(posedge clk) disable iff (!rst_n)
      mem_rd_en && mem_wr_en |-> mem_rd_row != mem_wr_row);
  end

  if (MacroSized && !RdStage && !WrEarly) begin : gen_macro_sized_requests
    a_no_read_of_row_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_en && wr_en |-> (rd_addr >> SlotW) != (wr_addr >> SlotW));
  end else begin : gen_no_request_check
    logic unused_requests;
    assign unused_requests = ^{wr_en, wr_addr, rd_en, rd_addr, mem_wr_en, mem_wr_row, mem_rd_en, mem_rd_row};
  end

endmodule

bind nyl_ram_1r1w nyl_ram_1r1w_checker #(
    .Depth  (Depth),
    .Width  (Width),
    .Granule(Granule),
    .Pack   (Pack),
    .WrEarly(WrEarly),
    .RdStage(RdStage),
    .AddrW  (AddrW)
) u_nyl_ram_1r1w_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_en     (wr_en),
    .wr_addr   (wr_addr),
    .mem_wr_en (mem_wr_en),
    .mem_wr_row(AddrW'(mem_wr_row)),
    .rd_en     (rd_en),
    .rd_addr   (rd_addr),
    .mem_rd_en (mem_rd_en),
    .mem_rd_row(AddrW'(mem_rd_row))
);
