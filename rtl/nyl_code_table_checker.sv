// =============================================================================
// nyl_code_table_checker.sv
// Code table range and clearing assertions
// =============================================================================

module nyl_code_table_checker
  import nyl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             jobq_ct_wr_valid,
    input logic [EdgeW-1:0] jobq_ct_wr_entry,
    input logic             clear_busy_q,
    input logic [$clog2(NumCodes*MaxEdges)-1:0] clear_addr_q,
    input logic             copy_a_wr_en_q,
    input logic             copy_b_wr_en_q,
    input logic             core_ct_rd_en,
    input logic [EdgeW-1:0] core_ct_rd_entry,
    input logic             ingest_ct_rd_en,
    input logic [EdgeW-1:0] ingest_ct_rd_entry
);

  localparam int unsigned Depth = NumCodes * MaxEdges;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // Cycles since reset, held once past the clearing. The first cycle has no
  // write request behind it, because the request flops were still in reset.
  logic [CountW-1:0] cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (cycles_q != CountW'(Depth)) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  // Clearing
  a_clear_one_word_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_busy_q |-> clear_addr_q == cycles_q);

  a_clear_ends_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cycles_q == CountW'(Depth)) |-> !clear_busy_q);

  a_clear_never_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
    !clear_busy_q |=> !clear_busy_q);

  a_no_table_write_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_busy_q |-> !jobq_ct_wr_valid);

  c_clear_ends :
  cover property (@(posedge clk) disable iff (!rst_n)
    $fell(clear_busy_q));

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobq_ct_wr_valid |-> jobq_ct_wr_entry < EdgeW'(MaxEdges));

  a_write_lands_in_both_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    cycles_q != '0 |->
    copy_a_wr_en_q == $past(jobq_ct_wr_valid || clear_busy_q) &&
    copy_b_wr_en_q == $past(jobq_ct_wr_valid || clear_busy_q));

  a_core_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_ct_rd_en |-> core_ct_rd_entry < EdgeW'(MaxEdges));

  a_ingest_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ingest_ct_rd_en |-> ingest_ct_rd_entry < EdgeW'(MaxEdges));

endmodule

bind nyl_code_table nyl_code_table_checker u_nyl_code_table_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .jobq_ct_wr_valid  (jobq_ct_wr_valid),
    .jobq_ct_wr_entry  (jobq_ct_wr_addr.entry),
    .clear_busy_q      (clear_busy_q),
    .clear_addr_q      (clear_addr_q),
    .copy_a_wr_en_q    (u_copy_a.mem_wr_en),
    .copy_b_wr_en_q    (u_copy_b.mem_wr_en),
    .core_ct_rd_en     (core_ct_rd_en),
    .core_ct_rd_entry  (core_ct_rd_addr.entry),
    .ingest_ct_rd_en   (ingest_ct_rd_en),
    .ingest_ct_rd_entry(ingest_ct_rd_addr.entry)
);
