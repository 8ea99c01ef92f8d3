// =============================================================================
// nyl_sched.sv
// Layer walk, scoreboard and token hand-over
// =============================================================================

module nyl_sched
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ingest_core_tok_valid,
    input  nyl_token_t                     ingest_core_tok,
    output logic                           core_ingest_tok_ready,
    output logic                           core_out_tok_valid,
    output nyl_token_t                     core_out_tok,
    input  logic                           out_core_tok_ready,
    input  logic          [QueueDepth-1:0] jobq_abort,
    input  nyl_code_hdr_t                  jobq_code_hdr          [NumCodes],
    output logic                           core_ct_rd_en,
    output nyl_ct_addr_t                   core_ct_rd_addr,
    input  nyl_ct_entry_t                  ct_core_rd_data,
    input  logic                           ct_core_rd_perr,
    output logic                           sched_cnu_op_valid_s0,
    output nyl_op_t                        sched_cnu_op_s0,
    output nyl_job_desc_t                  sched_cnu_job,
    output logic                           sched_cnu_flush,
    input  logic                           cnu_sched_pop,
    input  logic                           cnu_sched_layer_popped,
    input  logic                           cnu_sched_retire_valid,
    input  logic          [      ColW-1:0] cnu_sched_retire_column,
    input  logic                           cnu_sched_quiet,
    output logic                           sched_term_start,
    output nyl_token_t                     sched_term_token,
    output logic          [      RowW-1:0] sched_term_rows,
    output logic                           sched_term_perr_valid,
    output logic                           sched_term_abort,
    input  logic                           term_verdict_valid,
    input  nyl_verdict_t                   term_verdict,
    input  logic          [     IterW-1:0] term_sched_iterations,
    input  logic          [    UnsatW-1:0] term_sched_unsat,
    input  nyl_mem_e                       term_sched_mem,
    output logic                           sched_core_bank,
    output logic                           sched_core_busy,
    output logic                           sched_core_stall
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned QueueSlots = 4;
  localparam int unsigned QueueCountW = $clog2(QueueSlots + 1);
  localparam int unsigned CreditW = $clog2(QFifoDepth + 1);
  localparam int unsigned OpenW = 2;
  localparam int unsigned OpenLimit = 2;
  localparam logic [QueueCountW-1:0] QueueOne = 1;

  typedef enum logic [2:0] {
    SchedIdle  = 3'd0,
    SchedRun   = 3'd1,
    SchedDrain = 3'd2,
    SchedFlush = 3'd3,
    SchedHand  = 3'd4
  } sched_state_e;

  typedef struct packed {
    nyl_op_t op;
    logic    perr;
  } sched_entry_t;

  function automatic logic column_bit(logic [MaxCols-1:0] bits, logic [ColW-1:0] column);
    return (column < ColW'(MaxCols)) ? bits[column] : 1'b0;
  endfunction

  function automatic logic [DegW-1:0] layer_degree(logic [MaxRows-1:0][DegW-1:0] degree,
                                                   logic [RowW-1:0] layer);
    return (layer < RowW'(MaxRows)) ? degree[layer] : '0;
  endfunction

  function automatic nyl_status_e stop_status(nyl_stop_e stop);
    if (stop == StopLimit) return StLimit;
    if (stop == StopStall) return StStall;
    if (stop == StopAbort) return StAborted;
    if (stop == StopParity) return StParityError;
    return StSuccess;
  endfunction

  sched_state_e state_q;
  sched_state_e state_d;
  logic         stop_now;
  logic         flush_now;

  assign stop_now  = term_verdict_valid && (term_verdict.stop != StopNone);
  assign flush_now = state_q == SchedFlush;

  // ===========================================================================
  // Token intake
  // ===========================================================================

  logic          tok_ready_q;
  logic          tok_accept;
  logic          tok_abort;
  logic          tok_decode;
  nyl_token_t    tok_pass;
  nyl_code_hdr_t tok_hdr;

  assign tok_accept = ingest_core_tok_valid && tok_ready_q;
  assign tok_abort = jobq_abort[ingest_core_tok.job.slot];
  assign tok_hdr = jobq_code_hdr[ingest_core_tok.job.desc.code];
  assign tok_decode = ingest_core_tok.loaded && !ingest_core_tok.clean &&
      (ingest_core_tok.status == StSuccess) && !tok_abort &&
      (ingest_core_tok.job.desc.limit != '0);

  // Tokens that skip decoding
  always_comb begin
    tok_pass = ingest_core_tok;
    if (ingest_core_tok.status == StSuccess) begin
      if (tok_abort) begin
        tok_pass.status     = StAborted;
        tok_pass.mem        = MemNone;
        tok_pass.iterations = '0;
        tok_pass.unsat      = '0;
      end else if (ingest_core_tok.loaded && ingest_core_tok.clean) begin
        tok_pass.iterations = '0;
        tok_pass.unsat      = '0;
      end else if (ingest_core_tok.loaded) begin
        tok_pass.status     = StLimit;
        tok_pass.iterations = '0;
      end
    end
  end

  // ===========================================================================
  // Job state
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    case (state_q)
      SchedIdle:  if (tok_accept) state_d = tok_decode ? SchedRun : SchedHand;
      SchedRun:   if (stop_now) state_d = SchedDrain;
      SchedDrain: if (cnu_sched_quiet) state_d = SchedFlush;
      SchedFlush: state_d = SchedHand;
      SchedHand:  if (out_core_tok_ready) state_d = SchedIdle;
      default:    state_d = SchedIdle;
    endcase
  end

  nyl_token_t               token_q;
  nyl_code_hdr_t            hdr_q;
  logic          [RowW-1:0] last_layer_q;
  logic                     decoded_q;
  logic                     start_q;
  logic                     abort_q;
  logic                     hand_done;

  assign hand_done = (state_q == SchedHand) && out_core_tok_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SchedIdle;
      tok_ready_q <= 1'b0;
      decoded_q   <= 1'b0;
      start_q     <= 1'b0;
      abort_q     <= 1'b0;
    end else begin
      state_q     <= state_d;
      tok_ready_q <= state_d == SchedIdle;
      start_q     <= tok_accept && tok_decode;
      abort_q     <= (state_q == SchedRun) && jobq_abort[token_q.job.slot];
      if (tok_accept) begin
        decoded_q <= tok_decode;
      end else if (hand_done) begin
        decoded_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else if (tok_accept) begin
      token_q <= tok_decode ? ingest_core_tok : tok_pass;
    end else if ((state_q == SchedRun) && stop_now) begin
      token_q.status     <= stop_status(term_verdict.stop);
      token_q.mem        <= term_sched_mem;
      token_q.iterations <= term_sched_iterations;
      token_q.unsat      <= term_sched_unsat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_q        <= '0;
      last_layer_q <= '0;
    end else if (tok_accept && tok_decode) begin
      hdr_q        <= tok_hdr;
      last_layer_q <= tok_hdr.rows - 1'b1;
    end
  end

  assign core_ingest_tok_ready = tok_ready_q;
  assign core_out_tok_valid    = state_q == SchedHand;
  assign core_out_tok          = token_q;
  assign sched_cnu_job         = token_q.job.desc;
  assign sched_cnu_flush       = flush_now;
  assign sched_term_start      = start_q;
  assign sched_term_token      = token_q;
  assign sched_term_rows       = hdr_q.rows;
  assign sched_term_abort      = abort_q;
  assign sched_core_bank       = token_q.bank;
  assign sched_core_busy       = decoded_q;

  // ===========================================================================
  // Code table walk
  // ===========================================================================

  logic    [      EdgeW-1:0] fetch_entry_q;
  logic    [       RowW-1:0] fetch_layer_q;
  logic    [       DegW-1:0] fetch_position_q;
  logic    [       DegW-1:0] fetch_degree_q;
  logic    [      IterW-1:0] fetch_iteration_q;
  logic                      fetch_fresh_q;
  logic    [       SeqW-1:0] fetch_seq_q;
  logic                      fetch_go;
  logic                      fetch_last;
  logic                      fetch_final;
  logic                      fetch_pending_q;
  nyl_op_t                   fetch_op;
  nyl_op_t                   fetch_op_q;
  logic    [QueueCountW-1:0] queue_count_q;

  assign fetch_last = fetch_position_q == (fetch_degree_q - 1'b1);
  assign fetch_final = fetch_layer_q == last_layer_q;

  // One read may be in flight, so the queue keeps a slot for it
  assign fetch_go = (state_q == SchedRun) &&
      (({1'b0, queue_count_q} + (QueueCountW + 1)'(fetch_pending_q)) < (QueueCountW + 1)'(QueueSlots));

  always_comb begin
    fetch_op             = '0;
    fetch_op.seq         = fetch_seq_q;
    fetch_op.layer       = fetch_layer_q;
    fetch_op.iteration   = fetch_iteration_q;
    fetch_op.edge_index  = fetch_entry_q;
    fetch_op.position    = fetch_position_q;
    fetch_op.first       = fetch_position_q == '0;
    fetch_op.last        = fetch_last;
    fetch_op.fresh       = fetch_fresh_q;
    fetch_op.final_layer = fetch_final;
  end

  assign core_ct_rd_en         = fetch_go;
  assign core_ct_rd_addr.code  = token_q.job.desc.code;
  assign core_ct_rd_addr.entry = fetch_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_entry_q     <= '0;
      fetch_layer_q     <= '0;
      fetch_position_q  <= '0;
      fetch_degree_q    <= '0;
      fetch_iteration_q <= '0;
      fetch_fresh_q     <= 1'b0;
      fetch_seq_q       <= '0;
    end else if (tok_accept) begin
      fetch_entry_q     <= '0;
      fetch_layer_q     <= '0;
      fetch_position_q  <= '0;
      fetch_degree_q    <= layer_degree(tok_hdr.degree, '0);
      fetch_iteration_q <= IterW'(1);
      fetch_fresh_q     <= 1'b1;
      fetch_seq_q       <= '0;
    end else if (fetch_go) begin
      if (!fetch_last) begin
        fetch_entry_q    <= fetch_entry_q + 1'b1;
        fetch_position_q <= fetch_position_q + 1'b1;
      end else if (!fetch_final) begin
        fetch_entry_q    <= fetch_entry_q + 1'b1;
        fetch_position_q <= '0;
        fetch_layer_q    <= fetch_layer_q + 1'b1;
        fetch_degree_q   <= layer_degree(hdr_q.degree, fetch_layer_q + 1'b1);
        fetch_seq_q      <= fetch_seq_q + 1'b1;
      end else begin
        fetch_entry_q    <= '0;
        fetch_position_q <= '0;
        fetch_layer_q    <= '0;
        fetch_degree_q   <= layer_degree(hdr_q.degree, '0);
        fetch_seq_q      <= fetch_seq_q + 1'b1;
        fetch_fresh_q    <= 1'b0;
        // Lookahead past the last iteration is squashed, so saturate
        if (fetch_iteration_q != '1) begin
          fetch_iteration_q <= fetch_iteration_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending_q <= 1'b0;
    end else begin
      fetch_pending_q <= fetch_go;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_go) begin
      fetch_op_q <= fetch_op;
    end
  end

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================

  sched_entry_t                   queue_q       [QueueSlots];
  sched_entry_t                   queue_d       [QueueSlots];
  logic         [QueueCountW-1:0] queue_count_d;
  sched_entry_t                   push_entry;
  logic                           push;
  logic                           void_run_q;
  logic                           issue_ready_q;
  logic                           op_issue;
  sched_entry_t                   head;

  assign head     = queue_q[0];
  assign op_issue = issue_ready_q && !stop_now;
  assign push     = fetch_pending_q && (state_q == SchedRun);

  // A copy A parity error, a column outside the code or a shift of Z or more
  // turns the rest of its layer into void operations. A bad column would
  // otherwise address a bank word of another codeword or outside the bank.
  logic entry_bad;
  logic shift_bad;

  assign shift_bad = (ShiftW + 1)'(ct_core_rd_data.shift) >= (ShiftW + 1)'(Lanes);
  assign entry_bad = ct_core_rd_perr || (ct_core_rd_data.column >= hdr_q.cols) || shift_bad;

  always_comb begin
    push_entry            = '0;
    push_entry.op         = fetch_op_q;
    push_entry.op.column  = ct_core_rd_data.column;
    push_entry.op.shift   = ct_core_rd_data.shift;
    push_entry.op.void_op = entry_bad || void_run_q;
    push_entry.perr       = entry_bad && !void_run_q;
  end

  always_comb begin
    logic [QueueCountW-1:0] kept;
    queue_d = queue_q;
    kept    = queue_count_q - QueueCountW'(op_issue);
    if (op_issue) begin
      for (int unsigned slot = 0; slot < QueueSlots - 1; slot++) begin
        queue_d[slot] = queue_q[slot+1];
      end
    end
    if (push) begin
      for (int unsigned slot = 0; slot < QueueSlots; slot++) begin
        if (kept == QueueCountW'(slot)) begin
          queue_d[slot] = push_entry;
        end
      end
    end
    queue_count_d = (state_d == SchedRun) ? kept + QueueCountW'(push) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      void_run_q    <= 1'b0;
    end else begin
      queue_count_q <= queue_count_d;
      if (tok_accept) begin
        void_run_q <= 1'b0;
      end else if (push) begin
        void_run_q <= push_entry.op.void_op && !push_entry.op.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_issue || push) begin
      queue_q <= queue_d;
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // A row that repeats a column leaves several reads of it outstanding, so
  // each column counts its reads and stays busy until the last one retires.
  // A read of another layer visit waits for zero, so a count never exceeds a
  // row degree. Retires come in issue order and nothing issues after a void
  // operation, so a void retire finds every count at zero and is ignored.
  localparam int unsigned SbCountW = $clog2(MaxDeg + 1);
  localparam logic [SbCountW-1:0] SbCountOne = 1;

  logic [MaxCols-1:0][SbCountW-1:0] sb_count_q;
  logic [MaxCols-1:0][SbCountW-1:0] sb_count_d;
  logic [MaxCols-1:0]               sb_busy_q;
  logic [MaxCols-1:0]               sb_single_q;
  logic [MaxCols-1:0]               sb_own_q;
  logic [MaxCols-1:0]               sb_own_d;
  logic [MaxCols-1:0]               sb_set;
  logic [MaxCols-1:0]               sb_clear;

  // The own bits mark columns read by the layer now issuing, so a row that
  // repeats a column never waits on itself. A flush empties the scoreboard.
  always_comb begin
    for (int unsigned column = 0; column < MaxCols; column++) begin
      sb_set[column] = op_issue && !head.op.void_op && (head.op.column == ColW'(column));
      sb_clear[column] = cnu_sched_retire_valid && (cnu_sched_retire_column == ColW'(column)) &&
          sb_busy_q[column];
      sb_count_d[column] = flush_now ? '0 :
          sb_count_q[column] + SbCountW'(sb_set[column]) - SbCountW'(sb_clear[column]);
    end
    if (flush_now) begin
      sb_own_d = '0;
    end else if (op_issue && head.op.first) begin
      sb_own_d = sb_set;
    end else begin
      sb_own_d = sb_own_q | sb_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_count_q  <= '0;
      sb_busy_q   <= '0;
      sb_single_q <= '0;
      sb_own_q    <= '0;
    end else begin
      sb_count_q <= sb_count_d;
      sb_own_q   <= sb_own_d;
      for (int unsigned column = 0; column < MaxCols; column++) begin
        sb_busy_q[column]   <= sb_count_d[column] != '0;
        sb_single_q[column] <= sb_count_d[column] == SbCountOne;
      end
    end
  end

  // ===========================================================================
  // Credits and layer order
  // ===========================================================================

  logic [CreditW-1:0] inflight_q;
  logic [  OpenW-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      open_q     <= '0;
    end else if (flush_now) begin
      inflight_q <= '0;
      open_q     <= '0;
    end else begin
      inflight_q <= inflight_q + CreditW'(op_issue) - CreditW'(cnu_sched_pop);
      open_q <= open_q + OpenW'(op_issue && head.op.first) - OpenW'(cnu_sched_layer_popped);
    end
  end

  // ===========================================================================
  // Issue decision
  // ===========================================================================

  // The decision for the next cycle is made from flops only. The candidate is
  // the entry that will be at the head, and the bits it looks up are bypassed
  // with this cycle's issue and retire.
  logic [ ColW-1:0] cand_column;
  logic             cand_first;
  logic             cand_void;
  logic             cand_present;
  logic             cand_same_column;
  logic             cand_retired;
  logic             cand_busy;
  logic             cand_own;
  logic             cand_hazard;
  logic [CreditW:0] inflight_next;
  logic [  OpenW:0] open_next;
  logic             credit_ok;
  logic             order_ok;
  logic             halt_q;
  logic             halt_next;
  logic             run_next;
  logic             issue_ready_d;
  logic             stall_d;
  logic             stall_q;

  assign cand_column = issue_ready_q ? queue_q[1].op.column : queue_q[0].op.column;
  assign cand_first = issue_ready_q ? queue_q[1].op.first : queue_q[0].op.first;
  assign cand_void = issue_ready_q ? queue_q[1].op.void_op : queue_q[0].op.void_op;
  assign cand_present = issue_ready_q ? (queue_count_q > QueueOne) : (queue_count_q != '0);

  assign cand_same_column = issue_ready_q && !head.op.void_op && (head.op.column == cand_column);
  assign cand_retired = cnu_sched_retire_valid && (cnu_sched_retire_column == cand_column) &&
      column_bit(
      sb_single_q, cand_column
  );
  assign cand_busy = (column_bit(sb_busy_q, cand_column) && !cand_retired) || cand_same_column;
  assign cand_own = (!(issue_ready_q && head.op.first) && column_bit(
      sb_own_q, cand_column
  )) || cand_same_column;
  assign cand_hazard = !cand_void && cand_busy && (cand_first || !cand_own);

  assign inflight_next = (CreditW + 1)'(inflight_q) + (CreditW + 1)'(issue_ready_q) -
      (CreditW + 1)'(cnu_sched_pop);
  assign credit_ok = inflight_next < (CreditW + 1)'(QFifoDepth);

  assign open_next = (OpenW + 1)'(open_q) + (OpenW + 1)'(issue_ready_q && head.op.first) -
      (OpenW + 1)'(cnu_sched_layer_popped);
  assign order_ok = !cand_first || (open_next < (OpenW + 1)'(OpenLimit));

  // Nothing issues past a void layer, whose verdict will stop the job
  assign halt_next = halt_q || (issue_ready_q && head.op.void_op && head.op.last);
  assign run_next = (state_q == SchedRun) && !stop_now && !halt_next && cand_present &&
      credit_ok && order_ok;
  assign issue_ready_d = run_next && !cand_hazard;
  assign stall_d = run_next && cand_hazard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ready_q <= 1'b0;
      stall_q       <= 1'b0;
      halt_q        <= 1'b0;
    end else begin
      issue_ready_q <= issue_ready_d;
      stall_q       <= stall_d;
      if (tok_accept) begin
        halt_q <= 1'b0;
      end else if (op_issue && head.op.void_op && head.op.last) begin
        halt_q <= 1'b1;
      end
    end
  end

  assign sched_cnu_op_valid_s0 = op_issue;
  assign sched_cnu_op_s0       = head.op;
  assign sched_term_perr_valid = op_issue && head.perr;
  assign sched_core_stall      = stall_q;

  logic unused_inputs;
  assign unused_inputs = ^{term_verdict.seq, hdr_q.valid};

endmodule
