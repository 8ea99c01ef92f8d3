// =============================================================================
// nyl_tb_tests_meet2.svh
// Aborts that meet a posterior parity error in output
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// One cycle of m_axis_tready while the test drives it
task automatic pulse_ready(nyl_env env);
  env.sink.vif.tready <= 1'b1;
  @(posedge env.ctrl.clk);
  env.sink.vif.tready <= 1'b0;
endtask

// The first job streams up to its TLAST beat, which the sink holds, while the
// second job, clean on arrival, waits for nyl_out with its bank loaded. One
// lane of the given column is then flipped in both banks. The first job has
// read its bank out by then, so only the second job can meet the flip, and
// nyl_out reads the column only after the first job's TLAST beat is taken.
task automatic hold_behind(nyl_env env, nyl_job first, nyl_job second, int column);
  nyl_fault_t faults[$];
  int bit_index;
  env.board.stop();
  sink_manual(env);
  env.submit(first);
  env.send(first);
  env.submit(second);
  env.send(second);

  // Every beat of the first frame is taken but its TLAST beat
  forever begin
    do @(posedge env.ctrl.clk);
    while (!(env.sink.shown_valid && env.sink.shown_tid == first.cfg.tag));
    if (env.sink.shown_last) break;
    pulse_ready(env);
    env.wait_cycles(2);
  end

  // Second token waiting at the output
  while (env.probe.core_take[second.cfg.tag] < longint'(second.submit_cycle))
    @(posedge env.ctrl.clk);
  env.wait_cycles(10);
  if (env.probe.out_take[second.cfg.tag] >= longint'(second.submit_cycle))
    fail($sformatf("tag %0d taken by the output before the flips", second.cfg.tag));

  bit_index = lane_bit(env);
  faults.push_back(fault_at(FaultBank0, column, bit_index));
  faults.push_back(fault_at(FaultBank1, column, bit_index));
  apply_faults(env, faults);
  env.wait_cycles(3);
endtask

// Release the sink and the poller, and judge the round
task automatic release_round(nyl_env env, string where);
  env.sink.manual = 1'b0;
  env.board.polling = 1'b1;
  env.wait_idle(where);
  env.check_errors(where);
  env.check_queue_status(0, 0, where);
endtask

// A few jobs of the loaded code decode afterwards
task automatic narrow_jobs(nyl_env env, string where);
  nyl_job jobs[$];
  for (int index = 0; index < 4; index++) jobs.push_back(narrow_job(env, 0, index, where));
  env.run_jobs(jobs);
  env.wait_idle(where);
endtask

// =============================================================================
// parity_close_abort
// =============================================================================

// The second job shows beat 0 and its beat 1, which fails parity, waits at
// the head of the output buffer behind the held beat 0. nyl_out takes the
// close beat in the cycle the sink takes beat 0, lead cycles after the access
// cycle of an ABORT. An abort before that cycle wins: the frame closes after
// beat 0 and the job completes ABORTED with memory 0. From that cycle the
// abort is too late: the job completes PARITY_ERROR with memory 1, and
// LATE_ABORT is set when the record is pushed, not before. Both frames carry
// beat 0 and a close beat.
task automatic close_round(nyl_env env, int lead, ref int late, ref int early);
  nyl_job first;
  nyl_job job;
  nyl_boundary_watch watch;
  string where;
  bit too_late;
  where = $sformatf("parity close beat taken %0d cycles after the abort", lead);
  too_late = lead <= 0;
  first = narrow_job(env, 0, 1, "ahead of the parity close");
  job = narrow_job(env, 0, 0, where);
  job.early_beats = 1;
  job.early_slack = 0;
  if (too_late) begin
    job.expect_kind = ExpectParity;
    job.memory = MemPosterior;
  end else begin
    job.expect_kind = ExpectAborted;
  end

  hold_behind(env, first, job, 1);
  pulse_ready(env);
  wait_beat_shown(env, job.cfg.tag, 1'b0);
  env.wait_cycles(3);
  watch = start_watch(env, job.cfg.tag);

  // The access cycle is the third edge from here
  fork
    env.abort(job.cfg.tag);
    begin
      repeat (lead + 2) @(posedge env.ctrl.clk);
      pulse_ready(env);
    end
  join
  job.abort_cycle = longint'(env.abort_cycle);
  env.wait_cycles(6);

  // Alignment, and the close beat held by the sink
  if (watch.abort_cycle < 0 || watch.beat_taken < 0)
    fail($sformatf("%s: abort access %0d, beat 0 taken %0d", where, watch.abort_cycle,
                   watch.beat_taken));
  else if (watch.beat_taken - watch.abort_cycle != lead)
    fail($sformatf("%s: alignment not reached, beat 0 taken in cycle %0d, access cycle %0d",
                   where, watch.beat_taken, watch.abort_cycle));
  if (watch.last_shown != watch.beat_taken + 1 || !watch.last_closing)
    fail($sformatf("%s: close beat first shown in cycle %0d (closing %0d), expected %0d", where,
                   watch.last_shown, watch.last_closing, watch.beat_taken + 1));
  if (watch.last_taken >= 0) fail($sformatf("%s: close beat taken while held", where));
  same_numbering(env, watch, where, 1'b0);

  // No sticky bit before the record is pushed
  if (watch.pushed >= 0) fail($sformatf("%s: record pushed before the close beat", where));
  expect_err_status(env, '0, {where, ", close beat held"});
  if (too_late) begin
    env.expect_err[ErrLateAbort] = 1'b1;
    late++;
  end else begin
    early++;
  end

  // The record follows the close beat
  env.sink.manual = 1'b0;
  while (watch.pushed < 0) @(posedge env.ctrl.clk);
  env.wait_cycles(4);
  if (too_late && (watch.irq_high < 0 || watch.irq_high <= watch.pushed))
    fail($sformatf("%s: irq high in cycle %0d, record pushed in %0d", where, watch.irq_high,
                   watch.pushed));
  if (!too_late && watch.irq_high >= 0)
    fail($sformatf("%s: irq high in cycle %0d with no error", where, watch.irq_high));
  watch.running = 1'b0;
  release_round(env, where);
endtask

task automatic test_parity_close_abort(nyl_env env);
  int late;
  int early;
  env.load_code(0, narrow_code(env, 5, 3, "three information columns"));
  full_rate(env);
  env.set_irq_enable(2'b10);
  late  = 0;
  early = 0;
  for (int lead = -2; lead <= 2; lead++) close_round(env, lead, late, early);
  note($sformatf("%0d aborts too late, %0d in time", late, early));
  if (late != 3 || early != 2) fail($sformatf("%0d aborts too late, %0d in time", late, early));
  env.set_irq_enable(2'b11);
  narrow_jobs(env, "after the parity close aborts");
endtask

// =============================================================================
// parity_drop_abort
// =============================================================================

// Cycles of one drop round
class nyl_drop_round;
  longint release_cycle = -1;
  longint abort_cycle = -1;
  longint pushed = -1;
endclass

// The second job's column 0 fails parity, so nyl_out drops its frame before
// any beat is shown. The drop follows the take of the first job's TLAST beat
// by a fixed number of cycles. With delay at zero or more an ABORT of the
// second job is started delay edges after the release, else none is made.
task automatic drop_round(nyl_env env, int delay, nyl_job job, output nyl_drop_round round);
  nyl_job first;
  nyl_boundary_watch first_watch;
  nyl_boundary_watch watch;
  round = new();
  first = narrow_job(env, 0, 1, "ahead of the parity drop");
  hold_behind(env, first, job, 0);
  first_watch = start_watch(env, first.cfg.tag);
  watch = start_watch(env, job.cfg.tag);
  @(posedge env.ctrl.clk);
  fork
    pulse_ready(env);
    begin
      if (delay >= 0) begin
        repeat (delay) @(posedge env.ctrl.clk);
        env.abort(job.cfg.tag);
        job.abort_cycle = longint'(env.abort_cycle);
        round.abort_cycle = job.abort_cycle;
      end
    end
  join
  env.wait_cycles(20);
  round.release_cycle = first_watch.last_taken;
  round.pushed = watch.pushed;
  if (delay >= 0) same_numbering(env, watch, "parity drop", 1'b0);
  if (watch.last_shown >= 0 || env.sink.first_shown[job.cfg.tag] >= longint'(job.submit_cycle))
    fail($sformatf("tag %0d: a beat shown for a dropped frame", job.cfg.tag));
  if (round.release_cycle < 0 || round.pushed < 0)
    fail($sformatf("tag %0d: TLAST of the first job taken in %0d, record pushed in %0d",
                   job.cfg.tag, round.release_cycle, round.pushed));
  first_watch.running = 1'b0;
  watch.running = 1'b0;
endtask

// Sixteen records fill the completion queue, the last of them the first job's,
// so the second job's record waits after its frame is dropped. An ABORT of it,
// by tag or of all jobs, sets no error bit, and the record keeps PARITY_ERROR
// with memory 1.
task automatic drop_waiting(nyl_env env, bit all_jobs);
  nyl_job fill[$];
  nyl_job first;
  nyl_job job;
  nyl_boundary_watch watch;
  string where;
  where = all_jobs ? "abort of all jobs, a dropped job's record waiting" :
      "abort of a dropped job's waiting record";
  env.board.stop();
  for (int index = 0; index < CplDepth - 1; index++)
    fill.push_back(narrow_job(env, 0, index % 3, "filling the completion queue"));
  env.run_jobs(fill);
  wait_records(env, CplDepth - 1, 0);

  first = narrow_job(env, 0, 1, "last record of a full queue");
  job = narrow_job(env, 0, 0, where);
  job.expect_kind = ExpectParity;
  job.memory = MemPosterior;
  hold_behind(env, first, job, 0);
  watch = start_watch(env, job.cfg.tag);
  pulse_ready(env);
  env.wait_cycles(40);
  env.check_queue_status(1, CplDepth, {where, ", before"});
  if (watch.pushed >= 0 || env.probe.out_take[job.cfg.tag] < longint'(job.submit_cycle))
    fail($sformatf("%s: output take %0d, push %0d", where, env.probe.out_take[job.cfg.tag],
                   watch.pushed));

  if (all_jobs) env.abort_all();
  else env.abort(job.cfg.tag);
  job.abort_cycle = longint'(env.abort_cycle);
  env.wait_cycles(40);
  env.check_queue_status(1, CplDepth, {where, ", after the abort"});
  expect_err_status(env, '0, {where, ", after the abort"});
  if (watch.last_shown >= 0 || env.sink.first_shown[job.cfg.tag] >= longint'(job.submit_cycle))
    fail($sformatf("%s: a beat shown for a dropped frame", where));
  watch.running = 1'b0;
  release_round(env, where);
endtask

// The drop cycle D is the push cycle less one, found with no abort. An ABORT
// is then aimed from three cycles before D to one after it. An access cycle
// before D wins: ABORTED, memory 0, no frame, no error bit. From D the frame
// is dropped: PARITY_ERROR with memory 1 and no error bit, unless the access
// falls in the push cycle or later, which finds the job DONE (ABORT_MISS).
task automatic test_parity_drop_abort(nyl_env env);
  nyl_drop_round round;
  nyl_job job;
  int latency;
  int call_to_access;
  int hits;
  longint start;
  env.load_code(0, narrow_code(env, 4, 2, "two information columns"));
  full_rate(env);

  // APB write latency, with the poller stopped as in the rounds, and drop latency
  env.board.stop();
  @(posedge env.ctrl.clk);
  start = longint'(cycle);
  env.write(RegIrqEnable, env.irq_enable);
  call_to_access = int'(longint'(env.apb.access_cycle) - start);
  job = narrow_job(env, 0, 0, "parity drop with no abort");
  job.expect_kind = ExpectParity;
  job.memory = MemPosterior;
  drop_round(env, -1, job, round);
  latency = int'(round.pushed - round.release_cycle);
  note($sformatf("call to access %0d, TLAST take to push %0d", call_to_access, latency));
  release_round(env, "parity drop with no abort");

  // Abort swept around the drop cycle
  hits = 0;
  for (int offset = -3; offset <= 1; offset++) begin
    longint drop;
    string where;
    int delay;
    delay = latency + offset - call_to_access;
    if (delay < 0) begin
      fail($sformatf("abort aimed %0d cycles before the release", -delay));
      continue;
    end
    job = narrow_job(env, 0, 0, "parity drop met by an abort");
    drop_round(env, delay, job, round);
    drop = round.release_cycle + latency - 1;
    where = $sformatf("abort %0d cycles after the drop", round.abort_cycle - drop);
    note($sformatf("%s: TLAST take %0d, access %0d, push %0d", where, round.release_cycle,
                   round.abort_cycle, round.pushed));
    if (round.abort_cycle == drop - 1 || round.abort_cycle == drop) hits++;
    if (round.abort_cycle < drop) begin
      job.expect_kind = ExpectAborted;
    end else begin
      job.expect_kind = ExpectParity;
      job.memory = MemPosterior;
      if (round.pushed != drop + 1)
        fail($sformatf("%s: record pushed in %0d, expected %0d", where, round.pushed, drop + 1));
      if (round.abort_cycle >= round.pushed) env.expect_err[ErrAbortMiss] = 1'b1;
    end
    release_round(env, where);
  end
  if (hits != 2) fail($sformatf("%0d aborts fell in the cycle before the drop or in it", hits));

  // A dropped job's record waiting for queue space
  drop_waiting(env, 1'b0);
  drop_waiting(env, 1'b1);
  narrow_jobs(env, "after the parity drop aborts");
endtask
