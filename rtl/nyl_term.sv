// =============================================================================
// nyl_term.sv
// Check counts, stop rules and layer verdicts
// =============================================================================

module nyl_term
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = DefaultLanes
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       sched_term_start,
    input  nyl_token_t                 sched_term_token,
    input  logic          [  RowW-1:0] sched_term_rows,
    input  logic                       sched_term_perr_valid,
    input  logic                       sched_term_abort,
    input  logic                       cnu_term_check_valid,
    input  nyl_layer_id_t              cnu_term_check_id,
    input  logic          [ Lanes-1:0] cnu_term_check_bits,
    input  logic                       cnu_term_flip_valid,
    input  logic          [  SeqW-1:0] cnu_term_flip_seq,
    input  logic                       cnu_term_flip,
    input  logic                       cnu_term_perr_valid,
    input  nyl_mem_e                   cnu_term_perr_mem,
    output logic                       term_verdict_valid,
    output nyl_verdict_t               term_verdict,
    output logic          [ IterW-1:0] term_sched_iterations,
    output logic          [UnsatW-1:0] term_sched_unsat,
    output nyl_mem_e                   term_sched_mem
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned CountW = $clog2(Lanes + 1);
  localparam int unsigned CountSlots = 4;
  localparam int unsigned FillW = $clog2(CountSlots + 1);

  typedef struct packed {
    logic [CountW-1:0] count;
    nyl_layer_id_t     id;
  } term_count_t;

  // ===========================================================================
  // Job fields
  // ===========================================================================

  logic              active_q;
  logic [  RowW-1:0] rows_q;
  logic [ IterW-1:0] limit_q;
  logic [StallW-1:0] window_q;
  logic              decide;
  logic              stop_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (sched_term_start) begin
      active_q <= 1'b1;
    end else if (decide && stop_any) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_q   <= '0;
      limit_q  <= '0;
      window_q <= '0;
    end else if (sched_term_start) begin
      rows_q   <= sched_term_rows;
      limit_q  <= sched_term_token.job.desc.limit;
      window_q <= sched_term_token.job.desc.stall_window;
    end
  end

  // ===========================================================================
  // Check counts
  // ===========================================================================

  logic                            count_out_valid;
  logic          [     CountW-1:0] count_out;
  logic          [PopcountLat-1:0] id_valid_q;
  nyl_layer_id_t                   id_pipe_q       [PopcountLat];

  nyl_popcount #(
      .Width (Lanes),
      .CountW(CountW)
  ) u_popcount (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cnu_term_check_valid && active_q),
      .in_bits  (cnu_term_check_bits),
      .out_valid(count_out_valid),
      .out_count(count_out)
  );

  // Layer identity alongside the count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_valid_q <= '0;
    end else if (sched_term_start) begin
      id_valid_q <= '0;
    end else begin
      id_valid_q <= {id_valid_q[PopcountLat-2:0], cnu_term_check_valid && active_q};
    end
  end

  always_ff @(posedge clk) begin
    if (cnu_term_check_valid) begin
      id_pipe_q[0] <= cnu_term_check_id;
    end
    for (int unsigned stage = 1; stage < PopcountLat; stage++) begin
      if (id_valid_q[stage-1]) begin
        id_pipe_q[stage] <= id_pipe_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Count queue
  // ===========================================================================

  term_count_t             counts_q     [CountSlots];
  term_count_t             counts_d     [CountSlots];
  logic        [FillW-1:0] count_fill_q;
  logic        [FillW-1:0] count_fill_d;
  logic                    count_push;
  term_count_t             count_entry;
  term_count_t             count_head;

  assign count_push        = id_valid_q[PopcountLat-1] && active_q;
  assign count_entry.count = count_out;
  assign count_entry.id    = id_pipe_q[PopcountLat-1];
  assign count_head        = counts_q[0];

  always_comb begin
    logic [FillW-1:0] kept;
    counts_d = counts_q;
    kept     = count_fill_q - FillW'(decide);
    if (decide) begin
      for (int unsigned slot = 0; slot < CountSlots - 1; slot++) begin
        counts_d[slot] = counts_q[slot+1];
      end
    end
    if (count_push) begin
      for (int unsigned slot = 0; slot < CountSlots; slot++) begin
        if (kept == FillW'(slot)) begin
          counts_d[slot] = count_entry;
        end
      end
    end
    count_fill_d = kept + FillW'(count_push);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_fill_q <= '0;
    end else if (sched_term_start) begin
      count_fill_q <= '0;
    end else begin
      count_fill_q <= count_fill_d;
    end
  end

  always_ff @(posedge clk) begin
    if (decide || count_push) begin
      counts_q <= counts_d;
    end
  end

  // ===========================================================================
  // Flip report
  // ===========================================================================

  logic flip_pending_q;
  logic flip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_pending_q <= 1'b0;
      flip_q         <= 1'b0;
    end else if (sched_term_start) begin
      flip_pending_q <= 1'b0;
    end else if (cnu_term_flip_valid && active_q) begin
      flip_pending_q <= 1'b1;
      flip_q         <= cnu_term_flip;
    end else if (decide) begin
      flip_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Abort and parity
  // ===========================================================================

  logic     abort_q;
  logic     perr_q;
  nyl_mem_e perr_mem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q    <= 1'b0;
      perr_q     <= 1'b0;
      perr_mem_q <= MemNone;
    end else if (sched_term_start) begin
      abort_q    <= 1'b0;
      perr_q     <= 1'b0;
      perr_mem_q <= MemNone;
    end else if (active_q) begin
      abort_q <= abort_q || sched_term_abort;
      if (!perr_q && cnu_term_perr_valid) begin
        perr_q     <= 1'b1;
        perr_mem_q <= cnu_term_perr_mem;
      end else if (!perr_q && sched_term_perr_valid) begin
        perr_q     <= 1'b1;
        perr_mem_q <= MemCodeA;
      end
    end
  end

  // ===========================================================================
  // Layer rules
  // ===========================================================================

  logic      [  RowW-1:0] clean_run_q;
  logic      [ IterW-1:0] iteration_q;
  logic      [UnsatW-1:0] sum_q;
  logic      [UnsatW-1:0] best_q;
  logic      [StallW-1:0] stall_count_q;
  logic                   layer_clean;
  logic                   converged;
  logic      [UnsatW-1:0] sum_next;
  logic                   final_layer;
  logic                   limit_hit;
  logic                   better;
  logic      [StallW-1:0] stall_count_next;
  logic                   stall_hit;
  nyl_stop_e              stop;

  assign decide = active_q && flip_pending_q && (count_fill_q != '0);

  assign layer_clean = (count_head.count == '0) && !flip_q;
  assign converged = layer_clean && ((clean_run_q + 1'b1) == rows_q);
  assign sum_next = sum_q + UnsatW'(count_head.count);
  assign final_layer = count_head.id.final_layer;
  assign limit_hit = final_layer && (iteration_q == limit_q);
  assign better = sum_next < best_q;
  assign stall_count_next = better ? '0 :
      (stall_count_q == '1) ? stall_count_q : stall_count_q + 1'b1;
  assign stall_hit = final_layer && (window_q != '0) && (stall_count_next == window_q);

  // Abort and parity win over the layer's own outcome
  always_comb begin
    if (perr_q) begin
      stop = StopParity;
    end else if (abort_q) begin
      stop = StopAbort;
    end else if (converged) begin
      stop = StopConverged;
    end else if (limit_hit) begin
      stop = StopLimit;
    end else if (stall_hit) begin
      stop = StopStall;
    end else begin
      stop = StopNone;
    end
  end

  assign stop_any = stop != StopNone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_run_q   <= '0;
      iteration_q   <= '0;
      sum_q         <= '0;
      best_q        <= '0;
      stall_count_q <= '0;
    end else if (sched_term_start) begin
      clean_run_q   <= '0;
      iteration_q   <= IterW'(1);
      sum_q         <= '0;
      best_q        <= sched_term_token.unsat;
      stall_count_q <= '0;
    end else if (decide && !stop_any) begin
      clean_run_q <= layer_clean ? clean_run_q + 1'b1 : '0;
      if (final_layer) begin
        sum_q         <= '0;
        iteration_q   <= iteration_q + 1'b1;
        stall_count_q <= stall_count_next;
        if (better) begin
          best_q <= sum_next;
        end
      end else begin
        sum_q <= sum_next;
      end
    end
  end

  // ===========================================================================
  // Verdict and result
  // ===========================================================================

  logic     [ IterW-1:0] result_iterations_q;
  logic     [UnsatW-1:0] result_unsat_q;
  nyl_mem_e              result_mem_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_verdict_valid <= 1'b0;
      term_verdict       <= '0;
    end else begin
      term_verdict_valid <= decide;
      if (decide) begin
        term_verdict.seq  <= count_head.id.seq;
        term_verdict.stop <= stop;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_iterations_q <= '0;
      result_unsat_q      <= '0;
      result_mem_q        <= MemNone;
    end else if (decide && stop_any) begin
      result_iterations_q <= (stop inside {StopConverged, StopLimit, StopStall}) ? iteration_q : '0;
      result_unsat_q <= (stop inside {StopLimit, StopStall}) ? sum_next : '0;
      result_mem_q <= (stop == StopParity) ? perr_mem_q : MemNone;
    end
  end

  assign term_sched_iterations = result_iterations_q;
  assign term_sched_unsat      = result_unsat_q;
  assign term_sched_mem        = result_mem_q;

  logic unused_inputs;
  assign unused_inputs = ^{sched_term_token, cnu_term_flip_seq, count_out_valid};

endmodule
