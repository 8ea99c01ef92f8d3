// =============================================================================
// nyl_sched_checker.sv
// Scheduler assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // reset only disables checks here
module nyl_sched_checker
  import nyl_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic         [                       2:0] state_q,
    input logic                                      ingest_core_tok_valid,
    input logic                                      core_ingest_tok_ready,
    input logic                                      core_out_tok_valid,
    input nyl_token_t                                core_out_tok,
    input logic                                      out_core_tok_ready,
    input logic                                      core_ct_rd_en,
    input logic                                      sched_cnu_op_valid_s0,
    input nyl_op_t                                   sched_cnu_op_s0,
    input logic                                      sched_cnu_flush,
    input logic                                      cnu_sched_pop,
    input logic                                      cnu_sched_layer_popped,
    input logic                                      cnu_sched_quiet,
    input logic                                      sched_term_start,
    input logic                                      sched_term_perr_valid,
    input logic                                      term_verdict_valid,
    input nyl_verdict_t                              term_verdict,
    input logic         [               MaxCols-1:0] sb_busy_q,
    input logic         [               MaxCols-1:0] sb_own_q,
    input logic         [$clog2(QFifoDepth + 1)-1:0] inflight_q,
    input logic         [                       1:0] open_q,
    input logic         [                       2:0] queue_count_q,
    input logic                                      push,
    input logic                                      halt_q,
    input logic                                      decoded_q
);

  // ===========================================================================
  // State codes
  // ===========================================================================

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateRun = 3'd1;
  localparam logic [2:0] StateFlush = 3'd3;
  localparam int unsigned QueueSlots = 4;

  logic    stop_now;
  logic    op_valid;
  nyl_op_t op;

  assign stop_now = term_verdict_valid && (term_verdict.stop != StopNone);
  assign op_valid = sched_cnu_op_valid_s0;
  assign op       = sched_cnu_op_s0;

  function automatic logic column_bit(logic [MaxCols-1:0] bits, logic [ColW-1:0] column);
    return (column < ColW'(MaxCols)) ? bits[column] : 1'b0;
  endfunction

  // ===========================================================================
  // Token handshakes
  // ===========================================================================

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) core_ingest_tok_ready |-> state_q == StateIdle);

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_out_tok_valid && !out_core_tok_ready |=> core_out_tok_valid && $stable(
      core_out_tok
  ));

  a_no_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingest_core_tok_valid && core_ingest_tok_ready |=> !core_ingest_tok_ready);

  // ===========================================================================
  // Issue rules
  // ===========================================================================

  a_issue_running :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> state_q == StateRun && !halt_q);

  a_fetch_running :
  assert property (@(posedge clk) disable iff (!rst_n) core_ct_rd_en |-> state_q == StateRun);

  a_stop_holds_issue :
  assert property (@(posedge clk) disable iff (!rst_n) stop_now |-> !op_valid);

  a_raw_clear :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && !op.void_op |-> !column_bit(
      sb_busy_q, op.column
  ) || (!op.first && column_bit(
      sb_own_q, op.column
  )));

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> inflight_q < ($clog2(
      QFifoDepth + 1
  ))'(QFifoDepth));

  a_two_layers :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid && op.first |-> open_q < 2'd2);

  a_pop_owed :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_sched_pop |-> inflight_q != '0);

  a_layer_popped_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_sched_layer_popped |-> cnu_sched_pop && open_q != '0);

  a_perr_void :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_term_perr_valid |-> op_valid && op.void_op);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'(QueueSlots));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> queue_count_q < 3'(QueueSlots) || op_valid);

  // ===========================================================================
  // Drain and hand-over
  // ===========================================================================

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cnu_flush |-> state_q == StateFlush && $past(
      cnu_sched_quiet
  ));

  a_handover_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_out_tok_valid |-> sb_busy_q == '0 && sb_own_q == '0 && inflight_q == '0 && open_q == '0);

  a_first_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.first && op.fresh && op.layer == '0 |->
      sb_busy_q == '0 && inflight_q == '0 && open_q == '0);

  a_busy_held :
  assert property (@(posedge clk) disable iff (!rst_n) decoded_q |-> state_q != StateIdle);

  a_start_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_term_start |-> decoded_q && state_q == StateRun);

  // ===========================================================================
  // Walk order
  // ===========================================================================

  logic    prev_valid_q;
  nyl_op_t prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_q       <= '0;
    end else if (sched_term_start) begin
      prev_valid_q <= 1'b0;
    end else if (op_valid) begin
      prev_valid_q <= 1'b1;
      prev_q       <= op;
    end
  end

  a_walk_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !prev_valid_q |->
      op.first && op.layer == '0 && op.edge_index == '0 && op.seq == '0 && op.fresh &&
      op.iteration == IterW'(1'b1));

  a_walk_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && prev_valid_q && !prev_q.last |->
      !op.first && op.layer == prev_q.layer && op.position == prev_q.position + 1'b1 &&
      op.edge_index == prev_q.edge_index + 1'b1 && op.seq == prev_q.seq &&
      op.iteration == prev_q.iteration && op.fresh == prev_q.fresh &&
      op.final_layer == prev_q.final_layer && (op.void_op || !prev_q.void_op));

  a_walk_next_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && prev_valid_q && prev_q.last |->
      op.first && op.position == '0 && op.seq == prev_q.seq + 1'b1 && !prev_q.void_op &&
      (prev_q.final_layer ? op.layer == '0 && op.edge_index == '0 && !op.fresh :
                            op.layer == prev_q.layer + 1'b1 &&
                            op.edge_index == prev_q.edge_index + 1'b1));

  logic unused_fields;
  assign unused_fields = ^{term_verdict.seq, prev_q.column, prev_q.shift, prev_q.first};

endmodule

bind nyl_sched nyl_sched_checker u_nyl_sched_checker (
    .*,
    .state_q(3'(state_q))
);
