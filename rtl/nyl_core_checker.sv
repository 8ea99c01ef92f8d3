// =============================================================================
// nyl_core_checker.sv
// Core invariants across scheduler, check update and termination
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // reset only disables checks here
module nyl_core_checker
  import nyl_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         ingest_core_tok_valid,
    input nyl_token_t   ingest_core_tok,
    input logic         core_ingest_tok_ready,
    input logic         core_out_tok_valid,
    input nyl_token_t   core_out_tok,
    input logic         out_core_tok_ready,
    input logic         sched_cnu_op_valid_s0,
    input nyl_op_t      sched_cnu_op_s0,
    input logic         sched_cnu_flush,
    input logic         sched_term_start,
    input logic         cnu_sched_pop,
    input logic         cnu_sched_layer_popped,
    input logic         cnu_sched_retire_valid,
    input logic         cnu_sched_quiet,
    input logic         cnu_term_check_valid,
    input logic         cnu_term_flip_valid,
    input logic         core_banks_wr_en,
    input logic         term_verdict_valid,
    input nyl_verdict_t term_verdict
);

  localparam int unsigned VisitSlots = 8;
  localparam int unsigned VisitW = 16;

  logic stop_now;
  logic accept;
  logic handover;

  assign stop_now = term_verdict_valid && (term_verdict.stop != StopNone);
  assign accept   = ingest_core_tok_valid && core_ingest_tok_ready;
  assign handover = core_out_tok_valid && out_core_tok_ready;

  // ===========================================================================
  // Token ownership
  // ===========================================================================

  logic       held_q;
  nyl_token_t held_tok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      held_tok_q <= '0;
    end else if (accept) begin
      held_q     <= 1'b1;
      held_tok_q <= ingest_core_tok;
    end else if (handover) begin
      held_q <= 1'b0;
    end
  end

  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !held_q);

  a_handover_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      handover |-> held_q && core_out_tok.job == held_tok_q.job &&
      core_out_tok.bank == held_tok_q.bank && core_out_tok.loaded == held_tok_q.loaded &&
      core_out_tok.clean == held_tok_q.clean);

  // ===========================================================================
  // Empty pipeline between codewords
  // ===========================================================================

  logic empty_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q   <= 1'b1;
      started_q <= 1'b0;
    end else begin
      if (sched_cnu_flush) begin
        empty_q <= 1'b1;
      end else if (sched_cnu_op_valid_s0) begin
        empty_q <= 1'b0;
      end
      if (sched_term_start) begin
        started_q <= 1'b1;
      end else if (sched_cnu_op_valid_s0) begin
        started_q <= 1'b0;
      end
    end
  end

  a_handover_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) core_out_tok_valid |-> cnu_sched_quiet);

  a_flushed_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      empty_q |-> !(cnu_sched_pop || cnu_sched_layer_popped || cnu_sched_retire_valid ||
                    cnu_term_check_valid || cnu_term_flip_valid || core_banks_wr_en));

  a_first_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cnu_op_valid_s0 && started_q |-> empty_q);

  // ===========================================================================
  // Layer visits and verdicts
  // ===========================================================================

  logic [VisitW-1:0] visits_started_q;
  logic [VisitW-1:0] visits_issued_q;
  logic [VisitW-1:0] verdicts_q;
  logic [VisitW-1:0] retire_visit_q;
  logic [    DegW:0] retire_index_q;
  logic [    DegW:0] visit_size_q     [VisitSlots];
  logic              stopped_q;
  logic [VisitW-1:0] stop_visit_q;
  logic [    DegW:0] retire_size;

  assign retire_size = visit_size_q[retire_visit_q[$clog2(VisitSlots)-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visits_started_q <= '0;
      visits_issued_q  <= '0;
      verdicts_q       <= '0;
      retire_visit_q   <= '0;
      retire_index_q   <= '0;
      stopped_q        <= 1'b0;
      stop_visit_q     <= '0;
      for (int unsigned slot = 0; slot < VisitSlots; slot++) visit_size_q[slot] <= '0;
    end else if (sched_term_start) begin
      visits_started_q <= '0;
      visits_issued_q  <= '0;
      verdicts_q       <= '0;
      retire_visit_q   <= '0;
      retire_index_q   <= '0;
      stopped_q        <= 1'b0;
    end else begin
      if (sched_cnu_op_valid_s0) begin
        if (sched_cnu_op_s0.first) begin
          visits_started_q <= visits_started_q + 1'b1;
          visit_size_q[visits_started_q[$clog2(VisitSlots)-1:0]] <= (DegW + 1)'(1);
        end else begin
          visit_size_q[visits_started_q[$clog2(VisitSlots)-1:0]-1'b1] <=
              visit_size_q[visits_started_q[$clog2(VisitSlots)-1:0]-1'b1] + 1'b1;
        end
        if (sched_cnu_op_s0.last) begin
          visits_issued_q <= visits_issued_q + 1'b1;
        end
      end
      if (term_verdict_valid) begin
        verdicts_q <= verdicts_q + 1'b1;
      end
      if (stop_now) begin
        stopped_q    <= 1'b1;
        stop_visit_q <= verdicts_q;
      end
      if (cnu_sched_retire_valid) begin
        if (retire_index_q + 1'b1 == retire_size) begin
          retire_visit_q <= retire_visit_q + 1'b1;
          retire_index_q <= '0;
        end else begin
          retire_index_q <= retire_index_q + 1'b1;
        end
      end
    end
  end

  // One verdict per layer visit, in order, for visits whose reads are issued
  a_verdict_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_verdict_valid |->
      term_verdict.seq == SeqW'(verdicts_q) && verdicts_q < visits_issued_q && !stopped_q);

  a_no_issue_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stopped_q || stop_now) |-> !sched_cnu_op_valid_s0);

  // A commit of visit v needs the verdict of visit v - 1 in an earlier cycle
  a_commit_after_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_sched_retire_valid && core_banks_wr_en |->
      verdicts_q >= retire_visit_q && !(stopped_q && retire_visit_q > stop_visit_q));

  a_retire_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      cnu_sched_retire_valid |-> retire_visit_q < visits_issued_q);

  logic unused_fields;
  assign unused_fields = ^{core_out_tok.status, core_out_tok.mem, core_out_tok.iterations,
                           core_out_tok.unsat, held_tok_q.status, held_tok_q.mem,
                           held_tok_q.iterations, held_tok_q.unsat, sched_cnu_op_s0};

endmodule

bind nyl_core nyl_core_checker u_nyl_core_checker (.*);
