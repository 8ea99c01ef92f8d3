// =============================================================================
// nyl_ram_1r1w_tracked.sv
// Stand-in table holding only the tracked word
// =============================================================================

// Replaces nyl_ram_1r1w in the context data proof. Only the word of the
// tracked context is stored, and a read of any other word returns the free
// harness input table_word. The read timing and the parity are those of the
// flop array with neither write nor read stage.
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

  localparam int unsigned Granules = Width / Granule;

  if (Pack != 1 || WrStage || WrEarly || RdStage) begin : gen_shape_check
    $error("nyl_ram_1r1w_tracked: only the unstaged single-word shape is modelled");
  end

  typedef struct packed {
    logic [Granules-1:0] parity;
    logic [Width-1:0]    data;
  } stored_t;

  logic    [   AddrW-1:0] tracked;
  logic    [Granules-1:0] wr_parity;
  stored_t                tracked_q;
  stored_t                rd_word_q;

  assign tracked = AddrW'(nyl_trk_ctx_formal.ctx);

  // No reset, so the tracked word starts from any value
  always_ff @(posedge clk) begin
    if (wr_en && wr_addr == tracked) begin
      for (int g = 0; g < Granules; g++) begin
        if (wr_mask[g]) begin
          tracked_q.data[g*Granule+:Granule] <= wr_data[g*Granule+:Granule];
          tracked_q.parity[g]                <= wr_parity[g];
        end
      end
    end
    if (rd_en) begin
      rd_word_q <= (rd_addr == tracked) ? tracked_q : stored_t'(nyl_trk_ctx_formal.table_word);
    end
  end

  nyl_ram_parity #(
      .Width  (Width),
      .Granule(Granule)
  ) u_parity (
      .wr_data  (wr_data),
      .wr_parity(wr_parity),
      .rd_data  (rd_word_q.data),
      .rd_parity(rd_word_q.parity),
      .rd_perr  (rd_perr)
  );

  assign rd_data = rd_word_q.data;

  logic unused_rst_n;
  assign unused_rst_n = rst_n;

endmodule
