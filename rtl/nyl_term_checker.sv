// =============================================================================
// nyl_term_checker.sv
// Termination assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // reset only disables checks here
module nyl_term_checker
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = DefaultLanes
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            active_q,
    input logic                            sched_term_start,
    input logic                            cnu_term_check_valid,
    input nyl_layer_id_t                   cnu_term_check_id,
    input logic                            cnu_term_flip_valid,
    input logic          [       SeqW-1:0] cnu_term_flip_seq,
    input logic                            count_out_valid,
    input logic          [PopcountLat-1:0] id_valid_q,
    input logic                            count_push,
    input logic          [            2:0] count_fill_q,
    input logic                            flip_pending_q,
    input logic                            decide,
    input logic                            final_layer,
    input logic          [      IterW-1:0] iteration_q,
    input logic          [       RowW-1:0] clean_run_q,
    input logic          [       RowW-1:0] rows_q,
    input logic                            term_verdict_valid,
    input nyl_verdict_t                    term_verdict,
    input logic          [      IterW-1:0] term_sched_iterations,
    input logic          [     UnsatW-1:0] term_sched_unsat,
    input nyl_mem_e                        term_sched_mem
);

  localparam int unsigned CountSlots = 4;
  localparam int unsigned VerdictBound = 4;

  logic stop_now;

  assign stop_now = term_verdict_valid && (term_verdict.stop != StopNone);

  // ===========================================================================
  // Report tracking
  // ===========================================================================

  logic            wait_q;
  logic [     2:0] wait_age_q;
  logic [SeqW-1:0] flip_seq_q;
  logic [SeqW-1:0] verdict_seq_q;
  logic [SeqW-1:0] check_seq_q;
  logic            stopped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q        <= 1'b0;
      wait_age_q    <= '0;
      flip_seq_q    <= '0;
      verdict_seq_q <= '0;
      check_seq_q   <= '0;
      stopped_q     <= 1'b0;
    end else if (sched_term_start) begin
      wait_q        <= 1'b0;
      wait_age_q    <= '0;
      verdict_seq_q <= '0;
      check_seq_q   <= '0;
      stopped_q     <= 1'b0;
    end else begin
      if (cnu_term_flip_valid && active_q) begin
        wait_q     <= 1'b1;
        wait_age_q <= 3'd1;
        flip_seq_q <= cnu_term_flip_seq;
      end else if (term_verdict_valid) begin
        wait_q <= 1'b0;
      end else if (wait_q && wait_age_q != '1) begin
        wait_age_q <= wait_age_q + 1'b1;
      end
      if (term_verdict_valid) begin
        verdict_seq_q <= verdict_seq_q + 1'b1;
      end
      if (cnu_term_check_valid && active_q) begin
        check_seq_q <= check_seq_q + 1'b1;
      end
      if (stop_now) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  // A verdict comes at most four cycles after the flip report of its layer
  a_verdict_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_q && wait_age_q == 3'(VerdictBound) |-> term_verdict_valid);

  a_verdict_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) term_verdict_valid |-> wait_q);

  a_verdict_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_verdict_valid |-> term_verdict.seq == flip_seq_q && term_verdict.seq == verdict_seq_q);

  a_one_stop :
  assert property (@(posedge clk) disable iff (!rst_n) term_verdict_valid |-> !stopped_q);

  a_check_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_term_check_valid && active_q |-> cnu_term_check_id.seq == check_seq_q);

  a_flip_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_term_flip_valid && active_q |-> !flip_pending_q || decide);

  a_count_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_push && !decide |-> count_fill_q < 3'(CountSlots));

  a_count_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> id_valid_q[PopcountLat-1] == count_out_valid);

  a_decide_iteration :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide |-> clean_run_q < rows_q && iteration_q != '0);

  // ===========================================================================
  // Results
  // ===========================================================================

  a_result_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_now && (term_verdict.stop == StopAbort || term_verdict.stop == StopParity) |->
      term_sched_iterations == '0 && term_sched_unsat == '0);

  a_result_mem :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_now |-> (term_verdict.stop == StopParity) == (term_sched_mem != MemNone));

  a_result_converged :
  assert property (@(posedge clk) disable iff (!rst_n)
      stop_now && term_verdict.stop == StopConverged |->
      term_sched_unsat == '0 && term_sched_iterations != '0);

  a_limit_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && !final_layer |=> !(term_verdict.stop inside {StopLimit, StopStall}));

  logic unused_lanes;
  assign unused_lanes = ^{Lanes, cnu_term_check_id};

endmodule

bind nyl_term nyl_term_checker #(.Lanes(Lanes)) u_nyl_term_checker (.*);
