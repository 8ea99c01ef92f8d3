// =============================================================================
// nyl_trk_hist_count_checker.sv
// Assertions bound to nyl_trk_hist_count
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_trk_hist_count_checker
  import nyl_trk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            hist_count_beat_valid,
    input logic           [TrkPlanesW-1:0] hist_count_beat_index,
    input logic                            hist_count_close,
    input nyl_trk_count_t                  count_hist_n0,
    input nyl_trk_count_t                  count_hist_n1,
    input nyl_trk_count_t                  n0_q,
    // internal
    input logic                            tail_q
);

  localparam int unsigned MaxCells = TrkMaxCols * TrkLanes;

  logic check_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_active_q <= 1'b0;
    end else begin
      check_active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Column schedule
  // ===========================================================================

  // The tail of a column issues alone, before its planes are overwritten
  a_tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    tail_q |-> hist_count_beat_index == '0)
  else $error("tail of a column meets a plane of the next one");

  a_tail_after_plane2 :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q) tail_q |-> $past(
      hist_count_beat_valid && hist_count_beat_index == 2'd3
  ))
  else $error("tail cycle without a plane 2 beat before it");

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  a_counts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    32'(count_hist_n0) + 32'(count_hist_n1) <= 32'(MaxCells))
  else $error("page counts beyond the largest page");

  a_n0_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q) count_hist_n0 >= n0_q)
  else $error("cell count wrapped");

  a_close_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_count_close |=> n0_q == '0)
  else $error("close did not clear the counts");

  // No close in the tail cycle, whose counts land after it
  a_close_after_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_count_close |-> !tail_q)
  else $error("page moved before the tail counts of its last column landed");

  // ===========================================================================
  // Cover
  // ===========================================================================

  c_tail_on_decoded :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    tail_q && hist_count_beat_valid);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind nyl_trk_hist_count nyl_trk_hist_count_checker u_count_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .hist_count_beat_valid(hist_count_beat_valid),
    .hist_count_beat_index(hist_count_beat_index),
    .hist_count_close     (hist_count_close),
    .count_hist_n0        (count_hist_n0),
    .count_hist_n1        (count_hist_n1),
    .n0_q                 (n0_q),
    .tail_q               (tail_q)
);
