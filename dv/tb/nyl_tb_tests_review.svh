// =============================================================================
// nyl_tb_tests_review.svh
// Directed tests of input, abort and bank corner cases
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Cycle of the first job take and of the first ABORT access cycle from now on
class nyl_review_watch;
  longint claim_cycle = -1;
  longint abort_cycle = -1;
  bit running;
endclass

task automatic review_watch(nyl_env env, nyl_review_watch watch);
  watch.running = 1'b1;
  while (watch.running) begin
    @(posedge env.ctrl.clk);
    if (watch.claim_cycle < 0 && env.probe.vif.bank_claim === 1'b1)
      watch.claim_cycle = longint'(cycle);
    if (watch.abort_cycle < 0 && env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 &&
        env.apb.vif.pready !== 1'b1 && env.apb.vif.pwrite === 1'b1 &&
        env.apb.vif.paddr == RegAbort)
      watch.abort_cycle = longint'(cycle);
  end
endtask

// Every claim takes a free bank, so no more than two are ever in use
task automatic review_bank_guard(nyl_env env, nyl_review_watch guard);
  guard.running = 1'b1;
  while (guard.running) begin
    @(posedge env.ctrl.clk);
    if (env.probe.banks_in_use > 2)
      fail($sformatf("%0d banks in use after a claim", env.probe.banks_in_use));
  end
endtask

// =============================================================================
// abort_flush
// =============================================================================

// A held first beat names the second job, so the first is flushed with
// INPUT_ERROR. An ABORT of the first job is swept around that cycle. The job
// ends ABORTED when the access cycle comes before the flush, INPUT_ERROR
// otherwise, and its tag stays fenced until its late frame is discarded.
task automatic test_abort_flush(nyl_env env);
  int hits;
  string name;
  real rate;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  full_rate(env);
  hits = 0;

  for (int offset = -4; offset <= 4; offset++) begin
    nyl_job first;
    nyl_job second;
    nyl_job again;
    nyl_in_frame frame;
    nyl_review_watch watch;
    longint unsigned release_cycle;
    first  = env.make_job(0, rate, 20, $sformatf("flushed, abort at %0d", offset));
    second = env.make_job(0, rate, 20, "behind flushed job");
    env.board.stop();
    env.submit(first);
    env.submit(second);

    // Held beat of the second job, then the abort around it
    env.source.hold = 1'b1;
    env.send(second);
    env.wait_cycles(4);
    watch = new();
    fork
      review_watch(env, watch);
    join_none
    fork
      begin
        env.wait_cycles(6);
        env.source.hold = 1'b0;
        release_cycle = cycle;
      end
      begin
        // Setup phase, then the access cycle two edges later
        env.wait_cycles(5 + offset);
        env.abort(first.cfg.tag);
      end
    join
    while (env.probe.core_take[first.cfg.tag] < longint'(first.submit_cycle) ||
           watch.abort_cycle < 0)
      @(posedge env.ctrl.clk);
    watch.running = 1'b0;
    note($sformatf("offset %0d: beat released %0d, take %0d, abort access %0d, decoder take %0d",
                   offset, release_cycle, watch.claim_cycle, watch.abort_cycle,
                   env.probe.core_take[first.cfg.tag]));
    if (watch.abort_cycle == watch.claim_cycle) hits++;
    if (watch.abort_cycle < watch.claim_cycle) begin
      first.expect_kind = ExpectAborted;
    end else begin
      first.expect_kind = ExpectInputError;
      if (env.probe.pushed[first.cfg.tag] >= longint'(first.submit_cycle) &&
          env.probe.pushed[first.cfg.tag] <= watch.abort_cycle)
        env.expect_err[ErrAbortMiss] = 1'b1;
    end
    env.board.polling = 1'b1;
    env.wait_idle("flushed job");
    env.fenced[first.cfg.tag] = 1'b1;
    env.check_errors("flushed job");

    // Refused until the late frame is discarded, then the tag is free
    again = env.make_job(0, rate, 20, "resubmit of the flushed tag");
    env.submit_refused(again, first.cfg.tag, ErrSubmitFenced);
    env.check_errors("resubmit while fenced");
    frame = env.frame_of(first);
    env.source.push(frame);
    wait_frame_done(env, frame);
    env.wait_cycles(20);
    env.expect_err[ErrUnknownFrame] = 1'b1;
    env.check_errors("late frame of the flushed tag");
    env.fenced[first.cfg.tag] = 1'b0;
    env.submit(again, first.cfg.tag);
    env.send(again);
    env.wait_idle("resubmit after late frame");
  end
  if (hits == 0) fail("no ABORT access fell in the cycle the first job was taken");
endtask

// =============================================================================
// bank_turn
// =============================================================================

// The first job decodes to a high limit in bank 0 while the second loads back
// to back into bank 1. The third frame follows at once, directly or behind an
// unknown frame, and must wait for bank 0.
task automatic test_bank_turn(nyl_env env);
  string name;
  real rate;
  nyl_review_watch guard;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  full_rate(env);
  guard = new();
  fork
    review_bank_guard(env, guard);
  join_none

  for (int unknown = 0; unknown < 2; unknown++) begin
    nyl_job jobs[$];
    nyl_job job;
    jobs.push_back(slow_job(env, 60));
    for (int index = 0; index < 3; index++) jobs.push_back(env.make_job(0, rate, 20, "bank turn"));
    foreach (jobs[index]) env.submit(jobs[index]);
    env.send(jobs[0]);
    env.send(jobs[1]);
    if (unknown != 0) begin
      job = env.make_job(0, rate, 20, "unknown frame");
      env.source.push(env.frame_of(job, env.alloc_tag()));
    end
    env.send(jobs[2]);
    env.send(jobs[3]);
    env.wait_idle("third frame behind two banks");
    if (jobs[2].in_frame.first_cycle <= longint'(env.probe.out_take[jobs[0].cfg.tag]))
      fail("third frame started before the first job released its bank");
    if (unknown != 0) env.expect_err[ErrUnknownFrame] = 1'b1;
    env.check_errors("bank turn");
  end
  guard.running = 1'b0;
endtask

// =============================================================================
// abort_offered
// =============================================================================

// An ABORT of the offered job lands around the cycle its first beat is shown
// with TREADY already high. A beat accepted after the access cycle must not
// load the aborted job, so its frame is discarded as unknown. A beat accepted
// in the access cycle loads the job, which then ends ABORTED in LOADING.
task automatic test_abort_offered(nyl_env env);
  string name;
  real rate;
  bit [3:0] leads;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  full_rate(env);
  leads = '0;

  for (int offset = -4; offset <= 4; offset++) begin
    nyl_job aborted;
    nyl_job behind;
    nyl_job again;
    nyl_review_watch watch;
    longint lead;
    aborted = env.make_job(0, rate, 20, $sformatf("aborted before its beat, offset %0d", offset));
    aborted.expect_kind = ExpectAborted;
    behind = env.make_job(0, rate, 20, "behind the aborted job");
    env.board.stop();
    env.submit(aborted);
    env.submit(behind);
    env.source.hold = 1'b1;
    env.send(aborted);
    env.send(behind);
    env.wait_cycles(4);
    watch = new();
    fork
      review_watch(env, watch);
    join_none
    fork
      begin
        env.wait_cycles(6);
        env.source.hold = 1'b0;
      end
      begin
        env.wait_cycles(5 - offset);
        env.abort(aborted.cfg.tag);
      end
    join
    wait_frame_done(env, aborted.in_frame);
    while (watch.abort_cycle < 0) @(posedge env.ctrl.clk);
    watch.running = 1'b0;
    lead = longint'(aborted.in_frame.first_cycle) - watch.abort_cycle;
    note($sformatf("offset %0d: abort access %0d, first beat %0d", offset, watch.abort_cycle,
                   aborted.in_frame.first_cycle));
    if (lead >= 0 && lead < 4) leads[lead] = 1'b1;
    if (lead > 0) env.expect_err[ErrUnknownFrame] = 1'b1;
    env.board.polling = 1'b1;
    env.wait_idle("aborted before its first beat");
    env.check_errors("aborted before its first beat");

    // The tag is free again
    again = env.make_job(0, rate, 20, "resubmit of the aborted tag");
    env.submit(again, aborted.cfg.tag);
    env.send(again);
    env.wait_idle("resubmit of the aborted tag");
    env.check_errors("resubmit of the aborted tag");
  end
  if (leads[2:0] != 3'b111)
    fail($sformatf("first beat not swept over 0 to 2 cycles after the abort (%b)", leads));
endtask

// =============================================================================
// abort_walk
// =============================================================================

// The first job is aborted while its initial syndrome is computed and the
// second frame loads at full rate behind it
task automatic test_abort_walk(nyl_env env);
  string name;
  real rate;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  full_rate(env);

  for (int delay = 0; delay < 4; delay++) begin
    nyl_job first;
    nyl_job second;
    first  = env.make_job(0, rate, 20, $sformatf("aborted in its walk, delay %0d", delay));
    second = env.make_job(0, rate, 20, "loading behind the walk");
    first.expect_kind = ExpectAborted;
    env.submit(first);
    env.submit(second);
    env.send(first);
    env.send(second);
    wait_frame_done(env, first.in_frame);
    env.wait_cycles(delay);
    env.abort(first.cfg.tag);
    if (env.probe.core_take[first.cfg.tag] >= longint'(first.submit_cycle))
      note($sformatf("delay %0d: abort access after the decoder took the job", delay));
    if (second.in_frame.done) fail("second frame ended before the abort of the first job");
    env.wait_idle("abort in the walk");
    env.check_errors("abort in the walk");
  end
endtask

// =============================================================================
// partial_walk
// =============================================================================

// Right after reset the banks hold random words. Jobs that end without their
// full frame read none of them, so they end INPUT_ERROR or ABORTED and never
// PARITY_ERROR.
task automatic test_partial_walk(nyl_env env);
  string name;
  real rate;
  int length;
  int cut;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  full_rate(env);

  for (int round = 0; round < 4; round++) begin
    nyl_job short_job;
    nyl_job cut_job;
    nyl_in_frame frame;

    // Short frame
    short_job = env.make_job(0, rate, 20, "short frame");
    short_job.expect_kind = ExpectInputError;
    length = 1 + int'(env.random.next() % (short_job.beats.size() - 1));
    env.submit(short_job);
    frame = sized_frame(env, short_job, length);
    short_job.in_frame = frame;
    env.source.push(frame);
    env.wait_idle("short frame");

    // Abort at beat 10, or mid-frame for frames of 20 beats or fewer
    cut_job = env.make_job(0, rate, 20, "aborted mid-frame");
    cut = (cut_job.beats.size() > 20) ? 10 : cut_job.beats.size() / 2;
    cut_job.expect_kind = ExpectAborted;
    env.submit(cut_job);
    env.send(cut_job);
    cut_job.in_frame.hold_at = cut;
    wait_accepted(env, cut_job.in_frame, cut);
    env.abort(cut_job.cfg.tag);
    cut_job.in_frame.hold_at = -1;
    env.wait_idle("aborted mid-frame");
    env.check_errors("partial frames");
  end
  good_jobs(env, 2, "after partial frames");
endtask

// =============================================================================
// walk_parity
// =============================================================================

// Copy B entries of slot 0 are flipped before the last beat of a slot 0 job,
// and a slot 1 job loads back to back behind it. The walk job fails, the
// loading job decodes.
task automatic test_walk_parity(nyl_env env);
  nyl_code code;
  code = env.code(env.main_code_name());
  env.load_code(0, code);
  env.load_code(1, code);
  full_rate(env);

  for (int round = 0; round < 3; round++) begin
    nyl_job walked;
    nyl_job loading;
    nyl_fault_t faults[$];
    int last;
    walked  = env.make_job(0, error_rate(code.name, RateLow), 20, "copy B fault in the walk");
    loading = env.make_job(1, error_rate(code.name, RateLow), 20, "loading during the walk");
    walked.expect_kind = ExpectParity;
    walked.memory = MemCopyB;
    last = walked.beats.size() - 1;
    env.submit(walked);
    env.submit(loading);
    env.send(walked);
    walked.in_frame.hold_at = last;
    env.send(loading);
    wait_accepted(env, walked.in_frame, last);
    env.wait_cycles(3);
    for (int entry = 0; entry < code.num_edges(); entry++)
      faults.push_back(fault_at(FaultCopyB, entry, int'(env.random.next() % TableEntryBits)));
    apply_faults(env, faults);
    walked.in_frame.hold_at = -1;
    env.wait_idle("copy B fault in the walk");
    env.check_errors("copy B fault in the walk");
    env.load_code(0, code);
  end
  good_jobs(env, 2, "after copy B faults");
endtask
