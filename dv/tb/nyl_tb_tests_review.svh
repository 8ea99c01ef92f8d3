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

// Outcome of an ABORT of the offered job against the cycle its first beat is
// accepted. A beat accepted after the access cycle must not load the aborted
// job, so its frame is discarded as unknown. A beat accepted in or before the
// access cycle loads the job, which then ends ABORTED in LOADING. The tag is
// free again in every case and is submitted once more.
task automatic offered_outcome(nyl_env env, nyl_job aborted, nyl_review_watch watch, string where,
                               ref bit [3:0] leads);
  nyl_job again;
  longint lead;
  real rate;
  wait_frame_done(env, aborted.in_frame);
  while (watch.abort_cycle < 0) @(posedge env.ctrl.clk);
  watch.running = 1'b0;
  lead = longint'(aborted.in_frame.first_cycle) - watch.abort_cycle;
  note($sformatf("%s: abort access %0d, first beat %0d, lead %0d", where, watch.abort_cycle,
                 aborted.in_frame.first_cycle, lead));
  if (lead >= 0 && lead < 4) leads[lead] = 1'b1;
  if (lead > 0) env.expect_err[ErrUnknownFrame] = 1'b1;
  env.board.polling = 1'b1;
  env.wait_idle(where);
  env.check_errors(where);

  rate  = error_rate(env.main_code_name(), RateLow);
  again = env.make_job(0, rate, 20, "resubmit of the aborted tag");
  env.submit(again, aborted.cfg.tag);
  env.send(again);
  env.wait_idle("resubmit of the aborted tag");
  env.check_errors("resubmit of the aborted tag");
endtask

// The offered job's first beat is released around the abort with
// s_axis_tready already high. A beat released two cycles after the access
// cycle or later meets s_axis_tready low and waits, so this sweep alone never
// takes a beat two cycles after it.
task automatic offered_ready(nyl_env env, int offset, ref bit [3:0] leads);
  nyl_job aborted;
  nyl_job behind;
  nyl_review_watch watch;
  string where;
  real rate;
  rate = error_rate(env.main_code_name(), RateLow);
  where = $sformatf("beat released, offset %0d", offset);
  aborted = env.make_job(0, rate, 20, where);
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
  offered_outcome(env, aborted, watch, where, leads);
endtask

