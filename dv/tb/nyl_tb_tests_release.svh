// =============================================================================
// nyl_tb_tests_release.svh
// Table limits, interrupts, queue limits and reset of APB
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

localparam int LimitRows = 20;
localparam int LimitCols = 152;
localparam int LimitDegree = 40;

// Code at every table limit: 20 block rows, 152 block columns and 40
// nonzeros in each row, 800 in all. Parity column r sits in row r alone with
// shift 0, so the parity part and its inverse are the identity.
function automatic nyl_code limit_code(nyl_env env);
  nyl_code code;
  int degrees[];
  int columns[];
  int shifts[];
  int info;
  int entry;
  info = LimitCols - LimitRows;
  degrees = new[LimitRows];
  columns = new[LimitRows * LimitDegree];
  shifts = new[LimitRows * LimitDegree];
  entry = 0;
  for (int row = 0; row < LimitRows; row++) begin
    int parity_slot;
    int used;
    degrees[row] = LimitDegree;
    parity_slot = int'(env.random.next() % LimitDegree);
    used = 0;
    for (int slot = 0; slot < LimitDegree; slot++) begin
      if (slot == parity_slot) begin
        columns[entry] = info + row;
        shifts[entry]  = 0;
      end else begin
        columns[entry] = (row * (LimitDegree - 1) + used) % info;
        shifts[entry]  = int'(env.random.next() % env.lanes);
        used++;
      end
      entry++;
    end
  end
  code = new();
  if (!code.set_table(env.lanes, LimitRows, LimitCols, degrees, columns, shifts)) begin
    fail($sformatf("limit code rejected by the model: %s", code.error));
    finish_test();
  end
  code.name = "limits";
  code.ainv = new[LimitRows * LimitRows];
  foreach (code.ainv[index]) code.ainv[index] = '0;
  for (int row = 0; row < LimitRows; row++) code.ainv[row*LimitRows+row] = nyl_beat_t'(1);
  return code;
endfunction

// Hard read with an exact number of bit errors
function automatic nyl_job flipped_job(nyl_env env, int slot, int flips, int limit, string label);
  nyl_job job;
  job = env.new_job(slot);
  job.cfg.limit = limit;
  job.label = label;
  env.add_flips(job, flips);
  env.predict(job);
  return job;
endfunction

