// =============================================================================
// nyl_code_table_checker.sv
// Code table address range assertions
// =============================================================================

module nyl_code_table_checker
  import nyl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             jobq_ct_wr_valid,
    input logic [EdgeW-1:0] jobq_ct_wr_entry,
    input logic             copy_a_wr_en_q,
    input logic             copy_b_wr_en_q,
    input logic             core_ct_rd_en,
    input logic [EdgeW-1:0] core_ct_rd_entry,
    input logic             ingest_ct_rd_en,
    input logic [EdgeW-1:0] ingest_ct_rd_entry
);

  a_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    jobq_ct_wr_valid |-> jobq_ct_wr_entry < EdgeW'(MaxEdges));

  a_write_lands_in_both_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_a_wr_en_q == $past(jobq_ct_wr_valid) && copy_b_wr_en_q == $past(jobq_ct_wr_valid));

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
    .copy_a_wr_en_q    (u_copy_a.mem_wr_en),
    .copy_b_wr_en_q    (u_copy_b.mem_wr_en),
    .core_ct_rd_en     (core_ct_rd_en),
    .core_ct_rd_entry  (core_ct_rd_addr.entry),
    .ingest_ct_rd_en   (ingest_ct_rd_en),
    .ingest_ct_rd_entry(ingest_ct_rd_addr.entry)
);
