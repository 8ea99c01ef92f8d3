// =============================================================================
// nyl_tb_tests_meet.svh
// Directed tests of requests that meet on a fence or sticky bit
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Edges from the start of a race to the push of its frame
localparam int MeetLead = 4;
localparam int MeetSettle = 40;

// Port events sampled at the falling edge, where the values of the cycle are
// settled. Cycles are numbered by falling edges from the start of the watch.
class nyl_meet_watch;
  bit [11:0] addr;
  int tid;
  longint count;
  longint access = -1;
  longint beat = -1;
  longint rises[$];
  longint falls[$];
  bit running;
endclass

task automatic meet_watch(nyl_env env, nyl_meet_watch watch);
  bit open;
  bit level;
  open = 1'b0;
  level = env.ctrl.irq === 1'b1;
  watch.running = 1'b1;
  while (watch.running) begin
    bit first;
    @(negedge env.ctrl.clk);
    watch.count++;
    first = env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 && !open;
    if (first && env.apb.vif.pwrite === 1'b1 && env.apb.vif.paddr == watch.addr &&
        watch.access < 0)
      watch.access = watch.count;
    if (env.source.vif.tvalid === 1'b1 && env.source.vif.tready === 1'b1 && watch.beat < 0 &&
        int'(env.source.vif.tid) == watch.tid)
      watch.beat = watch.count;
    if ((env.ctrl.irq === 1'b1) != level) begin
      level = !level;
      if (level) watch.rises.push_back(watch.count);
      else watch.falls.push_back(watch.count);
    end
    open = env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1 &&
        env.apb.vif.pready !== 1'b1;
  end
endtask

// A frame pushed MeetLead edges and a write started delay edges after one
// rising edge, whose cycle number is returned in start. A negative delay
// leaves out the write, and a null frame the push.
task automatic meet_race(nyl_env env, nyl_meet_watch watch, nyl_in_frame frame, int delay,
                         bit [11:0] addr, bit [31:0] data, output longint start,
                         output bit slverr);
  bit response;
  watch.addr = addr;
  watch.tid = (frame != null) ? frame.tid : -1;
  watch.access = -1;
  watch.beat = -1;
  watch.rises.delete();
  watch.falls.delete();
  response = 1'b0;
  @(posedge env.ctrl.clk);
  start = watch.count;
  fork
    begin
      if (frame != null) begin
        env.wait_cycles(MeetLead);
        env.source.push(frame);
      end
    end
    begin
      if (delay >= 0) begin
        env.wait_cycles(delay);
        env.apb.write(addr, data, response);
      end
    end
  join
  env.wait_cycles(MeetSettle);
  slverr = response;
  if (delay >= 0 && watch.access < 0) fail($sformatf("no access cycle seen for 0x%03h", addr));
  if (frame != null && watch.beat < 0) fail($sformatf("first beat of tag %0d not taken", frame.tid));
endtask

// A tag fenced by an abort of its QUEUED job, with the record popped
task automatic meet_fence(nyl_env env, int tag);
  nyl_job job;
  job = env.new_job(0);
  job.label = "fenced by an abort";
  job.expect_kind = ExpectAborted;
  env.board.polling = 1'b1;
  env.submit(job, tag);
  env.abort(tag);
  env.wait_idle("fence by an abort");
  env.fenced[tag] = 1'b1;
  env.board.stop();
endtask

// Cycles of a list, counted from a start cycle
function automatic string cycle_list(longint cycles[$], longint start);
  string text;
  text = "";
  foreach (cycles[index])
  text = {text, (index == 0) ? "" : " ", $sformatf("%0d", cycles[index] - start)};
  return (text.len() == 0) ? "none" : text;
endfunction

task automatic expect_err_status(nyl_env env, bit [31:0] value, string where);
  bit [31:0] data;
  env.read(RegErrStatus, data);
  if (data != value)
    fail($sformatf("%s: ERR_STATUS %s, expected %s", where, err_names(data), err_names(value)));
endtask

// Port latencies of the sticky bit, measured once per test
class nyl_meet_timing;
  // Cycles from a W1C access cycle to the fall of irq
  int clear_to_irq;
  // Cycles from the call of an APB write to its access cycle
  int call_to_access;
  // Cycles from the handshake of a discarded fenced beat to the cycle its
  // UNKNOWN_FRAME is set, and from the push of its frame to that cycle
  int beat_to_event;
  int push_to_event;
endclass

// A fenced one-beat frame is discarded with ERR_STATUS clear and the poller
// stopped. The cycle of its UNKNOWN_FRAME is the rise of irq less the
// latency of a clear, because both reach irq through the same sticky bit.
task automatic meet_discard(nyl_env env, nyl_meet_watch watch, int tag,
                            output int beat_to_rise, output int push_to_rise);
  nyl_in_frame frame;
  longint start;
  bit slverr;
  if (env.ctrl.irq !== 1'b0) fail("irq set before a discard");
  frame = tid_beat(env, tag, 1'b1);
  meet_race(env, watch, frame, -1, '0, '0, start, slverr);
  env.fenced[tag] = 1'b0;
  beat_to_rise = -1;
  push_to_rise = -1;
  if (watch.rises.size() != 1 || watch.falls.size() != 0) begin
    fail($sformatf("discard of fenced tag %0d: irq rose %0d times and fell %0d times", tag,
                   watch.rises.size(), watch.falls.size()));
    return;
  end
  beat_to_rise = int'(watch.rises[0] - watch.beat);
  push_to_rise = int'(watch.rises[0] - start) - MeetLead;
endtask

// Sticky bit latencies, ending with ERR_STATUS clear and the tag not fenced
task automatic meet_calibrate(nyl_env env, nyl_meet_watch watch, int tag,
                              output nyl_meet_timing timing);
  longint start;
  bit slverr;
  int beat_to_rise;
  int push_to_rise;
  timing = new();
  meet_fence(env, tag);
  expect_err_status(env, '0, "before calibration");
  meet_discard(env, watch, tag, beat_to_rise, push_to_rise);
  expect_err_status(env, 32'(1) << ErrUnknownFrame, "after a discard of a fenced tag");

  // A W1C clear with no event near it
  meet_race(env, watch, null, 2, RegErrStatus, 32'(1) << ErrUnknownFrame, start, slverr);
  if (slverr) fail("ERR_STATUS clear refused");
  if (watch.falls.size() != 1 || watch.rises.size() != 0) begin
    fail($sformatf("clear of UNKNOWN_FRAME: irq fell %0d times and rose %0d times",
                   watch.falls.size(), watch.rises.size()));
    return;
  end
  timing.clear_to_irq = int'(watch.falls[0] - watch.access);
  timing.call_to_access = int'(watch.access - start) - 2;
  timing.beat_to_event = beat_to_rise - timing.clear_to_irq;
  timing.push_to_event = push_to_rise - timing.clear_to_irq;
  note($sformatf(
       "clear to irq %0d, call to access %0d, beat to UNKNOWN_FRAME %0d, push to UNKNOWN_FRAME %0d",
       timing.clear_to_irq,
       timing.call_to_access,
       timing.beat_to_event,
       timing.push_to_event
       ));
  if (timing.clear_to_irq < 1) fail("irq fell before the clear took effect");
endtask

// Delay of a write call that puts its access cycle offset cycles after the event
function automatic int meet_delay(nyl_meet_timing timing, int to_event, int offset);
  int delay;
  delay = MeetLead + to_event - timing.call_to_access + offset;
  if (delay < 0) fail($sformatf("write aimed %0d cycles before the race starts", -delay));
  return delay;
endfunction

// =============================================================================
// sticky_meet
// =============================================================================

// A W1C clear of UNKNOWN_FRAME, with the bit set, meets the discard of a
// fenced frame that sets it again. Each round first measures the discard
// with the bit clear, then aims the clear from three cycles before to three
// after the event. irq shows the bit: a clear ahead of the event makes it
// fall and rise again, a clear after it makes it fall for good, and a clear
// in the cycle of the event must leave it set.
task automatic test_sticky_meet(nyl_env env);
  nyl_meet_watch watch;
  nyl_meet_timing timing;
  int tag;
  int hits;
  env.load_code(0, env.code(env.main_code_name()));
  full_rate(env);
  env.set_irq_enable(2'b10);
  watch = new();
  fork
    meet_watch(env, watch);
  join_none
  tag = env.alloc_tag();
  meet_calibrate(env, watch, tag, timing);
  hits = 0;

  for (int offset = -3; offset <= 3; offset++) begin
    nyl_in_frame frame;
    longint start;
    longint event_cycle;
    longint access;
    bit [31:0] data;
    bit slverr;
    bit kept;
    int beat_to_rise;
    int push_to_rise;
    string where;
    where = $sformatf("clear aimed %0d cycles after the event", offset);

    // The bit is set by a discard of its own, measured on the way
    meet_fence(env, tag);
    meet_discard(env, watch, tag, beat_to_rise, push_to_rise);
    if (beat_to_rise - timing.clear_to_irq != timing.beat_to_event)
      fail($sformatf("%s: UNKNOWN_FRAME %0d cycles after the beat, %0d at calibration", where,
                     beat_to_rise - timing.clear_to_irq, timing.beat_to_event));
    meet_fence(env, tag);
    expect_err_status(env, 32'(1) << ErrUnknownFrame, {where, ", before the race"});
    if (env.ctrl.irq !== 1'b1) fail($sformatf("%s: irq low with UNKNOWN_FRAME set", where));

    // The race
    frame = tid_beat(env, tag, 1'b1);
    meet_race(env, watch, frame, meet_delay(timing, timing.push_to_event, offset), RegErrStatus,
              32'(1) << ErrUnknownFrame, start, slverr);
    env.fenced[tag] = 1'b0;
    if (slverr) fail($sformatf("%s: ERR_STATUS clear refused", where));
    event_cycle = watch.beat + longint'(timing.beat_to_event);
    access = watch.access;
    kept = access <= event_cycle;
    note($sformatf("%s: beat %0d, UNKNOWN_FRAME %0d, access %0d, irq falls %s rises %s", where,
                   watch.beat - start, event_cycle - start, access - start,
                   cycle_list(watch.falls, start), cycle_list(watch.rises, start)));
    if (access == event_cycle) begin
      hits++;
      if (watch.falls.size() != 0 || watch.rises.size() != 0)
        fail($sformatf("%s: clear in the cycle of the event moved irq", where));
    end else if (access < event_cycle) begin
      if (watch.falls.size() != 1 || watch.rises.size() != 1 ||
          watch.falls[0] != access + timing.clear_to_irq ||
          watch.rises[0] != event_cycle + timing.clear_to_irq)
        fail($sformatf("%s: clear ahead of the event, irq should fall at %0d and rise at %0d",
                       where, access + timing.clear_to_irq - start,
                       event_cycle + timing.clear_to_irq - start));
    end else begin
      if (watch.falls.size() != 1 || watch.rises.size() != 0 ||
          watch.falls[0] != access + timing.clear_to_irq)
        fail($sformatf("%s: clear after the event, irq should fall at %0d and stay low", where,
                       access + timing.clear_to_irq - start));
    end
    env.read(RegErrStatus, data);
    if (data[ErrUnknownFrame] != kept || (data & ~(32'(1) << ErrUnknownFrame)) != 0)
      fail($sformatf("%s: ERR_STATUS %s after the clear, UNKNOWN_FRAME expected %0d", where,
                     err_names(data), kept));
    env.expect_err[ErrUnknownFrame] = kept;
    env.board.polling = 1'b1;
    env.check_errors(where);
  end
  watch.running = 1'b0;

  $display("COVER sticky_meet hits %0d", hits);
  if (hits == 0) fail("no ERR_STATUS clear fell in the cycle of its event");
  env.board.polling = 1'b1;
  env.set_irq_enable(2'b11);
  good_jobs(env, 2, "after the clears");
endtask

// =============================================================================
// unfence_meet
// =============================================================================

// A submit of a fenced tag meets the discard of a frame with that tag. The
// cycle of the discard is the cycle of its UNKNOWN_FRAME, timed from the beat
// handshake as in sticky_meet. The submit is aimed from three cycles before
// to three after it. Fences are taken as at the start of the access cycle,
// so the submit must be refused with SUBMIT_FENCED up to and including the
// cycle of the discard and accepted after it. irq rises with the first of
// the two sticky bits.
task automatic test_unfence_meet(nyl_env env);
  nyl_meet_watch watch;
  nyl_meet_timing timing;
  int tag;
  int hits;
  env.load_code(0, env.code(env.main_code_name()));
  full_rate(env);
  env.set_irq_enable(2'b10);
  watch = new();
  fork
    meet_watch(env, watch);
  join_none
  tag = env.alloc_tag();
  meet_calibrate(env, watch, tag, timing);
  env.board.polling = 1'b1;
  env.check_errors("calibration");
  hits = 0;

  for (int offset = -3; offset <= 3; offset++) begin
    nyl_job job;
    nyl_in_frame frame;
    longint start;
    longint event_cycle;
    longint first_bit;
    longint access;
    bit slverr;
    bit refused;
    string where;
    where = $sformatf("submit aimed %0d cycles after the discard", offset);
    meet_fence(env, tag);
    expect_err_status(env, '0, {where, ", before the race"});
    job = env.new_job(0);
    job.label = "submitted as its fence clears";
    job.expect_kind = ExpectAborted;
    job.cfg.tag = tag;
    env.stage(job);

    frame = tid_beat(env, tag, 1'b1);
    meet_race(env, watch, frame, meet_delay(timing, timing.push_to_event, offset), RegSubmit,
              {24'($urandom), 8'(tag)}, start, slverr);
    event_cycle = watch.beat + longint'(timing.beat_to_event);
    access = watch.access;
    refused = access <= event_cycle;
    first_bit = (refused && access < event_cycle) ? access : event_cycle;
    note($sformatf("%s: beat %0d, discard %0d, access %0d, refused %0d, irq rises %s", where,
                   watch.beat - start, event_cycle - start, access - start, slverr,
                   cycle_list(watch.rises, start)));
    if (access == event_cycle) hits++;
    if (slverr != refused)
      fail($sformatf("%s: submit %s %0d cycles after the discard, expected %s", where,
                     slverr ? "refused" : "accepted", access - event_cycle,
                     refused ? "SUBMIT_FENCED" : "acceptance"));
    if (watch.rises.size() != 1 || watch.falls.size() != 0 ||
        watch.rises[0] != first_bit + timing.clear_to_irq)
      fail($sformatf("%s: irq should rise once, at %0d", where,
                     first_bit + timing.clear_to_irq - start));

    // An accepted job waits for a frame that never comes and is aborted
    env.fenced[tag] = 1'b0;
    env.expect_err[ErrUnknownFrame] = 1'b1;
    if (slverr) begin
      env.expect_err[ErrSubmitFenced] = 1'b1;
    end else begin
      job.submit_cycle = cycle;
      env.board.expect_job(job);
      env.abort(tag);
      env.fenced[tag] = 1'b1;
    end
    env.board.polling = 1'b1;
    env.wait_idle(where);
    env.check_errors(where);
    if (env.fenced[tag]) env.release_tag(tag);
  end
  watch.running = 1'b0;

  $display("COVER unfence_meet hits %0d", hits);
  if (hits == 0) fail("no submit fell in the cycle its tag's fence was cleared");
  env.set_irq_enable(2'b11);
  good_jobs(env, 2, "after the submits");
endtask

// =============================================================================
// fence_meet
// =============================================================================

// Outcome of one flush: the held first beat of the second job flushes the
// first with INPUT_ERROR and fences its tag. An ABORT or TAG_RELEASE of the
// first tag may be aimed at it.
class nyl_flush_round;
  nyl_job first;
  nyl_job second;
  longint beat_to_access;
  longint push_to_beat;
  int status;
endclass

// The record of the first job is taken here with the poller stopped, because
// its status depends on the abort cycle
task automatic take_first_record(nyl_env env, nyl_flush_round round);
  bit [31:0] head0;
  bit [31:0] head1;
  nyl_job oldest;
  int tries;
  tries = 0;
  do begin
    env.read(RegCplHead0, head0);
    tries++;
  end while (!head0[31] && tries < 2000);
  if (!head0[31]) begin
    fail("no record of the flushed job");
    return;
  end
  env.read(RegCplHead1, head1);
  env.write(RegCplPop, $urandom);
  oldest = env.board.pending.pop_front();
  round.status = int'(head0[10:8]);
  if (oldest != round.first || int'(head0[7:0]) != round.first.cfg.tag)
    fail($sformatf("record of tag %0d, expected the flushed tag %0d", head0[7:0],
                   round.first.cfg.tag));
  if (head0[23:16] != 0 || head0[14:12] != 0 || head1[12:0] != 0)
    fail($sformatf("tag %0d: record 0x%08h 0x%08h carries counts", round.first.cfg.tag, head0,
                   head1));
  if (round.status != int'(DecAborted) && round.status != int'(DecInputError))
    fail($sformatf("tag %0d: status %0d, expected ABORTED or INPUT_ERROR", round.first.cfg.tag,
                   round.status));
  round.first.completed = 1'b1;
  round.first.status = round.status;
  env.board.done.push_back(round.first);
endtask

// One flush. With addr ABORT or TAG_RELEASE the write is called delay edges
// after the race starts, else no write is made.
task automatic flush_round(nyl_env env, nyl_meet_watch watch, bit [11:0] addr, int delay,
                           output nyl_flush_round round);
  nyl_in_frame frame;
  longint start;
  bit slverr;
  real rate;
  round = new();
  rate = error_rate(env.main_code_name(), RateLow);
  round.first = env.new_job(0);
  round.first.label = "flushed by a later frame";
  round.second = env.make_job(0, rate, 20, "behind the flushed job");
  round.first.expect_kind = ExpectInputError;
  env.board.stop();
  env.submit(round.first);
  env.submit(round.second);
  env.wait_cycles(10);
  if (env.source.vif.tready !== 1'b1) fail("s_axis_tready low with the first job waiting");

  frame = env.frame_of(round.second);
  round.second.in_frame = frame;
  if (addr == RegAbort || addr == RegTagRelease)
    meet_race(env, watch, frame, delay, addr, {24'b0, 8'(round.first.cfg.tag)}, start, slverr);
  else meet_race(env, watch, frame, -1, '0, '0, start, slverr);
  if (slverr) fail($sformatf("write to 0x%03h refused", addr));
  round.push_to_beat = watch.beat - start - MeetLead;
  round.beat_to_access = watch.access - watch.beat;

  if (addr == RegAbort) begin
    take_first_record(env, round);
    env.allow_err[ErrAbortMiss] = round.status == int'(DecInputError);
  end
  env.board.polling = 1'b1;
  env.wait_idle("flush");
  env.check_errors("flush");
  env.fenced[round.first.cfg.tag] = 1'b1;
endtask

// TAG_RELEASE of a tag in the cycle a flush fences it. The flush cycle is
// found from the ports first: an ABORT of the first job, swept around the
// held beat, ends it ABORTED before the flush and INPUT_ERROR in the flush
// cycle and after it, so the first INPUT_ERROR offset marks the flush. The
// fence is set in the cycle after the flush. The release is aimed from two
// cycles before to two after the flush. The tag must stay fenced when the
// release comes before the fence is set or in its cycle, and be free after
// it. A submit of the tag tells which.
task automatic test_fence_meet(nyl_env env);
  nyl_meet_watch watch;
  nyl_flush_round round;
  longint start;
  bit slverr;
  int call_to_access;
  int push_to_beat;
  int flush_offset;
  int aborted;
  int flushed;
  int hits;
  longint offsets[$];
  int statuses[$];
  env.load_code(0, env.code(env.main_code_name()));
  full_rate(env);
  watch = new();
  fork
    meet_watch(env, watch);
  join_none

  // Write latency and beat timing
  env.board.stop();
  meet_race(env, watch, null, 2, RegIrqEnable, env.irq_enable, start, slverr);
  call_to_access = int'(watch.access - start) - 2;
  flush_round(env, watch, '0, -1, round);
  push_to_beat = int'(round.push_to_beat);
  note($sformatf("call to access %0d, push to held beat %0d", call_to_access, push_to_beat));
  env.release_tag(round.first.cfg.tag);

  // ABORT swept around the held beat
  for (int offset = -1; offset <= 7; offset++) begin
    int delay;
    delay = MeetLead + push_to_beat - call_to_access + offset;
    if (delay < 0) begin
      fail($sformatf("abort aimed %0d cycles before the race starts", -delay));
      continue;
    end
    flush_round(env, watch, RegAbort, delay, round);
    note($sformatf("abort %0d cycles after the held beat: status %0d", round.beat_to_access,
                   round.status));
    offsets.push_back(round.beat_to_access);
    statuses.push_back(round.status);
    env.release_tag(round.first.cfg.tag);
  end
  flush_offset = 1 << 20;
  aborted = 0;
  flushed = 0;
  foreach (offsets[index])
  if (statuses[index] == int'(DecInputError)) begin
    flushed++;
    if (offsets[index] < flush_offset) flush_offset = int'(offsets[index]);
  end else begin
    aborted++;
  end
  if (aborted == 0 || flushed == 0) begin
    fail($sformatf("flush cycle not bracketed: %0d ABORTED, %0d INPUT_ERROR", aborted, flushed));
    return;
  end
  foreach (offsets[index])
  if ((offsets[index] >= flush_offset) != (statuses[index] == int'(DecInputError)))
    fail($sformatf("abort %0d cycles after the held beat ended status %0d, flush at %0d",
                   offsets[index], statuses[index], flush_offset));
  note($sformatf("flush %0d cycles after the held beat", flush_offset));

  // TAG_RELEASE aimed at the flush
  hits = 0;
  for (int offset = -2; offset <= 2; offset++) begin
    nyl_job probe;
    int delay;
    int tag;
    bit fenced;
    string where;
    delay = MeetLead + push_to_beat + flush_offset - call_to_access + offset;
    flush_round(env, watch, RegTagRelease, delay, round);
    tag = round.first.cfg.tag;
    fenced = round.beat_to_access <= flush_offset + 1;
    where = $sformatf("release %0d cycles after the flush", round.beat_to_access - flush_offset);
    if (round.beat_to_access == flush_offset + 1) hits++;

    // A submit of the tag shows the fence
    env.board.stop();
    probe = env.new_job(0);
    probe.label = "submitted after the release";
    probe.expect_kind = ExpectAborted;
    probe.cfg.tag = tag;
    env.stage(probe);
    env.apb.write(RegSubmit, {24'($urandom), 8'(tag)}, slverr);
    note($sformatf("%s: submit %s", where, slverr ? "refused" : "accepted"));
    if (slverr != fenced)
      fail($sformatf("%s: tag %s, expected %s", where, slverr ? "fenced" : "free",
                     fenced ? "fenced" : "free"));
    if (slverr) begin
      env.expect_err[ErrSubmitFenced] = 1'b1;
    end else begin
      probe.submit_cycle = cycle;
      env.board.expect_job(probe);
      env.abort(tag);
    end
    env.board.polling = 1'b1;
    env.wait_idle(where);
    env.check_errors(where);
    env.release_tag(tag);
  end
  watch.running = 1'b0;

  $display("COVER fence_meet hits %0d", hits);
  if (hits == 0) fail("no TAG_RELEASE fell in the cycle the flush sets the fence");
  good_jobs(env, 2, "after the releases");
endtask
