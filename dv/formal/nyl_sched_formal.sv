// =============================================================================
// nyl_sched_formal.sv
// Proof harness for scheduler hazards, credits and stop
// =============================================================================

// Rules proven by k-induction are assumed by the stop-bound proof
`define NYL_CHECK(label, expr) \
  if (StopProof) begin \
    assume (expr); \
  end else begin \
    label : assert (expr); \
  end

module nyl_sched_formal
  import nyl_pkg::*;
#(
    parameter int unsigned MaxLayers  = 4,
    parameter int unsigned MaxDegree  = 4,
    parameter int unsigned NumColumns = 4,
    parameter int unsigned StopBound  = MaxDegree + 14,
    parameter bit          StopProof  = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ingest_core_tok_valid,
    input nyl_token_t                     ingest_core_tok,
    input logic                           out_core_tok_ready,
    input logic          [QueueDepth-1:0] jobq_abort,
    input nyl_code_hdr_t                  jobq_code_hdr         [NumCodes],
    input nyl_ct_entry_t                  ct_core_rd_data,
    input logic                           ct_core_rd_perr,
    input nyl_stop_e                      verdict_stop,
    input logic          [     IterW-1:0] term_sched_iterations,
    input logic          [    UnsatW-1:0] term_sched_unsat,
    input nyl_mem_e                       term_sched_mem,
    input logic          [      ColW-1:0] column
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ===========================================================================
  // Scheduler and timing model
  // ===========================================================================

  logic                 core_ingest_tok_ready;
  logic                 core_out_tok_valid;
  nyl_token_t           core_out_tok;
  logic                 core_ct_rd_en;
  nyl_ct_addr_t         core_ct_rd_addr;
  logic                 op_valid;
  nyl_op_t              op;
  nyl_job_desc_t        sched_cnu_job;
  logic                 flush;
  logic                 pop;
  logic                 layer_popped;
  logic                 retire_valid;
  logic      [ColW-1:0] retire_column;
  logic                 retire_void;
  logic                 quiet;
  logic                 term_start;
  nyl_token_t           sched_term_token;
  logic      [RowW-1:0] sched_term_rows;
  logic                 term_perr_valid;
  logic                 sched_term_abort;
  logic                 verdict_valid;
  nyl_verdict_t         verdict;
  logic                 sched_core_bank;
  logic                 sched_core_busy;
  logic                 sched_core_stall;
  logic      [     4:0] fifo_count;
  logic      [     1:0] ready_layers;

  nyl_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingest_core_tok_valid  (ingest_core_tok_valid),
      .ingest_core_tok        (ingest_core_tok),
      .core_ingest_tok_ready  (core_ingest_tok_ready),
      .core_out_tok_valid     (core_out_tok_valid),
      .core_out_tok           (core_out_tok),
      .out_core_tok_ready     (out_core_tok_ready),
      .jobq_abort             (jobq_abort),
      .jobq_code_hdr          (jobq_code_hdr),
      .core_ct_rd_en          (core_ct_rd_en),
      .core_ct_rd_addr        (core_ct_rd_addr),
      .ct_core_rd_data        (ct_core_rd_data),
      .ct_core_rd_perr        (ct_core_rd_perr),
      .sched_cnu_op_valid_s0  (op_valid),
      .sched_cnu_op_s0        (op),
      .sched_cnu_job          (sched_cnu_job),
      .sched_cnu_flush        (flush),
      .cnu_sched_pop          (pop),
      .cnu_sched_layer_popped (layer_popped),
      .cnu_sched_retire_valid (retire_valid),
      .cnu_sched_retire_column(retire_column),
      .cnu_sched_quiet        (quiet),
      .sched_term_start       (term_start),
      .sched_term_token       (sched_term_token),
      .sched_term_rows        (sched_term_rows),
      .sched_term_perr_valid  (term_perr_valid),
      .sched_term_abort       (sched_term_abort),
      .term_verdict_valid     (verdict_valid),
      .term_verdict           (verdict),
      .term_sched_iterations  (term_sched_iterations),
      .term_sched_unsat       (term_sched_unsat),
      .term_sched_mem         (term_sched_mem),
      .sched_core_bank        (sched_core_bank),
      .sched_core_busy        (sched_core_busy),
      .sched_core_stall       (sched_core_stall)
  );

  nyl_sched_formal_cnu #(
      .FifoSlots(2 ** $clog2(2 * MaxDegree)),
      .ColumnW  ($clog2(NumColumns))
  ) u_cnu (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_cnu_op_valid_s0  (op_valid),
      .sched_cnu_op_s0        (op),
      .sched_cnu_flush        (flush),
      .sched_term_start       (term_start),
      .sched_term_perr_valid  (term_perr_valid),
      .verdict_stop           (verdict_stop),
      .cnu_sched_pop          (pop),
      .cnu_sched_layer_popped (layer_popped),
      .cnu_sched_retire_valid (retire_valid),
      .cnu_sched_retire_column(retire_column),
      .cnu_sched_retire_void  (retire_void),
      .cnu_sched_quiet        (quiet),
      .term_verdict_valid     (verdict_valid),
      .term_verdict           (verdict),
      .fifo_count             (fifo_count),
      .ready_layers           (ready_layers)
  );

  // ===========================================================================
  // Small code table and token contract
  // ===========================================================================

  // Columns and shifts are free on every table read, so the proof covers every
  // table of up to MaxLayers rows of up to MaxDegree entries over NumColumns
  // columns, including rows that repeat a column. Copy A parity errors, columns
  // outside the code and their void operations are left to simulation, where
  // the scheduler unit test and the parity test run the same rules.
  logic          tok_stalled_q;
  nyl_token_t    tok_q;
  nyl_code_hdr_t tok_hdr;
  logic [ColW-1:0] column_q;

  assign tok_hdr = jobq_code_hdr[ingest_core_tok.job.desc.code];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_stalled_q <= 1'b0;
    end else begin
      tok_stalled_q <= ingest_core_tok_valid && !core_ingest_tok_ready;
    end
  end

  always_ff @(posedge clk) begin
    tok_q    <= ingest_core_tok;
    column_q <= column;
  end

  always_comb begin
    if (!first_q) assume (column == column_q);
    assume (column < ColW'(NumColumns));
    assume (ct_core_rd_data.column < ColW'(NumColumns));
    assume (!ct_core_rd_perr);
    if (rst_n) begin
      if (tok_stalled_q) assume (ingest_core_tok_valid && ingest_core_tok == tok_q);
      if (ingest_core_tok_valid) begin
        assume (tok_hdr.rows >= RowW'(1) && tok_hdr.rows <= RowW'(MaxLayers));
        assume (tok_hdr.cols >= ColW'(NumColumns));
        for (int unsigned row = 0; row < MaxLayers; row++) begin
          if (RowW'(row) < tok_hdr.rows) begin
            assume (tok_hdr.degree[row] >= DegW'(1) && tok_hdr.degree[row] <= DegW'(MaxDegree));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Tracked column
  // ===========================================================================

  // Reads of the tracked column issued and not yet retired, all from one
  // layer visit when the scoreboard works, more than one when its row repeats
  // the column
  logic [3:0]      pending_q;
  logic [SeqW-1:0] pending_seq_q;
  logic            read_tracked;
  logic            retire_tracked;

  assign read_tracked   = op_valid && !op.void_op && op.column == column;
  assign retire_tracked = retire_valid && !retire_void && retire_column == column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= '0;
      pending_seq_q <= '0;
    end else if (flush) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + 4'(read_tracked) - 4'(retire_tracked);
      if (read_tracked) begin
        pending_seq_q <= op.seq;
      end
    end
  end

  // ===========================================================================
  // Credits and stop
  // ===========================================================================

  logic [$clog2(QFifoDepth+1):0] issued_q;
  logic [2:0]                    open_layers_q;
  logic                          stopping_q;
  logic [$clog2(StopBound+2)-1:0] stop_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q      <= '0;
      open_layers_q <= '0;
      stopping_q    <= 1'b0;
      stop_cycles_q <= '0;
    end else begin
      if (flush) begin
        issued_q      <= '0;
        open_layers_q <= '0;
      end else begin
        issued_q      <= issued_q + ($bits(issued_q))'(op_valid) - ($bits(issued_q))'(pop);
        open_layers_q <= open_layers_q + 3'(op_valid && op.first) - 3'(layer_popped);
      end
      if (verdict_valid && verdict.stop != StopNone && u_sched.state_q == 3'd1) begin
        stopping_q    <= 1'b1;
        stop_cycles_q <= '0;
      end else if (core_out_tok_valid) begin
        stopping_q <= 1'b0;
      end else if (stopping_q && stop_cycles_q <= StopBound) begin
        stop_cycles_q <= stop_cycles_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // No read of a column while a write of an earlier layer visit to that
      // column has not retired
      `NYL_CHECK(p_raw, !(read_tracked && pending_q != '0) || op.seq == pending_seq_q)

      // Issues stay within the Q FIFO credits and two open layers
      `NYL_CHECK(p_credit, !op_valid || issued_q < ($bits(issued_q))'(QFifoDepth))

      `NYL_CHECK(p_open_layers, open_layers_q <= 3'd2)

      // The model's Q FIFO holds at most two layers
      `NYL_CHECK(p_model_fifo, fifo_count <= 5'(2 * MaxDegree))

      // The hand-over finds every read retired and the pipeline empty
      `NYL_CHECK(p_handover_drained, !core_out_tok_valid ||
                 (pending_q == '0 && issued_q == '0 && quiet && fifo_count == '0))
    end
  end

  // Reachability, checked by the cover run: a read of the tracked column
  // waits on the scoreboard, and a stop reaches the hand-over
  always_comb begin
    if (rst_n && !StopProof) begin
      c_raw_wait : cover (u_sched.stall_q && pending_q != '0);
      c_repeat_wait : cover (u_sched.stall_q && pending_q >= 4'd2);
      c_stop_handover : cover (stopping_q && core_out_tok_valid);
    end
  end

  // A stop reaches the hand-over within StopBound cycles. This runs as its own
  // proof, which assumes the rules proven by k-induction above.
  if (StopProof) begin : g_stop
    always_comb begin
      if (rst_n) begin
        p_stop_bound :
        assert (!stopping_q || stop_cycles_q <= StopBound);
      end
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  // Walk order: each operation follows the one before it
  function automatic logic follows(logic last_a, logic [SeqW-1:0] seq_a, logic [DegW-1:0] position_a,
                                   nyl_op_t b);
    return b.first == last_a && b.seq == seq_a + SeqW'(b.first) &&
        b.position == (b.first ? '0 : position_a + 1'b1) && b.position < DegW'(MaxDegree) &&
        (b.position != DegW'(MaxDegree - 1) || b.last);
  endfunction

  localparam int unsigned FifoPtrW = $clog2(2 * MaxDegree);

  logic            last_last_q;
  logic [SeqW-1:0] last_seq_q;
  logic [DegW-1:0] last_position_q;
  logic [2:0]      read_count;
  logic [3:0]      model_tracked;
  logic            model_seq_ok;
  logic [2:0]      fifo_lasts;
  logic            list_ok;
  logic [2:0]      list_firsts;
  logic            list_seen;
  logic            list_last_prev;
  logic [SeqW-1:0] list_seq_prev;
  logic [DegW-1:0] list_position_prev;
  logic            list_head_partial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_last_q     <= 1'b1;
      last_seq_q      <= '1;
      last_position_q <= '0;
    end else if (u_sched.tok_accept) begin
      last_last_q     <= 1'b1;
      last_seq_q      <= '1;
      last_position_q <= '0;
    end else if (op_valid) begin
      last_last_q     <= op.last;
      last_seq_q      <= op.seq;
      last_position_q <= op.position;
    end
  end

  // Tracked reads in the model pipeline
  always_comb begin
    read_count    = '0;
    model_tracked = '0;
    model_seq_ok  = 1'b1;
    fifo_lasts    = '0;
    for (int unsigned stage = 0; stage < 5; stage++) begin
      read_count = read_count + 3'(u_cnu.read_valid_q[stage]);
      model_seq_ok &= !(u_cnu.read_valid_q[stage] && u_cnu.read_entry_q[stage].void_op);
      model_seq_ok &= !(u_cnu.write_valid_q[stage] && u_cnu.write_entry_q[stage].void_op);
      model_seq_ok &= !u_cnu.write_valid_q[stage] ||
          SeqW'(last_seq_q - u_cnu.write_entry_q[stage].seq) <= SeqW'(7);
      if (u_cnu.read_valid_q[stage] && ColW'(u_cnu.read_entry_q[stage].column) == column) begin
        model_tracked = model_tracked + 1'b1;
        model_seq_ok &= u_cnu.read_entry_q[stage].seq == pending_seq_q;
      end
      if (u_cnu.write_valid_q[stage] && ColW'(u_cnu.write_entry_q[stage].column) == column) begin
        model_tracked = model_tracked + 1'b1;
        model_seq_ok &= u_cnu.write_entry_q[stage].seq == pending_seq_q;
      end
    end
    for (int unsigned slot = 0; slot < 2 * MaxDegree; slot++) begin
      if (5'(slot) < fifo_count && u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + slot)].last) begin
        fifo_lasts = fifo_lasts + 1'b1;
      end
      model_seq_ok &= !(5'(slot) < fifo_count &&
                        u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + slot)].void_op);
      if (5'(slot) < fifo_count &&
          ColW'(u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + slot)].column) ==
          column) begin
        model_tracked = model_tracked + 1'b1;
        model_seq_ok &= u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + slot)].seq ==
            pending_seq_q;
      end
    end
  end

  // Entries not yet popped, oldest first, form whole layers of at most
  // MaxDegree entries and end at the last issued operation
  always_comb begin
    list_ok            = 1'b1;
    list_firsts        = '0;
    list_seen          = 1'b0;
    list_last_prev     = 1'b0;
    list_seq_prev      = '0;
    list_position_prev = '0;
    list_head_partial  = 1'b0;
    for (int unsigned index = 0; index < 2 * MaxDegree + 5; index++) begin
      logic   valid;
      logic   first;
      logic   last;
      logic [SeqW-1:0] seq;
      logic [DegW-1:0] position;
      if (index < 2 * MaxDegree) begin
        valid    = 5'(index) < fifo_count;
        first    = u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + index)].first;
        last     = u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + index)].last;
        seq      = u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + index)].seq;
        position = u_cnu.fifo_q[FifoPtrW'(32'(u_cnu.fifo_read_q) + index)].position;
      end else begin
        valid    = u_cnu.read_valid_q[4-(index-2*MaxDegree)];
        first    = u_cnu.read_entry_q[4-(index-2*MaxDegree)].first;
        last     = u_cnu.read_entry_q[4-(index-2*MaxDegree)].last;
        seq      = u_cnu.read_entry_q[4-(index-2*MaxDegree)].seq;
        position = u_cnu.read_entry_q[4-(index-2*MaxDegree)].position;
      end
      if (valid) begin
        list_ok &= first == (position == '0) && position < DegW'(MaxDegree);
        if (list_seen) begin
          list_ok &= first == list_last_prev && seq == list_seq_prev + SeqW'(first);
          if (!first) list_ok &= position == list_position_prev + 1'b1;
        end else begin
          list_head_partial = !first;
          if (index >= 2 * MaxDegree) list_ok &= first;
        end
        list_ok &= SeqW'(last_seq_q - seq) <= SeqW'(2);
        list_firsts        = list_firsts + 3'(first);
        list_seen          = 1'b1;
        list_last_prev     = last;
        list_seq_prev      = seq;
        list_position_prev = position;
      end
    end
    if (!list_seen) begin
      list_ok &= last_last_q || u_sched.state_q != 3'd1;
    end else begin
      list_ok &= list_last_prev == last_last_q && list_seq_prev == last_seq_q &&
          list_position_prev == last_position_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      `NYL_CHECK(h_list, list_ok && open_layers_q == list_firsts + 3'(list_head_partial))

      `NYL_CHECK(h_counts, 32'(u_sched.inflight_q) == 32'(issued_q) &&
                3'(u_sched.open_q) == open_layers_q &&
                issued_q == ($bits(issued_q))'(read_count) + ($bits(issued_q))'(fifo_count) &&
                fifo_count <= 5'(2 * MaxDegree) && u_sched.queue_count_q <= 3'd4 &&
                u_cnu.fifo_write_q == FifoPtrW'(32'(u_cnu.fifo_read_q) + 32'(fifo_count)))

      `NYL_CHECK(h_ready, 3'(ready_layers) == fifo_lasts && 3'(ready_layers) <= open_layers_q)

      `NYL_CHECK(h_idle, !(u_sched.state_q inside {3'd0, 3'd4}) ||
                (quiet && fifo_count == '0 && issued_q == '0 && open_layers_q == '0 &&
                 pending_q == '0 && u_sched.sb_busy_q == '0 && u_sched.sb_own_q == '0 &&
                 u_sched.sb_count_q == '0 && u_sched.sb_single_q == '0 &&
                 !u_sched.issue_ready_q && u_sched.queue_count_q == '0))

      `NYL_CHECK(h_last, last_position_q < DegW'(MaxDegree) &&
                (last_position_q != DegW'(MaxDegree - 1) || last_last_q))

      `NYL_CHECK(h_fetch, u_sched.state_q != 3'd1 ||
                (u_sched.hdr_q.rows >= RowW'(1) && u_sched.hdr_q.rows <= RowW'(MaxLayers) &&
                 u_sched.hdr_q.cols >= ColW'(NumColumns) &&
                 u_sched.last_layer_q == u_sched.hdr_q.rows - 1'b1 &&
                 u_sched.fetch_layer_q < u_sched.hdr_q.rows &&
                 u_sched.fetch_degree_q == u_sched.hdr_q.degree[u_sched.fetch_layer_q] &&
                 u_sched.fetch_position_q < u_sched.fetch_degree_q))

      `NYL_CHECK(h_flush, u_sched.state_q != 3'd3 || quiet)

      `NYL_CHECK(h_stopping, (u_sched.state_q inside {3'd2, 3'd3}) == (stopping_q &&
                 u_sched.state_q != 3'd4) && (!stopping_q || u_sched.state_q != 3'd0))

      `NYL_CHECK(h_no_issue_stopped, u_sched.state_q == 3'd1 || !u_sched.issue_ready_q)

      `NYL_CHECK(h_scoreboard, pending_q <= 4'(MaxDegree) &&
                32'(u_sched.sb_count_q[column]) == 32'(pending_q) &&
                u_sched.sb_busy_q[column] == (pending_q != '0) &&
                u_sched.sb_single_q[column] == (pending_q == 4'd1) &&
                u_sched.sb_count_q[MaxCols-1:NumColumns] == '0 &&
                u_sched.sb_busy_q[MaxCols-1:NumColumns] == '0 &&
                u_sched.sb_single_q[MaxCols-1:NumColumns] == '0 &&
                u_sched.sb_own_q[MaxCols-1:NumColumns] == '0 &&
                (!(u_sched.sb_own_q[column] && pending_q != '0) || pending_seq_q == last_seq_q))

      `NYL_CHECK(h_model, 4'(model_tracked) == pending_q && model_seq_ok)

      `NYL_CHECK(h_no_void, !u_sched.void_run_q && !u_sched.halt_q &&
                (u_sched.queue_count_q == '0 || !u_sched.queue_q[0].op.void_op))

      `NYL_CHECK(h_walk_head, u_sched.queue_count_q == '0 ||
                follows(last_last_q, last_seq_q, last_position_q, u_sched.queue_q[0].op))

      `NYL_CHECK(h_walk_fetch, !u_sched.fetch_pending_q || u_sched.state_q != 3'd1 ||
                (u_sched.queue_count_q == '0 ? follows(last_last_q, last_seq_q, last_position_q, u_sched.fetch_op_q) :
                 follows(u_sched.queue_q[u_sched.queue_count_q-1].op.last,
                         u_sched.queue_q[u_sched.queue_count_q-1].op.seq,
                         u_sched.queue_q[u_sched.queue_count_q-1].op.position, u_sched.fetch_op_q)))

      `NYL_CHECK(h_walk_next, u_sched.state_q != 3'd1 ||
                (u_sched.fetch_pending_q ?
                 follows(u_sched.fetch_op_q.last, u_sched.fetch_op_q.seq, u_sched.fetch_op_q.position,
                         u_sched.fetch_op) :
                 u_sched.queue_count_q == '0 ? follows(last_last_q, last_seq_q, last_position_q, u_sched.fetch_op) :
                 follows(u_sched.queue_q[u_sched.queue_count_q-1].op.last,
                         u_sched.queue_q[u_sched.queue_count_q-1].op.seq,
                         u_sched.queue_q[u_sched.queue_count_q-1].op.position, u_sched.fetch_op)))
    end
  end

  for (genvar row = 0; row < MaxLayers; row++) begin : g_row
    always_comb begin
      if (rst_n && u_sched.state_q == 3'd1 && RowW'(row) < u_sched.hdr_q.rows) begin
        `NYL_CHECK(h_degree, u_sched.hdr_q.degree[row] >= DegW'(1) &&
                  u_sched.hdr_q.degree[row] <= DegW'(MaxDegree))
      end
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_entry
    always_comb begin
      if (rst_n && 3'(slot) < u_sched.queue_count_q) begin
        `NYL_CHECK(h_queue_column, u_sched.queue_q[slot].op.column < ColW'(NumColumns))
      end
    end
  end

  for (genvar slot = 0; slot < 3; slot++) begin : g_queue
    always_comb begin
      if (rst_n && 3'(slot + 1) < u_sched.queue_count_q) begin
        `NYL_CHECK(h_queue_real, !u_sched.queue_q[slot+1].op.void_op)

        `NYL_CHECK(h_walk_queue, follows(u_sched.queue_q[slot].op.last, u_sched.queue_q[slot].op.seq,
                          u_sched.queue_q[slot].op.position, u_sched.queue_q[slot+1].op))
      end
    end
  end

endmodule

`undef NYL_CHECK