// Wait for the record of a job to be pushed
task automatic wait_pushed(nyl_env env, nyl_job job);
  while (env.probe.pushed[job.cfg.tag] < longint'(job.submit_cycle)) @(posedge env.ctrl.clk);
endtask

// Pop the head by hand and check it like the poller does
task automatic pop_and_check(nyl_env env);
  bit [31:0] head0;
  bit [31:0] head1;
  longint unsigned seen;
  env.read(RegCplHead0, head0);
  seen = cycle;
  if (!head0[31]) begin
    fail("completion queue empty where a record was expected");
    return;
  end
  env.read(RegCplHead1, head1);
  env.write(RegCplPop, $urandom);
  env.board.check(head0, head1, seen);
endtask

// =============================================================================
// code_limits
// =============================================================================

// The largest code the table holds, in slot 3, beside the main code in slot 0
task automatic test_code_limits(nyl_env env);
  nyl_code limits;
  nyl_code main_code;
  nyl_job jobs[$];
  nyl_job job;
  real rate;
  int decoded;
  main_code = env.code(env.main_code_name());
  limits = limit_code(env);
  env.load_code(0, main_code);
  env.load_code(3, limits);
  rate = (env.lanes == 256) ? 0.0003 : 0.002;

  // Exact errors, random errors, short limits and a crafted CRC failure
  jobs.push_back(flipped_job(env, 3, 0, 20, "limit code, clean"));
  jobs.push_back(flipped_job(env, 3, 1, 20, "limit code, one error"));
  jobs.push_back(flipped_job(env, 3, 4, 20, "limit code, four errors"));
  jobs.push_back(flipped_job(env, 3, 16, 20, "limit code, sixteen errors"));
  for (int index = 0; index < 4; index++)
    jobs.push_back(env.make_job(3, rate, 20, "limit code, noisy"));
  jobs.push_back(env.make_job(3, 4.0 * rate, 1, "limit code, limit 1"));
  jobs.push_back(env.make_job(3, rate, 0, "limit code, limit 0"));
  jobs.push_back(crafted_crc_job(env, 3, 2));

  // Soft input and early decision where built
  if (env.soft_built) begin
    for (int planes = 2; planes <= 3; planes++) begin
      job = env.new_job(3);
      job.cfg.planes = planes;
      job.label = $sformatf("limit code, %0d planes", planes);
      env.add_noise(job, 2.0 * rate);
      env.channel.llr_table(planes, 3.5, job.cfg.llr);
      env.predict(job);
      jobs.push_back(job);
    end
  end
  if (env.ed_built) begin
    job = env.new_job(3);
    job.cfg.ed_enable = 1'b1;
    job.cfg.threshold = '{12, 20, 28, 36};
    job.label = "limit code, early decision";
    env.add_noise(job, rate);
    env.predict(job);
    jobs.push_back(job);
  end

  // The main code between them, so frames of 152 and of the main length alternate
  for (int index = jobs.size(); index > 0; index -= 3)
    jobs.insert(index, env.make_job(0, error_rate(env.main_code_name(), RateMid), 20, "main code"));

  decoded = 0;
  foreach (jobs[index])
  if (jobs[index].code == limits && jobs[index].result.status == DecSuccess &&
      jobs[index].result.iterations > 0)
    decoded++;
  if (decoded == 0) fail("no limit-code job that the model decodes in one or more iterations");
  note($sformatf("%0d jobs, %0d limit-code jobs the model decodes with iterations", jobs.size(),
                 decoded));

  random_pacing(env);
  env.run_jobs(jobs);
  env.wait_idle("limit code");

  // Back to back at full rate
  jobs.delete();
  for (int index = 0; index < 6; index++)
    jobs.push_back(env.make_job((index % 2 == 0) ? 3 : 0,
                                (index % 2 == 0) ? rate : error_rate(env.main_code_name(), RateLow), 20,
                                "full rate"));
  full_rate(env);
  env.run_jobs(jobs);
  env.wait_idle("limit code at full rate");
endtask

// =============================================================================
// irq_causes
// =============================================================================

// IRQ_STATUS against the causes, and irq against every enable
task automatic check_causes(nyl_env env, bit cpl_ready, bit error, string where);
  bit [31:0] status;
  bit [ 1:0] keep;
  env.read(RegIrqStatus, status);
  if (status[1:0] != {error, cpl_ready})
    fail($sformatf("%s: IRQ_STATUS 0x%0h, expected CPL_READY %0d ERROR %0d", where, status,
                   cpl_ready, error));
  keep = env.irq_enable[1:0];
  for (int enables = 0; enables < 4; enables++) begin
    env.set_irq_enable(2'(enables));
    env.expect_read(RegIrqEnable, 32'h3, 32'(enables), {where, ", IRQ_ENABLE"});
    env.wait_cycles(2);
    if (env.ctrl.irq !== |(2'(enables) & {error, cpl_ready}))
      fail($sformatf("%s: irq %b with IRQ_ENABLE %0d, CPL_READY %0d and ERROR %0d", where,
                     env.ctrl.irq, enables, cpl_ready, error));
  end
  env.set_irq_enable(keep);
endtask

// irq must reach a level within a few cycles of the access that changes it
task automatic expect_irq_level(nyl_env env, bit level, string where);
  env.wait_cycles(2);
  if (env.ctrl.irq !== level) fail($sformatf("%s: irq %b, expected %b", where, env.ctrl.irq, level));
endtask

task automatic test_irq_causes(nyl_env env);
  nyl_job jobs[$];
  bit [31:0] data;
  string name;
  name = env.main_code_name();
  env.load_code(0, env.code(name));
  env.board.stop();
  full_rate(env);

  // Nothing waiting
  check_causes(env, 1'b0, 1'b0, "idle");

  // One record waiting
  jobs.push_back(env.make_job(0, error_rate(name, RateLow), 20, "first record"));
  env.set_irq_enable(2'b01);
  env.run_jobs(jobs);
  wait_pushed(env, jobs[0]);
  expect_irq_level(env, 1'b1, "record pushed with CPL_READY enabled");
  check_causes(env, 1'b1, 1'b0, "one record");

  // An error beside it
  env.read_refused(12'h00C);
  check_causes(env, 1'b1, 1'b1, "record and BAD_ACCESS");

  // The pop removes CPL_READY and leaves ERROR
  env.set_irq_enable(2'b01);
  pop_and_check(env);
  expect_irq_level(env, 1'b0, "last record popped with CPL_READY enabled");
  check_causes(env, 1'b0, 1'b1, "BAD_ACCESS alone");

  // Two error bits, cleared one at a time
  env.write_refused(RegCplPop, $urandom, ErrPopEmpty);
  env.set_irq_enable(2'b10);
  env.write(RegErrStatus, 32'h1 << ErrBadAccess);
  env.expect_read(RegErrStatus, '1, 32'h1 << ErrPopEmpty, "one of two bits cleared");
  expect_irq_level(env, 1'b1, "one error bit left with ERROR enabled");
  check_causes(env, 1'b0, 1'b1, "POP_EMPTY alone");
  env.write(RegErrStatus, 32'h1 << ErrPopEmpty);
  env.expect_read(RegErrStatus, '1, '0, "both bits cleared");
  expect_irq_level(env, 1'b0, "errors cleared with ERROR enabled");
  check_causes(env, 1'b0, 1'b0, "errors cleared");
  env.expect_err = '0;

  // A write of zero clears nothing
  env.read_refused(12'h00C);
  env.write(RegErrStatus, 32'h0);
  env.expect_read(RegErrStatus, '1, 32'h1 << ErrBadAccess, "W1C write of zero");
  env.check_errors("W1C write of zero");

  // Enabling a cause that is already set raises irq at once
  jobs.delete();
  for (int index = 0; index < 2; index++)
    jobs.push_back(env.make_job(0, error_rate(name, RateLow), 20, "two records"));
  env.set_irq_enable(2'b00);
  env.run_jobs(jobs);
  wait_pushed(env, jobs[1]);
  expect_irq_level(env, 1'b0, "records waiting with no enable");
  env.set_irq_enable(2'b01);
  expect_irq_level(env, 1'b1, "CPL_READY enabled with records waiting");

  // CPL_READY holds until the last record is popped
  pop_and_check(env);
  expect_irq_level(env, 1'b1, "one of two records popped");
  check_causes(env, 1'b1, 1'b0, "one record left");
  pop_and_check(env);
  expect_irq_level(env, 1'b0, "both records popped");
  check_causes(env, 1'b0, 1'b0, "queue empty again");

  // A refused pop sets ERROR
  env.set_irq_enable(2'b10);
  env.write_refused(RegCplPop, $urandom, ErrPopEmpty);
  expect_irq_level(env, 1'b1, "refused pop with ERROR enabled");
  env.check_errors("refused pop");
  expect_irq_level(env, 1'b0, "POP_EMPTY cleared");

  // IRQ_STATUS is read only
  env.write_refused(RegIrqStatus, 32'h3, ErrBadAccess);
  env.read(RegIrqStatus, data);
  if (data[1:0] != 2'b10) fail($sformatf("IRQ_STATUS 0x%0h after a refused write", data));
  env.check_errors("write to IRQ_STATUS");

  env.set_irq_enable(2'b11);
  env.board.polling = 1'b1;
  good_jobs(env, 2, "after interrupt checks");
endtask

// =============================================================================
// full_queues
// =============================================================================

// Sixteen records waiting and sixteen jobs outstanding, with the output held
// by backpressure, then drained, or aborted with ABORT all
task automatic full_queues_round(nyl_env env, bit abort, ref int hits[8], ref int aborts);
  nyl_job first[$];
  nyl_job second[$];
  nyl_job extra;
  nyl_job head;
  string name;
  string where;
  real rate;
  longint unsigned deadline;
  longint unsigned pushes;
  int frames_sent;
  int info_cols;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  info_cols = env.slot_code[0].info_cols();
  where = abort ? "both queues full, abort all" : "both queues full";

  // Sixteen records waiting
  env.board.stop();
  random_pacing(env);
  for (int index = 0; index < CplDepth; index++)
    first.push_back(env.make_job(0, rate, 20, "completion queue fill"));
  env.run_jobs(first);
  wait_records(env, CplDepth, 0);
  head = first[0];

  // Sixteen more outstanding, the first frame held by the sink part way
  env.sink.stop_at_beat = 1 + int'(env.random.next() % (info_cols - 1));
  for (int index = 0; index < JobDepth; index++)
    second.push_back(env.make_job(0, rate, 20, "job queue fill"));
  frames_sent = abort ? 2 : JobDepth;
  foreach (second[index]) env.submit(second[index]);
  for (int index = 0; index < frames_sent; index++) env.send(second[index]);

  // The pipeline stalls behind the full completion queue
  deadline = cycle + 40 * env.slot_code[0].iteration_length;
  while (!(env.sink.held && env.sink.shown_tid == second[0].cfg.tag) && cycle < deadline)
    @(posedge env.ctrl.clk);
  if (!(env.sink.held && env.sink.shown_tid == second[0].cfg.tag))
    note($sformatf("%s: no beat of tag %0d held at the sink", where, second[0].cfg.tag));
  pushes = env.probe.pushes;
  env.wait_cycles(4 * env.slot_code[0].iteration_length);
  if (env.probe.pushes != pushes) fail($sformatf("%s: a record was pushed into a full queue", where));
  env.check_queue_status(JobDepth, CplDepth, where);
  env.expect_read(RegCplHead0, 32'h8000_00FF, {1'b1, 23'b0, 8'(head.cfg.tag)}, {where, ", head"});
  extra = env.make_job(0, rate, 20, "refused when both queues are full");
  env.submit_refused(extra, env.alloc_tag(), ErrSubmitFull);
  env.check_errors(where);
  check_causes(env, 1'b1, 1'b0, where);

  // Drain, or abort every job in the state it has reached
  if (abort) abort_window(env, null, 1'b1, hits, aborts);
  env.wait_cycles(int'(env.random.next() % 40));
  env.sink.stop_at_beat = -1;
  env.board.polling = 1'b1;
  for (int index = frames_sent; index < JobDepth && !abort; index++) env.send(second[index]);
  env.wait_idle(where);
  env.check_errors(where);
  env.check_queue_status(0, 0, {where, ", drained"});
endtask

task automatic test_full_queues(nyl_env env);
  nyl_job jobs[$];
  int hits[8];
  int aborts;
  int fenced_tags[$];
  string name;
  name = env.main_code_name();
  env.load_code(0, env.code(name));

  full_queues_round(env, 1'b0, hits, aborts);
  full_queues_round(env, 1'b1, hits, aborts);
  note($sformatf("%0d jobs aborted, certain states: queued %0d, shown %0d, done %0d", aborts,
                 hits[JobQueued], hits[JobShown], hits[JobDone]));
  if (hits[JobQueued] == 0) fail("abort all found no job certainly QUEUED");

  // The tags fenced by the abort: a resubmit is refused, half are released
  // and the frames of the other half are discarded
  foreach (env.fenced[tag]) if (env.fenced[tag]) fenced_tags.push_back(tag);
  if (fenced_tags.size() == 0) begin
    fail("abort all fenced no tag");
    return;
  end
  env.submit_refused(env.make_job(0, error_rate(name, RateLow), 20, "fenced"), fenced_tags[0],
                     ErrSubmitFenced);
  env.check_errors("resubmit of a fenced tag");
  foreach (fenced_tags[index]) begin
    nyl_job stale;
    if (index % 2 == 0) begin
      env.release_tag(fenced_tags[index]);
      continue;
    end
    stale = env.make_job(0, error_rate(name, RateLow), 20, "stale");
    env.source.push(env.frame_of(stale, fenced_tags[index]));
    env.expect_err[ErrUnknownFrame] = 1'b1;
  end
  env.wait_frames_sent();
  env.wait_cycles(20);
  env.check_errors("fences cleared");
  foreach (fenced_tags[index]) begin
    env.fenced[fenced_tags[index]] = 1'b0;
    if (index < JobDepth)
      jobs.push_back(env.make_job(0, error_rate(name, RateLow), 20, "on a tag fenced before"));
  end
  foreach (jobs[index]) begin
    env.submit(jobs[index], fenced_tags[index]);
    env.send(jobs[index]);
  end
  env.wait_idle("tags fenced before");
endtask

// =============================================================================
// submit_rules
// =============================================================================

// Access cycle of each SUBMIT and push cycle of one tag. Both are sampled at
// the falling edge, where the values of the cycle are settled, so the order
// of processes at the rising edge cannot shift one against the other.
class nyl_race_watch;
  int tag;
  longint push_cycle = -1;
  longint access_cycles[$];
  bit running;
endclass

task automatic race_watch(nyl_env env, nyl_race_watch watch);
  longint count;
  bit open;
  count = 0;
  open = 1'b0;
  watch.running = 1'b1;
  while (watch.running) begin
    bit first;
    @(negedge env.ctrl.clk);
    count++;
    first = env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 && !open;
    if (first && env.apb.vif.pwrite === 1'b1 && env.apb.vif.paddr == RegSubmit)
      watch.access_cycles.push_back(count);
    if (env.probe.vif.cpl_push === 1'b1 && int'(env.probe.vif.cpl_push_tag) == watch.tag &&
        watch.push_cycle < 0)
      watch.push_cycle = count;
    open = env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 &&
        env.apb.vif.pready !== 1'b1;
  end
endtask

task automatic test_submit_rules(nyl_env env);
  nyl_job slow;
  nyl_job queued;
  nyl_job fenced_job;
  nyl_job job;
  nyl_job again;
  string name;
  real rate;
  bit [31:0] data;
  bit [31:0] staged[4];
  bit slverr;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  random_pacing(env);

  // A fenced tag that is not outstanding
  fenced_job = env.make_job(0, rate, 20, "fenced");
  fenced_job.expect_kind = ExpectAborted;
  env.submit(fenced_job);
  env.abort(fenced_job.cfg.tag);
  env.fenced[fenced_job.cfg.tag] = 1'b1;
  env.wait_idle("fenced tag");

  // A fenced tag still outstanding behind a job that runs to its limit
  slow = limit_job(env, 0, 3.0 * error_rate(name, RateHigh), 100, "slow");
  queued = env.make_job(0, rate, 20, "aborted while queued behind a slow job");
  queued.expect_kind = ExpectAborted;
  env.submit(slow);
  env.send(slow);
  env.submit(queued);
  env.abort(queued.cfg.tag);
  env.fenced[queued.cfg.tag] = 1'b1;

  // The first condition in table order names the sticky bit
  job = env.make_job(0, rate, 20, "refused");
  env.submit_refused(job, queued.cfg.tag, ErrSubmitTag);
  env.check_errors("outstanding and fenced");
  job.cfg.code_slot = 2;
  env.submit_refused(job, queued.cfg.tag, ErrSubmitTag);
  env.check_errors("outstanding, fenced and invalid slot");
  job.cfg.code_slot = 0;
  job.cfg.planes = 0;
  env.submit_refused(job, slow.cfg.tag, ErrSubmitTag);
  env.check_errors("outstanding with zero planes");
  job.cfg.code_slot = 1;
  env.submit_refused(job, fenced_job.cfg.tag, ErrSubmitCode);
  env.check_errors("fenced, invalid slot and zero planes");
  job.cfg.code_slot = 0;
  env.submit_refused(job, fenced_job.cfg.tag, ErrSubmitFeature);
  env.check_errors("fenced with zero planes");
  if (!env.ed_built) begin
    job.cfg.planes = 1;
    job.cfg.ed_enable = 1'b1;
    env.submit_refused(job, fenced_job.cfg.tag, ErrSubmitFeature);
    env.check_errors("fenced with early decision not built");
    job.cfg.ed_enable = 1'b0;
  end
  if (!env.soft_built) begin
    job.cfg.planes = 2 + int'(env.random.next() % 2);
    env.submit_refused(job, fenced_job.cfg.tag, ErrSubmitFeature);
    env.check_errors("fenced with soft input not built");
  end
  job.cfg.planes = 1;
  env.submit_refused(job, fenced_job.cfg.tag, ErrSubmitFenced);
  env.check_errors("fenced");

  // Released while its aborted job is still outstanding
  env.check_queue_status(2, 0, "slow job and aborted job outstanding");
  env.release_tag(queued.cfg.tag);
  env.release_tag(fenced_job.cfg.tag);
  env.wait_idle("slow job");
  again = env.make_job(0, rate, 20, "tag released while outstanding");
  env.submit(again, queued.cfg.tag);
  env.send(again);
  job = env.make_job(0, rate, 20, "tag released");
  env.submit(job, fenced_job.cfg.tag);
  env.send(job);
  env.wait_idle("released tags");

  // The staged fields keep their values after a submit
  staged = env.staged;
  for (int index = 0; index < 4; index++)
    env.expect_read(RegJobCfg + 12'(4 * index), (index == 0) ? 32'h000F_FFFF :
                    (index == 3) ? 32'h7F7F_7F7F : '1, staged[index], "staged field after submit");

  // Reads of WO and WA registers return zero and do nothing
  env.board.stop();
  job = env.make_job(0, rate, 20, "record held during reads");
  env.submit(job);
  env.send(job);
  wait_pushed(env, job);
  begin
    bit [11:0] registers[6];
    registers = '{RegSubmit, RegAbort, RegTagRelease, RegCplPop, RegCtData, RegPerfCtrl};
    foreach (registers[entry]) begin
      env.apb.read(registers[entry], data, slverr);
      if (slverr || data != 0)
        fail($sformatf("read of 0x%03h returned 0x%08h with error %0d", registers[entry], data,
                       slverr));
    end
  end
  env.check_queue_status(0, 1, "reads of action registers");
  env.read(RegPerfJobs, data);
  if (data == 0) fail("PERF_JOBS zero after completions");
  env.write(RegPerfCtrl, 32'hFFFF_FFFE);
  env.expect_read(RegPerfJobs, '1, data, "PERF_JOBS after a PERF_CTRL write with bit 0 clear");
  env.write(RegPerfCtrl, 32'h1);
  for (int index = 0; index < 7; index++)
    env.expect_read(RegPerfBusy + 12'(4 * index), '1, '0, "counter after a clear");
  env.board.polling = 1'b1;
  env.wait_idle("reads of action registers");

  // A submit of a tag in the cycles its job completes: refused before the
  // push, accepted from the cycle of the push on
  full_rate(env);
  for (int round = 0; round < 6; round++) submit_race(env, round);
endtask

// Submits of a tag back to back while its job completes, with a start delay
// of the round number, so the accesses meet the push at several phases
task automatic submit_race(nyl_env env, int round);
  nyl_job job;
  nyl_job again;
  nyl_race_watch watch;
  real rate;
  bit slverr;
  int refused;
  rate = error_rate(env.main_code_name(), RateLow);
  env.board.stop();
  job = env.make_job(0, rate, 20, "completing");
  env.submit(job);
  again = env.make_job(0, rate, 20, "submitted as its tag completes");
  again.cfg.tag = job.cfg.tag;
  env.stage(again);
  watch = new();
  watch.tag = job.cfg.tag;
  fork
    race_watch(env, watch);
  join_none
  env.send(job);
  env.wait_cycles(round);
  refused = 0;
  do begin
    env.apb.write(RegSubmit, {24'($urandom), 8'(job.cfg.tag)}, slverr);
    if (slverr) refused++;
  end while (slverr && cycle < job.submit_cycle + 200_000);
  env.wait_cycles(2);
  watch.running = 1'b0;
  if (slverr) fail("submit of a completed tag refused");
  again.submit_cycle = cycle;
  env.board.expect_job(again);
  if (watch.push_cycle < 0 || watch.access_cycles.size() != refused + 1) begin
    fail($sformatf("race watch saw push %0d and %0d submits, %0d expected", watch.push_cycle,
                   watch.access_cycles.size(), refused + 1));
  end else begin
    longint accepted_at;
    accepted_at = watch.access_cycles[$];
    if (accepted_at < watch.push_cycle)
      fail($sformatf("submit accepted %0d cycles before its tag completed",
                     watch.push_cycle - accepted_at));
    if (refused != 0 && watch.access_cycles[refused-1] >= watch.push_cycle)
      fail($sformatf("submit refused %0d cycles after its tag completed",
                     watch.access_cycles[refused-1] - watch.push_cycle));
    $display("COVER submit_race refused %0d, accepted %0d cycles after the push", refused,
             accepted_at - watch.push_cycle);
  end
  if (refused == 0) fail("no submit found the tag outstanding");
  env.expect_err[ErrSubmitTag] = 1'b1;
  env.send(again);
  env.board.polling = 1'b1;
  env.wait_idle("submit racing a completion");
  env.check_errors("submit racing a completion");
endtask

// =============================================================================
// bad_table
// =============================================================================

// The repeated column comes last, because a checker of the macro-mapped
// banks stops the run on it
typedef enum int {
  BadColumn,
  BadShift,
  BadAddress,
  BadUnwritten,
  BadRepeat
} nyl_bad_table_e;

// A slot loaded with a few entries skipped, so they hold whatever the table
// memory held before. Slot 2 is not written before in the test.
task automatic load_with_gaps(nyl_env env, int slot, nyl_code code, int gaps);
  bit skip[int];
  for (int gap = 0; gap < gaps; gap++) skip[int'(env.random.next() % code.num_edges())] = 1'b1;
  env.write(reg_code_cfg(slot), env.header_word(code, 1'b0));
  for (int word = 0; word < 4; word++) env.write(reg_code_deg(slot, word), env.degree_word(code, word));
  env.write(RegCtAddr, {14'b0, 2'(slot), 16'b0});
  for (int index = 0; index < code.num_edges(); index++) begin
    if (skip.exists(index)) env.write(RegCtAddr, {14'b0, 2'(slot), 6'b0, 10'(index + 1)});
    else env.write(RegCtData, {16'b0, 8'(code.edge_shift[index]), 8'(code.edge_column[index])});
  end
  env.write(reg_code_cfg(slot), env.header_word(code, 1'b1));
  env.slot_code[slot] = code;
  note($sformatf("code %s loaded into slot %0d with %0d entries skipped", code.name, slot,
                 skip.size()));
endtask

// Copy of a code with one firmware rule broken in a few entries
function automatic nyl_code bad_code(nyl_env env, nyl_code good, nyl_bad_table_e kind);
  nyl_code code;
  code = new();
  code.name = $sformatf("%s with %s", good.name, kind.name());
  code.z = good.z;
  code.rows = good.rows;
  code.cols = good.cols;
  code.iteration_length = good.iteration_length;
  code.degrees = good.degrees;
  code.edge_column = good.edge_column;
  code.edge_shift = good.edge_shift;
  for (int hit = 0; hit < 3; hit++) begin
    int layer;
    int first;
    int entry;
    layer = int'(env.random.next() % good.rows);
    first = 0;
    for (int row = 0; row < layer; row++) first += good.degrees[row];
    entry = first + 1 + int'(env.random.next() % (good.degrees[layer] - 1));
    case (kind)
      BadRepeat: code.edge_column[entry] = code.edge_column[first];
      BadColumn: code.edge_column[entry] = good.cols + int'(env.random.next() % (MaxCols - good.cols));
      BadShift:  code.edge_shift[entry] = good.z + int'(env.random.next() % (256 - good.z));
      default:   code.edge_column[entry] = MaxCols + int'(env.random.next() % (256 - MaxCols));
    endcase
  end
  return code;
endfunction

// Completion of a job on a broken table: any decode outcome, exactly once and
// in order, with a frame that agrees with its record
task automatic check_bad_record(nyl_env env, nyl_job job, bit [31:0] head0, bit [31:0] head1,
                                longint unsigned seen, ref int outcomes[8]);
  nyl_out_frame frame;
  int status;
  int memory;
  int iterations;
  int unsat;
  status     = int'(head0[10:8]);
  memory     = int'(head0[14:12]);
  iterations = int'(head0[23:16]);
  unsat      = int'(head1[12:0]);
  outcomes[status]++;
  note($sformatf("broken table, tag %0d: status %0d iterations %0d unsat %0d memory %0d",
                 job.cfg.tag, status, iterations, unsat, memory));
  job.completed = 1'b1;
  job.status = status;
  env.board.done.push_back(job);
  if (status == int'(DecAborted) || status == int'(DecInputError) || status > int'(DecInputError))
    fail($sformatf("broken table, tag %0d: status %0d with no abort and a full frame",
                   job.cfg.tag, status));
  if (status == int'(DecParityError) && (memory < 1 || memory > 6 || iterations != 0 || unsat != 0))
    fail($sformatf("broken table, tag %0d: PARITY_ERROR record with memory %0d", job.cfg.tag,
                   memory));
  if (status != int'(DecParityError) && memory != 0)
    fail($sformatf("broken table, tag %0d: memory %0d with status %0d", job.cfg.tag, memory,
                   status));
  if ((status == int'(DecSuccess) || status == int'(DecCrcFail)) && unsat != 0)
    fail($sformatf("broken table, tag %0d: converged with unsat %0d", job.cfg.tag, unsat));
  if (iterations > job.cfg.limit)
    fail($sformatf("broken table, tag %0d: %0d iterations above limit %0d", job.cfg.tag,
                   iterations, job.cfg.limit));

  env.board.take_frame(job.cfg.tag, status <= int'(DecStall), seen, frame);
  if (status <= int'(DecStall)) begin
    if (frame == null) begin
      fail($sformatf("broken table, tag %0d: no frame for status %0d", job.cfg.tag, status));
      return;
    end
    env.board.check_frame_shape(job, frame);
    if (frame.beats.size() != job.code.info_cols())
      fail($sformatf("broken table, tag %0d: frame of %0d beats", job.cfg.tag,
                     frame.beats.size()));
    if (frame.pass != (status == int'(DecSuccess)))
      fail($sformatf("broken table, tag %0d: pass flag %0d with status %0d", job.cfg.tag,
                     frame.pass, status));
    if (frame.pass && !stream_crc_ok(job.code.z, frame.beats))
      fail($sformatf("broken table, tag %0d: pass flag with a CRC that does not match",
                     job.cfg.tag));
  end else if (frame != null) begin
    if (frame.beats[$] != '0 || frame.pass || frame.beats.size() > job.code.info_cols())
      fail($sformatf("broken table, tag %0d: frame of %0d beats with status %0d", job.cfg.tag,
                     frame.beats.size(), status));
  end
endtask

// Jobs on the broken slot and on a good slot, polled by hand
task automatic run_bad_jobs(nyl_env env, nyl_job jobs[$], bit broken[$], ref int outcomes[8]);
  nyl_job order[$];
  bit kind[$];
  env.board.stop();
  foreach (jobs[index]) begin
    env.submit(jobs[index]);
    env.send(jobs[index]);
    // The scoreboard keeps only the good jobs
    if (broken[index]) void'(env.board.pending.pop_back());
    order.push_back(jobs[index]);
    kind.push_back(broken[index]);
  end
  while (order.size() != 0) begin
    bit [31:0] head0;
    bit [31:0] head1;
    longint unsigned seen;
    nyl_job job;
    env.read(RegCplHead0, head0);
    seen = cycle;
    if (!head0[31]) begin
      env.wait_cycles(8);
      continue;
    end
    env.read(RegCplHead1, head1);
    env.write(RegCplPop, $urandom);
    progress();
    job = order.pop_front();
    if (int'(head0[7:0]) != job.cfg.tag) begin
      fail($sformatf("completion of tag %0d, expected tag %0d (%s)", head0[7:0], job.cfg.tag,
                     job.label));
      if (!kind.pop_front()) void'(env.board.pending.pop_front());
      continue;
    end
    if (kind.pop_front()) check_bad_record(env, job, head0, head1, seen, outcomes);
    else env.board.check(head0, head1, seen);
  end
  env.board.polling = 1'b1;
endtask

task automatic test_bad_table(nyl_env env);
  nyl_code good;
  int outcomes[8];
  good = env.code(env.main_code_name());
  env.load_code(0, good);
  env.load_code(1, good);

  for (nyl_bad_table_e kind = BadColumn; ; kind = kind.next()) begin
    nyl_job jobs[$];
    bit broken[$];
    nyl_code code;
    string name;
    int slot;
    name = kind.name();
    slot = (kind == BadUnwritten) ? 2 : 1;
    if (kind == BadShift && env.lanes == 256) begin
      note("every 8-bit shift is below Z at 256 lanes, so no shift out of range");
    end else begin
      if (kind == BadUnwritten) begin
        code = good;
        load_with_gaps(env, slot, good, 3);
      end else begin
        code = bad_code(env, good, kind);
        env.load_code(slot, code);
      end
      for (int index = 0; index < 8; index++) begin
        nyl_job job;
        // Jobs of the good code, submitted on the broken slot every other time
        job = env.make_job(0, error_rate(env.main_code_name(), (index % 2 == 0) ? RateLow : RateHigh),
                           (index % 4 == 3) ? 3 : 20, {"on a table with ", name});
        if (index % 2 == 0) begin
          job.cfg.code_slot = slot;
          job.code = code;
          job.label = {"broken table ", name};
        end
        jobs.push_back(job);
        broken.push_back(index % 2 == 0);
      end
      random_pacing(env);
      run_bad_jobs(env, jobs, broken, outcomes);
      env.wait_idle({"broken table ", name});
      env.check_errors({"broken table ", name});

      // The slot decodes again once the table is written correctly
      env.load_code(slot, good);
      jobs.delete();
      for (int index = 0; index < 4; index++)
        jobs.push_back(env.make_job((index % 2 == 0) ? 0 : slot,
                                    error_rate(env.main_code_name(), RateMid), 20,
                                    {"after a table with ", name}));
      env.run_jobs(jobs);
      env.wait_idle({"after a table with ", name});
    end
    if (kind == kind.last()) break;
  end
  for (int status = 0; status < 7; status++)
    $display("COVER bad_table_status_%0d %0d", status, outcomes[status]);
endtask

// =============================================================================
// reset_apb
// =============================================================================

// Rising edges since the last rise of rst_n, and the edges that first sample
// psel high and pready high. The bus is read at the falling edge before each
// rising edge, where the values that edge samples are settled.
class nyl_reset_watch;
  longint edges;
  longint psel_edge = -1;
  longint ready_edge = -1;
  bit running;
endclass

task automatic reset_watch(nyl_env env, nyl_reset_watch watch);
  watch.running = 1'b1;
  while (watch.running) begin
    @(negedge env.ctrl.clk);
    if (env.ctrl.rst_n !== 1'b1) begin
      watch.edges = 0;
      continue;
    end
    watch.edges++;
    if (env.apb.vif.psel === 1'b1 && watch.psel_edge < 0) watch.psel_edge = watch.edges;
    if (env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 &&
        env.apb.vif.pready === 1'b1 && watch.ready_edge < 0)
      watch.ready_edge = watch.edges;
  end
endtask

// Reset between clock edges, forgetting what the block forgets
task automatic assert_reset(nyl_env env);
  #0.7;
  env.ctrl.rst_n <= 1'b0;
  #0.1;
  env.forget_state();
endtask

task automatic release_reset(nyl_env env);
  #0.9;
  env.ctrl.rst_n <= 1'b1;
endtask

// A transfer waiting through reset completes with one setup cycle and one
// wait state from the first cycle out of reset, which follows the second
// edge after rst_n rises
function automatic void check_ready_edge(nyl_reset_watch watch, string where);
  longint expected;
  if (watch.psel_edge < 0) begin
    expected = -1;
  end else begin
    expected = watch.psel_edge + 2;
    if (expected < 5) expected = 5;
  end
  if (watch.ready_edge != expected)
    fail($sformatf("%s: pready at edge %0d after rst_n rose, psel seen at edge %0d, expected %0d",
                   where, watch.ready_edge, watch.psel_edge, expected));
endfunction

task automatic test_reset_apb(nyl_env env);
  nyl_code code;
  string name;
  bit [31:0] value;
  bit [31:0] data;
  bit slverr;
  name = env.main_code_name();
  code = env.code(name);
  env.load_code(0, code);
  good_jobs(env, 1, "before resets");
  env.board.stop();

  // A write started from three edges before rst_n rises to three after it
  for (int lead = -3; lead <= 3; lead++) begin
    nyl_reset_watch watch;
    string where;
    int hold;
    where = $sformatf("write started %0d edges from the rise of rst_n", lead);
    hold = 6;
    value = $urandom;
    watch = new();
    assert_reset(env);
    fork
      reset_watch(env, watch);
    join_none
    fork
      begin
        // The write drives psel on the edge after the wait
        repeat (hold + lead - 1) @(posedge env.ctrl.clk);
        env.apb.write(RegJobLlr0, value, slverr);
      end
      begin
        repeat (hold) @(posedge env.ctrl.clk);
        release_reset(env);
      end
    join
    watch.running = 1'b0;
    if (slverr) fail($sformatf("%s: refused", where));
    check_ready_edge(watch, where);
    env.expect_read(RegJobLlr0, '1, value, {where, ", JOB_LLR0"});
    env.expect_read(RegQueueStatus, '1, 32'h0006_0000, {where, ", QUEUE_STATUS"});
  end

  // Reset asserted in the first and in the second access cycle of a write and
  // of a submit. The transfer is completed again after reset, on the reset state.
  for (int phase = 0; phase < 4; phase++) begin
    nyl_reset_watch watch;
    nyl_job job;
    string where;
    bit submit;
    submit = phase >= 2;
    where = $sformatf("reset in access cycle %0d of a %s", 1 + phase % 2,
                      submit ? "submit" : "write");
    value = $urandom;
    if (submit) begin
      env.load_code(0, code);
      job = env.make_job(0, error_rate(name, RateLow), 20, where);
      job.cfg.tag = env.alloc_tag();
      env.stage(job);
    end
    watch = new();
    fork
      begin
        if (submit) env.apb.write(RegSubmit, {24'b0, 8'(job.cfg.tag)}, slverr);
        else env.apb.write(RegJobLlr1, value, slverr);
      end
      begin
        // psel is seen one edge after the setup starts, penable one edge later
        do @(posedge env.ctrl.clk); while (env.apb.vif.psel !== 1'b1);
        if (phase % 2 == 1) @(posedge env.ctrl.clk);
        assert_reset(env);
        fork
          reset_watch(env, watch);
        join_none
        repeat (4) @(posedge env.ctrl.clk);
        release_reset(env);
      end
    join
    watch.running = 1'b0;
    check_ready_edge(watch, where);
    if (submit) begin
      // The reset emptied the queue and cleared the code slot and staged
      // fields, and the submit meets the code table clearing
      if (!slverr) fail($sformatf("%s: accepted after reset", where));
      env.expect_err[ErrCtClearing] = 1'b1;
      env.check_queue_status(0, 0, where);
      env.check_errors(where);
    end else begin
      if (slverr) fail($sformatf("%s: refused", where));
      env.expect_read(RegJobLlr1, '1, value, {where, ", JOB_LLR1"});
      env.check_errors(where);
    end
  end

  // The block decodes again
  env.board.polling = 1'b1;
  env.set_irq_enable(2'b11);
  env.load_code(0, code);
  good_jobs(env, 3, "after resets during transfers");
endtask
