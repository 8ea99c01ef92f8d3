// =============================================================================
// nyl_code_table.sv
// Two code table copies with a shared write port
// =============================================================================

module nyl_code_table
  import nyl_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          jobq_ct_wr_valid,
    input  nyl_ct_addr_t  jobq_ct_wr_addr,
    input  nyl_ct_entry_t jobq_ct_wr_data,
    input  logic          core_ct_rd_en,
    input  nyl_ct_addr_t  core_ct_rd_addr,
    output nyl_ct_entry_t ct_core_rd_data,
    output logic          ct_core_rd_perr,
    input  logic          ingest_ct_rd_en,
    input  nyl_ct_addr_t  ingest_ct_rd_addr,
    output nyl_ct_entry_t ct_ingest_rd_data,
    output logic          ct_ingest_rd_perr,
    output logic          ct_jobq_clear_busy
);

  localparam int unsigned EntryW = $bits(nyl_ct_entry_t);
  localparam int unsigned Depth = NumCodes * MaxEdges;
  localparam int unsigned AddrW = $clog2(Depth);

  // Two entries share each stored row, each with its own parity and write
  // mask, so a copy needs 13 macro tiles rather than 25
  localparam int unsigned EntriesPerRow = 2;

  // Each copy registers the write before its tiles, because the entry select
  // would otherwise drive the mask pins of all 26 tiles from one net. The write
  // lands one cycle later in both copies at once.

  // ===========================================================================
  // Address map
  // ===========================================================================

  // Codes are placed back to back at a stride of 800 entries rather than 1,024,
  // which saves a fifth of the rows. The stride is 25 x 32, so the code adds
  // 16 + 8 + 1 times its index to the upper entry bits.
  localparam int unsigned StrideShift = 5;
  localparam int unsigned BlockW = AddrW - StrideShift;

  if (MaxEdges != (25 << StrideShift)) begin : gen_stride_check
    $error("nyl_code_table: the address map assumes 800 entries per code");
  end

  function automatic logic [AddrW-1:0] word_address(nyl_ct_addr_t address);
    logic [BlockW-1:0] code;
    logic [BlockW-1:0] block;
    code  = BlockW'(address.code);
    block = BlockW'(address.entry[EdgeW-1:StrideShift]) + (code << 4) + (code << 3) + code;
    return {block, address.entry[StrideShift-1:0]};
  endfunction

  logic [AddrW-1:0] wr_addr;
  logic [AddrW-1:0] core_rd_addr;
  logic [AddrW-1:0] ingest_rd_addr;

  assign core_rd_addr   = word_address(core_ct_rd_addr);
  assign ingest_rd_addr = word_address(ingest_ct_rd_addr);

  // ===========================================================================
  // Clearing after reset
  // ===========================================================================

  // Every word of both copies is written once after reset, one word a cycle,
  // with a column past every code, so an entry that firmware never wrote
  // fails the job as a table error in the walk and in the scheduler. The
  // register file refuses table writes and submits while this runs.
  localparam nyl_ct_entry_t ClearEntry = '{column: '1, shift: '1};
  localparam logic [AddrW-1:0] ClearLast = AddrW'(Depth - 1);

  if (MaxCols > (2 ** ColW) - 1) begin : gen_clear_check
    $error("nyl_code_table: the clearing column must lie past every code");
  end

  logic             clear_busy_q;
  logic [AddrW-1:0] clear_addr_q;
  logic             wr_en;
  nyl_ct_entry_t    wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_busy_q) begin
      clear_busy_q <= clear_addr_q != ClearLast;
      clear_addr_q <= clear_addr_q + 1'b1;
    end
  end

  // Table writes
  assign wr_en   = clear_busy_q || jobq_ct_wr_valid;
  assign wr_addr = clear_busy_q ? clear_addr_q : word_address(jobq_ct_wr_addr);
  assign wr_data = clear_busy_q ? ClearEntry : jobq_ct_wr_data;

  assign ct_jobq_clear_busy = clear_busy_q;

  // ===========================================================================
  // Copy A, core
  // ===========================================================================

  nyl_ram_1r1w #(
      .Depth  (Depth),
      .Width  (EntryW),
      .Granule(EntryW),
      .Pack   (EntriesPerRow),
      .WrStage(1'b1)
  ) u_copy_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(1'b1),
      .wr_data(wr_data),
      .rd_en  (core_ct_rd_en),
      .rd_addr(core_rd_addr),
      .rd_data(ct_core_rd_data),
      .rd_perr(ct_core_rd_perr)
  );

  // ===========================================================================
  // Copy B, ingest
  // ===========================================================================

  nyl_ram_1r1w #(
      .Depth  (Depth),
      .Width  (EntryW),
      .Granule(EntryW),
      .Pack   (EntriesPerRow),
      .WrStage(1'b1)
  ) u_copy_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(1'b1),
      .wr_data(wr_data),
      .rd_en  (ingest_ct_rd_en),
      .rd_addr(ingest_rd_addr),
      .rd_data(ct_ingest_rd_data),
      .rd_perr(ct_ingest_rd_perr)
  );

endmodule
