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

  a_column_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op.void_op |-> op.column < nyl_sched.hdr_q.cols);

  a_perr_void :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_term_perr_valid |-> op_valid && op.void_op);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 3'(QueueSlots));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> queue_count_q < 3'(QueueSlots) || op_valid);

  // Read counts of the scoreboard: a count stays within a row degree and its
  // busy and single bits follow it
  logic count_ok;

  always_comb begin
    count_ok = 1'b1;
    for (int unsigned column = 0; column < MaxCols; column++) begin
      count_ok &= 32'(nyl_sched.sb_count_q[column]) <= MaxDeg &&
          sb_busy_q[column] == (nyl_sched.sb_count_q[column] != '0) &&
          nyl_sched.sb_single_q[column] == (32'(nyl_sched.sb_count_q[column]) == 1);
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_ok);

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

  // ===========================================================================
  // Reads against retired writes
  // ===========================================================================

  // Each issued operation waits in this queue until its write slot retires,
  // in order, and a flush drops the rest. The retire inputs of nyl_sched are
  // read by upward names, so this section needs no new ports. The proof in
  // dv/formal tracks one column with a timing model of nyl_cnu instead.
  typedef struct packed {
    logic [ColW-1:0] column;
    logic [SeqW-1:0] seq;
    logic            void_op;
  } track_op_t;

  localparam int unsigned TrackCountW = $clog2(QFifoDepth + 1) + 1;
  localparam int unsigned TrackStopW = 10;

  track_op_t                  track_ops_q     [$];
  logic                       track_retire_valid;
  logic      [      ColW-1:0] track_retire_column;
  logic                       track_raw_conflict;
  logic                       track_retire_match;
  logic      [TrackCountW-1:0] track_issued_q;
  logic      [           2:0] track_open_q;
  logic                       track_stopping_q;
  logic      [ TrackStopW-1:0] track_stop_cycles_q;
  logic      [ TrackStopW-1:0] track_stop_bound;

  // A stop waits for the read stages, the pops of a whole layer and the write
  // stages, then flushes and hands over, in at most MaxDeg + 14 cycles
  assign track_stop_bound    = TrackStopW'(MaxDeg + 14);
  assign track_retire_valid  = nyl_sched.cnu_sched_retire_valid;
  assign track_retire_column = nyl_sched.cnu_sched_retire_column;

  // A read may not issue while a write of another layer visit to its column
  // is outstanding, counting the write that retires in the same cycle
  always_comb begin
    track_raw_conflict = 1'b0;
    foreach (track_ops_q[index]) begin
      if (!track_ops_q[index].void_op && track_ops_q[index].column == op.column &&
          track_ops_q[index].seq != op.seq) begin
        track_raw_conflict = 1'b1;
      end
    end
    track_retire_match = track_ops_q.size() != 0 && track_ops_q[0].column == track_retire_column;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_ops_q.delete();
    end else if (sched_cnu_flush) begin
      track_ops_q.delete();
    end else begin
      if (track_retire_valid && track_ops_q.size() != 0) begin
        void'(track_ops_q.pop_front());
      end
      if (op_valid) begin
        track_ops_q.push_back('{column: op.column, seq: op.seq, void_op: op.void_op});
      end
    end
  end

  a_track_raw :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op.void_op |-> !track_raw_conflict);

  a_track_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n) track_retire_valid |-> track_retire_match);

  // ===========================================================================
  // Credits, open layers and stop
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_issued_q      <= '0;
      track_open_q        <= '0;
      track_stopping_q    <= 1'b0;
      track_stop_cycles_q <= '0;
    end else begin
      if (sched_cnu_flush) begin
        track_issued_q <= '0;
        track_open_q   <= '0;
      end else begin
        track_issued_q <= track_issued_q + TrackCountW'(op_valid) - TrackCountW'(cnu_sched_pop);
        track_open_q   <= track_open_q + 3'(op_valid && op.first) - 3'(cnu_sched_layer_popped);
      end
      if (stop_now && state_q == StateRun) begin
        track_stopping_q    <= 1'b1;
        track_stop_cycles_q <= '0;
      end else if (core_out_tok_valid) begin
        track_stopping_q <= 1'b0;
      end else if (track_stopping_q && track_stop_cycles_q != '1) begin
        track_stop_cycles_q <= track_stop_cycles_q + 1'b1;
      end
    end
  end

  a_track_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> track_issued_q < TrackCountW'(QFifoDepth));

  a_track_open_layers :
  assert property (@(posedge clk) disable iff (!rst_n) track_open_q <= 3'd2);

  a_track_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      track_stopping_q |-> track_stop_cycles_q <= track_stop_bound);

  a_track_handover_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_out_tok_valid |-> track_ops_q.size() == 0 && track_issued_q == '0 && cnu_sched_quiet);

endmodule

bind nyl_sched nyl_sched_checker u_nyl_sched_checker (
    .*,
    .state_q(3'(state_q))
);