// Two jobs ahead hold both banks while the sink holds the first one's first
// output beat, so the offered job's first beat waits with s_axis_tready low
task automatic banks_held(nyl_env env, nyl_job jobs[$], string where);
  env.board.stop();
  env.sink.hold = 1'b1;
  foreach (jobs[index]) env.submit(jobs[index]);
  foreach (jobs[index]) env.send(jobs[index]);
  wait_frame_done(env, jobs[1].in_frame);
  wait_shown(env, jobs[0].cfg.tag, 1'b0);
  env.wait_cycles(4);
  if (jobs[2].in_frame.accepted != 0 || env.source.vif.tvalid !== 1'b1 ||
      env.source.vif.tready === 1'b1)
    fail($sformatf("%s: first beat not waiting while both banks are held", where));
endtask

function automatic void offered_jobs(nyl_env env, string where, output nyl_job jobs[$]);
  real rate;
  rate = error_rate(env.main_code_name(), RateLow);
  jobs.delete();
  for (int index = 0; index < 2; index++)
    jobs.push_back(env.make_job(0, rate, 20, "holding a bank"));
  jobs.push_back(env.make_job(0, rate, 20, where));
  jobs.push_back(env.make_job(0, rate, 20, "behind the offered job"));
endfunction

// Edges from the release of the sink to s_axis_tready high, with no abort
task automatic release_latency(nyl_env env, output int latency);
  nyl_job jobs[$];
  offered_jobs(env, "offered, no abort", jobs);
  banks_held(env, jobs, "release latency");
  env.sink.hold = 1'b0;
  latency = 0;
  do begin
    @(posedge env.ctrl.clk);
    latency++;
  end while (env.source.vif.tready !== 1'b1 && latency < 5000);
  note($sformatf("s_axis_tready high %0d edges after the sink is released", latency));
  env.board.polling = 1'b1;
  env.wait_idle("release latency");
  env.check_errors("release latency");
endtask

// The sink is released so that s_axis_tready would rise shift cycles after
// the access cycle of the abort. Before it the beat loads the job, in it and
// one cycle after it the beat is taken, and later a probe of the aborted tag
// starts the discard.
task automatic offered_waiting(nyl_env env, int shift, int latency, ref bit [3:0] leads);
  nyl_job jobs[$];
  nyl_review_watch watch;
  string where;
  int base;
  where = $sformatf("beat waiting, s_axis_tready due %0d cycles after the access", shift);
  offered_jobs(env, where, jobs);
  jobs[2].expect_kind = ExpectAborted;
  banks_held(env, jobs, where);
  base = latency + 8;
  watch = new();
  fork
    review_watch(env, watch);
  join_none
  fork
    begin
      env.wait_cycles(base + 3 + shift - latency);
      env.sink.hold = 1'b0;
    end
    begin
      env.wait_cycles(base);
      env.abort(jobs[2].cfg.tag);
    end
  join
  offered_outcome(env, jobs[2], watch, where, leads);
endtask

task automatic test_abort_offered(nyl_env env);
  bit [3:0] leads;
  int latency;
  env.load_code(0, env.code(env.main_code_name()));
  full_rate(env);
  leads = '0;
  for (int offset = -4; offset <= 4; offset++) offered_ready(env, offset, leads);
  release_latency(env, latency);
  for (int shift = -4; shift <= 4; shift++) offered_waiting(env, shift, latency, leads);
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

// =============================================================================
// probe_tid
// =============================================================================

// One input beat with its own TID, random data and a TLAST flag. Queued one
// after another, such beats make a frame whose later beats carry any TID.
function automatic nyl_in_frame tid_beat(nyl_env env, int tid, bit last);
  nyl_in_frame frame;
  nyl_beat_t beat;
  frame = new();
  frame.tid = tid;
  for (int word = 0; word < 8; word++) beat[32*word+:32] = env.random.next();
  frame.beats.push_back(beat & nyl_lane_mask(env.lanes));
  frame.last.push_back(last);
  return frame;
endfunction

// A tag fenced by an abort of its QUEUED job
task automatic fence_new_tag(nyl_env env, output int tag);
  nyl_job job;
  job = env.make_job(0, error_rate(env.main_code_name(), RateLow), 20, "fenced by an abort");
  job.expect_kind = ExpectAborted;
  env.submit(job);
  env.abort(job.cfg.tag);
  env.wait_idle("abort of a QUEUED job");
  env.fenced[job.cfg.tag] = 1'b1;
  tag = job.cfg.tag;
endtask

task automatic wait_sent(nyl_env env, nyl_in_frame frame, int cycles, string where);
  for (int count = 0; count < cycles && !frame.done; count++) @(posedge env.ctrl.clk);
  if (!frame.done) fail($sformatf("%s: frame of tag %0d not taken", where, frame.tid));
endtask

// Frame of one-beat source frames, a first beat and later beats with their own TIDs
task automatic push_frame(nyl_env env, int first, int later[$], output nyl_in_frame last_beat);
  last_beat = tid_beat(env, first, later.size() == 0);
  env.source.push(last_beat);
  foreach (later[index]) begin
    last_beat = tid_beat(env, later[index], index == later.size() - 1);
    env.source.push(last_beat);
  end
endtask

// Two decoded jobs hold both banks while the first waits on the output, so a
// third job waits for its frame with s_axis_tready low. A frame of an unknown
// tag whose later beats carry the waiting tag and a fenced tag is discarded
// by a probe, and idle cycles or a discarded frame of the fenced tag may
// follow before the waiting job's own first beat. Only the TID of the first
// beat now shown may be looked up, so that beat stays untaken, the fence
// stays unless a frame with the fenced tag first was discarded, and the
// waiting job decodes from its own frame once the banks are released.
task automatic probe_round(nyl_env env, int round);
  nyl_job ahead[2];
  nyl_job waiting;
  nyl_job refused;
  nyl_job reused;
  nyl_in_frame last_beat;
  string where;
  real rate;
  int fenced_tag;
  int later[$];
  rate  = error_rate(env.main_code_name(), RateLow);
  where = $sformatf("round %0d", round);
  fence_new_tag(env, fenced_tag);
  env.check_errors({where, ", fence"});

  // Both banks held, the waiting job offered
  foreach (ahead[index]) ahead[index] = env.make_job(0, rate, 20, "holding a bank");
  waiting = env.make_job(0, rate, 20, "waiting for its frame");
  env.sink.hold = 1'b1;
  foreach (ahead[index]) env.submit(ahead[index]);
  env.submit(waiting);
  foreach (ahead[index]) env.send(ahead[index]);
  wait_frame_done(env, ahead[1].in_frame);
  env.wait_cycles(8);

  // Discarded frame, later beats naming the waiting job and the fenced tag,
  // the fenced tag last in rounds 0 and 1
  for (int index = 0; index < 2 + round; index++)
    later.push_back((index % 2 == 0) ? waiting.cfg.tag : fenced_tag);
  later.push_back((round < 2) ? fenced_tag : waiting.cfg.tag);
  push_frame(env, env.alloc_tag(), later, last_beat);

  // Idle cycles with the last TID left on the bus in rounds 1 and 3, and a
  // frame of the fenced tag in rounds 2 and 3, one beat and then three beats
  // whose later beats carry the waiting tag
  if (round >= 2) begin
    later.delete();
    for (int index = 0; index < 2 * (round - 2); index++) later.push_back(waiting.cfg.tag);
    if (round == 3) begin
      wait_sent(env, last_beat, 200, {where, ", unknown frame while a job waits"});
      env.wait_cycles(3);
    end
    push_frame(env, fenced_tag, later, last_beat);
    env.fenced[fenced_tag] = 1'b0;
  end
  if (round == 1) begin
    wait_sent(env, last_beat, 200, {where, ", unknown frame while a job waits"});
    env.wait_cycles(2);
  end

  // The waiting job's first beat is not taken while both banks are held
  env.send(waiting);
  wait_sent(env, last_beat, 200, {where, ", discarded frame while a job waits"});
  env.wait_cycles(40);
  if (waiting.in_frame.accepted != 0)
    fail($sformatf("%s: first beat of the waiting job taken with both banks held", where));
  env.sink.hold = 1'b0;
  env.wait_idle(where);
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors(where);

  // The fence is kept unless a frame with the fenced tag first was discarded
  if (env.fenced[fenced_tag]) begin
    refused = env.make_job(0, rate, 20, "fenced tag");
    env.submit_refused(refused, fenced_tag, ErrSubmitFenced);
    env.check_errors({where, ", fenced tag kept"});
    env.release_tag(fenced_tag);
  end else begin
    reused = env.make_job(0, rate, 20, "tag whose fence was cleared");
    env.submit(reused, fenced_tag);
    env.send(reused);
    env.wait_idle({where, ", cleared fence"});
  end
endtask

// With s_axis_tready high, a first beat of an unknown tag is held and its
// frame discarded even though its later beats carry the waiting job's tag
task automatic probe_held(nyl_env env, int round);
  nyl_job waiting;
  nyl_in_frame last_beat;
  string where;
  int unknown_tag;
  where   = $sformatf("held beat, round %0d", round);
  waiting = env.make_job(0, error_rate(env.main_code_name(), RateLow), 20, where);
  env.submit(waiting);
  env.wait_cycles(4);
  unknown_tag = env.alloc_tag();
  env.source.push(tid_beat(env, unknown_tag, 1'b0));
  for (int index = 0; index < 2 + round; index++)
    env.source.push(tid_beat(env, waiting.cfg.tag, 1'b0));
  last_beat = tid_beat(env, waiting.cfg.tag, 1'b1);
  env.source.push(last_beat);
  env.send(waiting);
  env.wait_idle(where);
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors(where);
endtask

task automatic test_probe_tid(nyl_env env);
  env.load_code(0, env.code(env.main_code_name()));
  full_rate(env);
  for (int round = 0; round < 4; round++) begin
    probe_round(env, round);
    probe_held(env, round);
  end
  good_jobs(env, 2, "after probes");
endtask

// =============================================================================
// apb_reset
// =============================================================================

typedef enum int {
  CutSetup,
  CutFirstAccess,
  CutSecondAccess,
  CutNone
} nyl_cut_phase_e;

typedef enum int {
  CutJobWrite,
  CutSubmit,
  CutErrorRead
} nyl_cut_access_e;

// Outcome of one transfer driven edge by edge
class nyl_cut_result;
  bit done;
  bit [31:0] rdata;
  bit slverr;
  // Edges after the one that started the setup phase
  int done_edge;
  int release_edge;
endclass

// One APB transfer, with rst_n asserted between edges in the chosen phase and
// held for a number of edges. A master that keeps the transfer up waits for
// pready through reset, and one that drops it idles the bus at the first edge
// after rst_n falls.
task automatic cut_transfer(nyl_env env, bit write, bit [11:0] addr, bit [31:0] data,
                            nyl_cut_phase_e phase, bit keep, int hold, nyl_cut_result result);
  virtual nyl_apb_if bus;
  int edges;
  bus = env.apb.vif;
  result.done = 1'b0;
  result.release_edge = -1;
  edges = 0;
  env.apb.key.get();
  @(posedge bus.clk);
  bus.psel    <= 1'b1;
  bus.penable <= 1'b0;
  bus.pwrite  <= write;
  bus.paddr   <= addr;
  bus.pwdata  <= write ? data : 32'($urandom);
  bus.pstrb   <= write ? 4'hF : 4'h0;
  bus.pprot   <= 3'($urandom);
  fork
    begin
      if (phase != CutNone) begin
        repeat (int'(phase)) @(posedge bus.clk);
        #0.7;
        env.ctrl.rst_n <= 1'b0;
        #0.1;
        env.forget_state();
        repeat (hold) @(posedge bus.clk);
        #0.9;
        env.ctrl.rst_n <= 1'b1;
        result.release_edge = int'(phase) + hold;
      end
    end
    begin
      bit reset_seen;
      reset_seen = 1'b0;
      forever begin
        @(posedge bus.clk);
        edges++;
        if (env.ctrl.rst_n !== 1'b1) reset_seen = 1'b1;
        if (reset_seen && !keep) begin
          env.apb.idle();
          break;
        end
        if (bus.penable !== 1'b1) begin
          bus.penable <= 1'b1;
        end else if (bus.pready === 1'b1) begin
          result.done = 1'b1;
          result.done_edge = edges;
          result.rdata = bus.prdata;
          result.slverr = bus.pslverr;
          env.apb.idle();
          break;
        end
        if (edges > 200) begin
          fail($sformatf("APB transfer to 0x%03h not completed after 200 edges", addr));
          env.apb.idle();
          break;
        end
      end
    end
  join
  env.apb.key.put();
endtask

// Registers away from their reset values before the cut transfer
task automatic leave_reset_state(nyl_env env, nyl_cut_access_e access);
  env.set_irq_enable(2'b11);
  env.write(RegJobCfg, 32'h0003_1455);
  env.write(RegJobLlr0, 32'h7F81_10F0);
  env.write(RegCtAddr, {14'b0, 2'd1, 6'b0, 10'd5});
  if (access == CutSubmit) begin
    nyl_job job;
    env.load_code(0, env.code(env.main_code_name()));
    job = env.make_job(0, error_rate(env.main_code_name(), RateLow), 20, "staged");
    env.stage(job);
  end
  env.read_refused(12'hFFC);
  env.expect_read(RegErrStatus, '1, 32'(1) << ErrBadAccess, "ERR_STATUS before reset");
  env.wait_cycles(2);
  if (env.ctrl.irq !== 1'b1) fail("irq low with BAD_ACCESS set and enabled");
endtask

// A transfer cut by reset has no effect when the master drops it. When the
// master keeps it up, it is completed again after reset with one setup cycle
// and one wait state, on the reset state. The next transfer completes with
// one wait state, and the block is otherwise in its reset state.
task automatic cut_case(nyl_env env, nyl_cut_phase_e phase, bit keep, nyl_cut_access_e access,
                        int hold);
  nyl_cut_result result;
  nyl_cut_result next;
  string where;
  bit [31:0] data;
  where = $sformatf("%s cut in %s, %s", access.name(), phase.name(),
                    keep ? "kept through reset" : "dropped in reset");
  leave_reset_state(env, access);
  result = new();
  case (access)
    CutJobWrite: cut_transfer(env, 1'b1, RegJobCfg, 32'h000A_2A3E, phase, keep, hold, result);
    CutSubmit: cut_transfer(env, 1'b1, RegSubmit, {24'b0, 8'(env.alloc_tag())}, phase, keep,
                            hold, result);
    default: cut_transfer(env, 1'b0, RegErrStatus, '0, phase, keep, hold, result);
  endcase

  // The cut transfer
  if (keep) begin
    if (!result.done) fail($sformatf("%s: transfer not completed after reset", where));
    else if (result.done_edge != result.release_edge + 5)
      fail($sformatf("%s: completed %0d edges after rst_n rose, expected 5", where,
                     result.done_edge - result.release_edge));
    case (access)
      CutJobWrite: begin
        if (result.slverr) fail($sformatf("%s: refused", where));
        env.expect_read(RegJobCfg, 32'h000F_FFFF, 32'h000A_2A3E, {where, ", JOB_CFG after reset"});
        env.write(RegJobCfg, '0);
      end
      CutSubmit: begin
        if (!result.slverr) fail($sformatf("%s: submit accepted while the table clears", where));
        env.expect_err[ErrCtClearing] = 1'b1;
      end
      default: begin
        if (result.slverr || result.rdata != '0)
          fail($sformatf("%s: read 0x%08h with error %0d, expected the reset value", where,
                         result.rdata, result.slverr));
      end
    endcase
  end else if (result.done) begin
    fail($sformatf("%s: transfer completed after the master dropped it", where));
  end

  // The next transfer, once the logic is out of reset
  env.wait_cycles(4);
  next = new();
  cut_transfer(env, 1'b0, RegId, '0, CutNone, 1'b1, 0, next);
  if (!next.done || next.done_edge != 3 || next.slverr || next.rdata != IdValue)
    fail($sformatf("%s: next read of ID gave 0x%08h, error %0d, done %0d at edge %0d", where,
                   next.rdata, next.slverr, next.done, next.done_edge));
  env.check_errors(where);
  check_reset_state(env, where);
  env.read(RegCtAddr, data);
  if (data[17:0] != '0) fail($sformatf("%s: CT_ADDR 0x%08h after reset", where, data));
endtask

task automatic test_apb_reset(nyl_env env);
  env.board.stop();
  for (int phase = int'(CutSetup); phase <= int'(CutSecondAccess); phase++)
    for (int keep = 0; keep < 2; keep++)
      for (int access = int'(CutJobWrite); access <= int'(CutErrorRead); access++)
        cut_case(env, nyl_cut_phase_e'(phase), keep[0], nyl_cut_access_e'(access),
                 1 + int'(env.random.next() % 4));

  // The block decodes again
  env.board.polling = 1'b1;
  env.set_irq_enable(2'b11);
  env.load_code(0, env.code(env.main_code_name()));
  good_jobs(env, 2, "after cut transfers");
endtask
