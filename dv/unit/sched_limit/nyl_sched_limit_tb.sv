// =============================================================================
// nyl_sched_limit_tb.sv
// Scheduler walk at the 255-iteration limit
// =============================================================================

// One job with limit 255 runs past its last iteration, as a job does until its
// verdict arrives. The operation stream must keep the walk order, and the
// iteration field must count from 1 and hold at 255 instead of wrapping.
module nyl_sched_limit_tb;

  import nyl_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int Rows = 4;
  localparam int Degree = 4;
  localparam int Limit = 255;
  localparam int VisitsPast = 3;
  localparam longint PopDelay = 4;
  localparam longint RetireDelay = 8;
  localparam longint Watchdog = 200_000;
  localparam int MaxErrors = 10;

  `include "nyl_sched_tb_base.svh"

  always @(posedge clk) begin
    if (cycle > Watchdog) $fatal(1, "watchdog: no completion after %0d cycles", Watchdog);
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  `include "nyl_sched_tb_dut.svh"

  // ===========================================================================
  // Code table, one cycle read latency
  // ===========================================================================

  // Column equals the entry, so no two layers share a column
  always_ff @(posedge clk) begin
    if (core_ct_rd_en) begin
      ct_core_rd_data.column <= ColW'(core_ct_rd_addr.entry);
      ct_core_rd_data.shift  <= '0;
    end
  end

  assign ct_core_rd_perr = 1'b0;

  // ===========================================================================
  // Check node timing stand-in
  // ===========================================================================

  // Every operation pops PopDelay cycles after issue and retires its column
  // RetireDelay cycles after issue, in issue order
  typedef struct {
    longint  cycle;
    nyl_op_t op;
  } issued_t;

  issued_t pop_queue    [$];
  issued_t retire_queue [$];

  always_comb begin
    cnu_sched_pop           = pop_queue.size() != 0 && pop_queue[0].cycle + PopDelay <= cycle;
    cnu_sched_layer_popped  = cnu_sched_pop && pop_queue[0].op.last;
    cnu_sched_retire_valid  = retire_queue.size() != 0 &&
        retire_queue[0].cycle + RetireDelay <= cycle;
    cnu_sched_retire_column = cnu_sched_retire_valid ? retire_queue[0].op.column : '0;
    cnu_sched_quiet         = pop_queue.size() == 0 && retire_queue.size() == 0;
  end

  // Outputs are sampled at the falling edge and the queues move just after the
  // rising edge that took them
  initial begin
    forever begin
      logic pop_taken;
      logic retire_taken;
      logic flush_taken;
      @(negedge clk);
      pop_taken    = cnu_sched_pop;
      retire_taken = cnu_sched_retire_valid;
      flush_taken  = sched_cnu_flush;
      if (rst_n && sched_cnu_op_valid_s0) begin
        pop_queue.push_back('{cycle: cycle, op: sched_cnu_op_s0});
        retire_queue.push_back('{cycle: cycle, op: sched_cnu_op_s0});
      end
      @(posedge clk);
      #1;
      if (pop_taken) void'(pop_queue.pop_front());
      if (retire_taken) void'(retire_queue.pop_front());
      if (flush_taken) begin
        pop_queue.delete();
        retire_queue.delete();
      end
    end
  end

  // ===========================================================================
  // Walk check
  // ===========================================================================

  int visit;
  int position;
  int layer;
  int ops_seen;

  initial begin
    forever begin
      /* verilator lint_off UNUSEDSIGNAL */
      nyl_op_t op;
      /* verilator lint_on UNUSEDSIGNAL */
      int      expected;
      @(negedge clk);
      if (!rst_n || !sched_cnu_op_valid_s0) continue;
      op       = sched_cnu_op_s0;
      expected = (visit + 1 > Limit) ? Limit : visit + 1;
      if (int'(op.iteration) != expected) begin
        fail($sformatf("visit %0d layer %0d: iteration %0d, expected %0d", visit + 1, layer,
                       op.iteration, expected));
      end
      if (int'(op.layer) != layer || int'(op.position) != position) begin
        fail($sformatf("visit %0d: layer %0d position %0d, expected %0d %0d", visit + 1,
                       op.layer, op.position, layer, position));
      end
      if (op.fresh != (visit == 0) || op.final_layer != (layer == Rows - 1)) begin
        fail($sformatf("visit %0d layer %0d: fresh %0b final %0b", visit + 1, layer, op.fresh,
                       op.final_layer));
      end
      ops_seen++;
      if (position == Degree - 1) begin
        position = 0;
        if (layer == Rows - 1) begin
          layer = 0;
          visit++;
        end else begin
          layer++;
        end
      end else begin
        position++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    errors                = 0;
    visit                 = 0;
    position              = 0;
    layer                 = 0;
    ops_seen              = 0;
    rst_n                 = 1'b0;
    ingest_core_tok_valid = 1'b0;
    ingest_core_tok       = '0;
    out_core_tok_ready    = 1'b0;
    jobq_abort            = '0;
    term_verdict_valid    = 1'b0;
    term_verdict          = '0;
    term_sched_iterations = '0;
    term_sched_unsat      = '0;
    term_sched_mem        = MemNone;
    for (int code = 0; code < NumCodes; code++) begin
      jobq_code_hdr[code]       = '0;
      jobq_code_hdr[code].valid = 1'b1;
      jobq_code_hdr[code].rows  = RowW'(Rows);
      jobq_code_hdr[code].cols  = ColW'(Rows * Degree + Rows);
      for (int row = 0; row < Rows; row++) jobq_code_hdr[code].degree[row] = DegW'(Degree);
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // One job of limit 255 on code 0
    ingest_core_tok                     = '0;
    ingest_core_tok.job.slot            = 4'd3;
    ingest_core_tok.job.desc.tag        = 8'd77;
    ingest_core_tok.job.desc.limit      = IterW'(Limit);
    ingest_core_tok.job.desc.planes     = 2'd1;
    ingest_core_tok.loaded              = 1'b1;
    ingest_core_tok.status              = StSuccess;
    wait (core_ingest_tok_ready);
    @(posedge clk);
    #1;
    ingest_core_tok_valid = 1'b1;
    @(posedge clk);
    #1;
    ingest_core_tok_valid = 1'b0;

    // Let the walk run past the last iteration, then give the limit verdict
    wait (visit >= Limit + VisitsPast);
    @(posedge clk);
    #1;
    term_verdict_valid    = 1'b1;
    term_verdict.stop     = StopLimit;
    term_sched_iterations = IterW'(Limit);
    term_sched_unsat      = UnsatW'(5);
    @(posedge clk);
    #1;
    term_verdict_valid = 1'b0;
    term_verdict       = '0;

    // Hand-over
    wait (core_out_tok_valid);
    @(negedge clk);
    if (core_out_tok.status != StLimit || int'(core_out_tok.iterations) != Limit ||
        core_out_tok.job.desc.tag != 8'd77) begin
      fail($sformatf("token status %0d iterations %0d tag %0d", core_out_tok.status,
                     core_out_tok.iterations, core_out_tok.job.desc.tag));
    end
    @(posedge clk);
    #1;
    out_core_tok_ready = 1'b1;
    @(posedge clk);
    #1;
    out_core_tok_ready = 1'b0;
    repeat (3) @(posedge clk);
    if (!core_ingest_tok_ready) fail("scheduler not idle after the hand-over");

    $display("%s nyl_sched_limit_tb visits=%0d ops=%0d errors=%0d",
             (errors == 0) ? "PASS" : "FAIL", visit, ops_seen, errors);
    if (errors != 0) $fatal(1, "nyl_sched_limit_tb: FAILED");
    $finish;
  end

  logic unused_outputs;
  assign unused_outputs = ^{sched_cnu_job, sched_term_start, sched_term_token, sched_term_rows,
                            sched_term_perr_valid, sched_term_abort, sched_core_bank,
                            sched_core_busy, sched_core_stall, core_out_tok, core_ct_rd_addr};

endmodule
