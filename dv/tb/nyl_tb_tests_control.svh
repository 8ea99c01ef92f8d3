// =============================================================================
// nyl_tb_tests_control.svh
// Framing, abort and queue tests
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Frame of a chosen length, padded with random beats, TLAST on its last beat
function automatic nyl_in_frame sized_frame(nyl_env env, nyl_job job, int length);
  nyl_in_frame frame;
  frame = new();
  frame.tid = job.cfg.tag;
  for (int index = 0; index < length; index++) begin
    nyl_beat_t beat;
    if (index < job.beats.size()) beat = job.beats[index];
    else for (int word = 0; word < 8; word++) beat[32*word+:32] = env.random.next();
    frame.beats.push_back(beat & nyl_lane_mask(job.code.z));
    frame.last.push_back(index == length - 1);
  end
  return frame;
endfunction

// Good jobs that must decode after a special case
task automatic good_jobs(nyl_env env, int count, string where);
  nyl_job jobs[$];
  for (int index = 0; index < count; index++)
    jobs.push_back(env.make_job(0, error_rate(env.main_code_name(), RateLow), 20, where));
  env.run_jobs(jobs);
  env.wait_idle(where);
endtask

// A job that runs to its limit, to keep the core busy
function automatic nyl_job slow_job(nyl_env env, int limit);
  nyl_job job;
  for (int tries = 0; tries < 20; tries++) begin
    job = env.make_job(0, 3.0 * error_rate(env.main_code_name(), RateHigh), limit, "slow");
    if (job.result.status == DecLimit) return job;
  end
  fail($sformatf("no slow job found: %s", job.result.describe()));
  return job;
endfunction

// The sink has not seen a beat of the job yet, so the job is not in OUTPUT
function automatic void expect_no_output(nyl_env env, nyl_job job, string where);
  bit seen;
  seen = job.completed || (env.sink.current != null && env.sink.current.tid == job.cfg.tag) ||
      (env.sink.shown_valid && env.sink.shown_tid == job.cfg.tag);
  foreach (env.sink.frames[index]) if (env.sink.frames[index].tid == job.cfg.tag) seen = 1'b1;
  if (seen) fail($sformatf("%s: output of tag %0d started before the abort", where, job.cfg.tag));
endfunction

task automatic wait_accepted(nyl_env env, nyl_in_frame frame, int beats);
  while (frame.accepted < beats) @(posedge env.ctrl.clk);
endtask

task automatic wait_frame_done(nyl_env env, nyl_in_frame frame);
  while (!frame.done) @(posedge env.ctrl.clk);
endtask

// Wait until the sink holds off a shown beat of the tag, the TLAST beat when asked
task automatic wait_shown(nyl_env env, int tag, bit last_only);
  do
    @(posedge env.ctrl.clk);
  while (!(env.sink.shown_valid && env.sink.shown_tid == tag && env.sink.credits == 0 &&
           (!last_only || env.sink.shown_last)));
endtask

task automatic sink_free(nyl_env env);
  env.sink.use_credits = 1'b0;
  env.sink.hold = 1'b0;
endtask

// =============================================================================
// framing
// =============================================================================

task automatic test_framing(nyl_env env);
  nyl_job jobs[$];
  nyl_job job;
  nyl_job stale;
  nyl_in_frame frame;
  string name;
  real rate;
  int unknown_tag;
  int length;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  random_pacing(env);

  // The third job's frame arrives before the second's
  for (int index = 0; index < 3; index++) jobs.push_back(env.make_job(0, rate, 20, "framing"));
  foreach (jobs[index]) env.submit(jobs[index]);
  jobs[1].expect_kind = ExpectInputError;
  jobs[1].label = "frame missing";
  env.send(jobs[0]);
  env.send(jobs[2]);
  env.wait_idle("missing frame");
  env.fenced[jobs[1].cfg.tag] = 1'b1;
  env.check_errors("missing frame");
  stale = jobs[1];

  // The fenced tag is refused until its stale frame is discarded
  job   = env.make_job(0, rate, 20, "fenced resubmit");
  env.submit_refused(job, stale.cfg.tag, ErrSubmitFenced);
  env.check_errors("fenced resubmit");
  frame = env.frame_of(stale);
  env.source.push(frame);
  wait_frame_done(env, frame);
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.wait_cycles(20);
  env.check_errors("stale frame with no job waiting");
  env.fenced[stale.cfg.tag] = 1'b0;
  env.submit(job, stale.cfg.tag);
  env.send(job);
  env.wait_idle("resubmit after stale frame");

  // Three frames missing, the fourth job loads
  jobs.delete();
  for (int index = 0; index < 5; index++) jobs.push_back(env.make_job(0, rate, 20, "framing"));
  for (int index = 0; index < 4; index++) env.submit(jobs[index]);
  for (int index = 0; index < 3; index++) begin
    jobs[index].expect_kind = ExpectInputError;
    jobs[index].label = "frame missing";
  end
  env.send(jobs[3]);
  env.wait_idle("three frames missing");
  for (int index = 0; index < 3; index++) env.fenced[jobs[index].cfg.tag] = 1'b1;
  env.check_errors("three frames missing");

  // One fence released, two cleared by stale frames that arrive while a job waits
  env.release_tag(jobs[1].cfg.tag);
  job = env.make_job(0, rate, 20, "released tag");
  env.submit(job, jobs[1].cfg.tag);
  env.send(job);
  env.submit(jobs[4]);
  env.source.push(env.frame_of(jobs[0]));
  env.source.push(env.frame_of(jobs[2]));
  env.send(jobs[4]);
  env.wait_idle("stale frames");
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("stale frames");
  env.fenced[jobs[0].cfg.tag] = 1'b0;
  env.fenced[jobs[2].cfg.tag] = 1'b0;
  job = env.make_job(0, rate, 20, "after stale frame");
  env.submit(job, jobs[0].cfg.tag);
  env.send(job);
  env.wait_idle("resubmit after stale frames");

  // Frame of a job aborted while QUEUED
  job = env.make_job(0, rate, 20, "aborted while queued");
  job.expect_kind = ExpectAborted;
  env.submit(job);
  env.abort(job.cfg.tag);
  env.fenced[job.cfg.tag] = 1'b1;
  env.wait_idle("abort while queued");
  stale = job;
  job   = env.make_job(0, rate, 20, "fenced resubmit");
  env.submit_refused(job, stale.cfg.tag, ErrSubmitFenced);
  env.check_errors("fenced after abort");
  frame = env.frame_of(stale);
  env.source.push(frame);
  wait_frame_done(env, frame);
  env.wait_cycles(20);
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("frame of an aborted job");
  env.fenced[stale.cfg.tag] = 1'b0;
  env.submit(job, stale.cfg.tag);
  env.send(job);
  env.wait_idle("resubmit after aborted frame");

  // Unknown tag while a job waits
  job = env.make_job(0, rate, 20, "behind unknown frame");
  env.submit(job);
  unknown_tag = env.alloc_tag();
  env.source.push(env.frame_of(job, unknown_tag));
  env.send(job);
  env.wait_idle("unknown tag");
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("unknown tag");

  // Unknown tag with no job waiting is held until one waits
  unknown_tag = env.alloc_tag();
  job = env.make_job(0, rate, 20, "behind held unknown frame");
  frame = env.frame_of(job, unknown_tag);
  env.source.push(frame);
  env.wait_cycles(300);
  if (frame.accepted != 0) fail("input beat accepted while no job was waiting");
  env.submit(job);
  env.send(job);
  env.wait_idle("held unknown tag");
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("held unknown tag");

  // Two frames for one tag, the second discarded
  job = env.make_job(0, rate, 20, "twice sent");
  env.submit(job);
  env.send(job);
  env.source.push(env.frame_of(job));
  good_jobs(env, 2, "after duplicate frame");
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("duplicate frame");

  // Short and long frames, each followed by good jobs
  length = job.code.cols * job.cfg.planes;
  for (int kind = 0; kind < 5; kind++) begin
    int lengths[5];
    lengths = '{1, length - 5, length - 1, length + 1, length + 40};
    job = env.make_job(0, rate, 20, $sformatf("frame of %0d beats", lengths[kind]));
    job.expect_kind = ExpectInputError;
    env.submit(job);
    frame = sized_frame(env, job, lengths[kind]);
    frame.scramble_tid = 1'b1;
    job.in_frame = frame;
    env.source.push(frame);
    good_jobs(env, 2, "after a frame of the wrong length");
  end
  env.check_errors("frame lengths");

  // TID is sampled on the first beat only
  jobs.delete();
  for (int index = 0; index < 3; index++) begin
    job = env.make_job(0, rate, 20, "scrambled TID");
    env.submit(job);
    frame = env.frame_of(job);
    frame.scramble_tid = 1'b1;
    job.in_frame = frame;
    env.source.push(frame);
  end
  env.wait_idle("scrambled TID");
endtask

// =============================================================================
// abort
// =============================================================================

task automatic test_abort(nyl_env env);
  nyl_job jobs[$];
  nyl_job job;
  nyl_job slow;
  nyl_in_frame frame;
  string name;
  real rate;
  int half;
  int beats;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  random_pacing(env);

  // QUEUED
  job = env.make_job(0, rate, 20, "abort while queued");
  job.expect_kind = ExpectAborted;
  env.submit(job);
  env.wait_cycles(int'(env.random.next() % 50));
  env.abort(job.cfg.tag);
  env.fenced[job.cfg.tag] = 1'b1;
  env.wait_idle("abort while queued");
  env.release_tag(job.cfg.tag);
  good_jobs(env, 1, "after abort while queued");

  // LOADING, the rest of the frame is discarded
  job = env.make_job(0, rate, 20, "abort while loading");
  job.expect_kind = ExpectAborted;
  half = job.beats.size() / 2;
  env.submit(job);
  frame = env.frame_of(job);
  frame.hold_at = half;
  job.in_frame = frame;
  env.source.push(frame);
  wait_accepted(env, frame, half);
  env.wait_cycles(5);
  env.abort(job.cfg.tag);
  env.wait_cycles(int'(env.random.next() % 40));
  frame.hold_at = -1;
  env.wait_idle("abort while loading");
  good_jobs(env, 2, "after abort while loading");

  // READY, behind a job that runs to its limit
  slow = slow_job(env, 30);
  job = env.make_job(0, rate, 20, "abort while ready");
  job.expect_kind = ExpectAborted;
  env.submit(slow);
  env.submit(job);
  env.send(slow);
  env.send(job);
  wait_frame_done(env, job.in_frame);
  env.wait_cycles(2 * job.code.iteration_length);
  expect_no_output(env, slow, "abort while ready");
  env.abort(job.cfg.tag);
  env.wait_idle("abort while ready");

  // DECODING
  job = slow_job(env, 30);
  job.expect_kind = ExpectAborted;
  job.label = "abort while decoding";
  env.submit(job);
  env.send(job);
  wait_frame_done(env, job.in_frame);
  env.wait_cycles(3 * job.code.iteration_length + int'(env.random.next() % 1000));
  expect_no_output(env, job, "abort while decoding");
  env.abort(job.cfg.tag);
  env.wait_idle("abort while decoding");
  good_jobs(env, 2, "after abort while decoding");

  // OUTPUT under backpressure, the shown beat stays before the early close
  for (int step = 0; step < 3; step++) begin
    beats = (step == 1) ? 1 + int'(env.random.next() % (env.slot_code[0].info_cols() - 2)) : 0;
    job = env.make_job(0, rate, 20, $sformatf("abort during output after %0d beats", beats));
    job.expect_kind = ExpectAborted;
    job.early_beats = beats + 1;
    env.sink.use_credits = 1'b1;
    env.sink.credits = beats;
    env.submit(job);
    env.send(job);
    wait_shown(env, job.cfg.tag, 1'b0);
    env.wait_cycles(int'(env.random.next() % 30));
    env.abort(job.cfg.tag);
    env.wait_cycles(int'(env.random.next() % 30));
    if (step == 2) env.sink.ready_percent = 40;
    sink_free(env);
    env.wait_idle("abort during output");
    random_pacing(env);
  end

  // Too late on a TLAST beat shown under backpressure
  job = env.make_job(0, rate, 20, "abort on the TLAST beat");
  env.sink.use_credits = 1'b1;
  env.sink.credits = job.code.info_cols() - 1;
  env.submit(job);
  env.send(job);
  wait_shown(env, job.cfg.tag, 1'b1);
  env.wait_cycles(1 + int'(env.random.next() % 30));
  env.abort(job.cfg.tag);
  env.expect_err[ErrLateAbort] = 1'b1;
  env.wait_cycles(int'(env.random.next() % 30));
  sink_free(env);
  env.wait_idle("abort on the TLAST beat");
  env.check_errors("abort on the TLAST beat");

  // Too late after TLAST, with the record held by a full completion queue
  env.board.stop();
  jobs.delete();
  for (int index = 0; index < CplDepth; index++)
    jobs.push_back(env.make_job(0, rate, 20, "filling the completion queue"));
  env.run_jobs(jobs);
  wait_records(env, CplDepth, 0);
  job = env.make_job(0, rate, 20, "abort with its completion held");
  env.submit(job);
  env.send(job);
  while (!(env.sink.frames.size() != 0 && env.sink.frames[$].tid == job.cfg.tag))
    @(posedge env.ctrl.clk);
  env.wait_cycles(50);
  env.check_queue_status(1, CplDepth, "completion held");
  env.abort(job.cfg.tag);
  env.wait_cycles(20);
  env.check_queue_status(1, CplDepth, "completion held after the abort");
  env.check_errors("abort with its completion held, before the record is pushed");
  env.expect_err[ErrLateAbort] = 1'b1;
  env.board.polling = 1'b1;
  env.wait_idle("abort with its completion held");
  env.check_errors("abort with its completion held");

  // Abort-all across DECODING, LOADING and QUEUED (two banks, so no READY job here)
  jobs.delete();
  jobs.push_back(slow_job(env, 30));
  for (int index = 1; index < 5; index++) jobs.push_back(env.make_job(0, rate, 20, "abort all"));
  foreach (jobs[index]) begin
    jobs[index].expect_kind = ExpectAborted;
    env.submit(jobs[index]);
  end
  env.send(jobs[0]);
  half = jobs[1].beats.size() / 2;
  frame = env.frame_of(jobs[1]);
  frame.hold_at = half;
  jobs[1].in_frame = frame;
  env.source.push(frame);
  wait_accepted(env, frame, half);
  env.wait_cycles(2 * jobs[0].code.iteration_length);
  expect_no_output(env, jobs[0], "abort all");
  env.abort_all();
  for (int index = 2; index < 5; index++) env.fenced[jobs[index].cfg.tag] = 1'b1;
  env.wait_cycles(20);
  frame.hold_at = -1;
  env.wait_idle("abort all");
  env.check_errors("abort all");
  env.release_tag(jobs[2].cfg.tag);
  env.release_tag(jobs[3].cfg.tag);
  env.source.push(env.frame_of(jobs[4]));
  env.wait_frames_sent();
  env.wait_cycles(20);
  env.fenced[jobs[4].cfg.tag] = 1'b0;
  env.expect_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("stale frame after abort all");

  // Abort that finds nothing
  env.abort_all();
  env.expect_err[ErrAbortMiss] = 1'b1;
  env.check_errors("abort all with no job");
  env.abort(env.alloc_tag());
  env.expect_err[ErrAbortMiss] = 1'b1;
  env.check_errors("abort of an unknown tag");
  job = env.board.done[$];
  env.abort(job.cfg.tag);
  env.expect_err[ErrAbortMiss] = 1'b1;
  env.check_errors("abort of a completed job");

  // Second abort of a job still waiting behind a slow one
  slow = slow_job(env, 20);
  job = env.make_job(0, rate, 20, "aborted twice");
  job.expect_kind = ExpectAborted;
  env.submit(slow);
  env.submit(job);
  env.send(slow);
  env.abort(job.cfg.tag);
  env.wait_cycles(100);
  env.abort(job.cfg.tag);
  env.fenced[job.cfg.tag] = 1'b1;
  env.wait_idle("aborted twice");
  env.check_errors("aborted twice");
  env.release_tag(job.cfg.tag);

  good_jobs(env, 4, "after aborts");
endtask

// Wait until the completion queue holds a number of records
task automatic wait_records(nyl_env env, int records, int outstanding);
  bit [31:0] data;
  do begin
    env.wait_cycles(50);
    env.read(RegQueueStatus, data);
  end while (int'(data[12:8]) != records || int'(data[4:0]) != outstanding);
endtask

// =============================================================================
// queues
// =============================================================================

task automatic test_queues(nyl_env env);
  nyl_job jobs[$];
  nyl_job job;
  nyl_job extra;
  string name;
  real rate;
  bit [31:0] data;
  bit slverr;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));
  random_pacing(env);

  // Sixteen outstanding, then refused submits in table order
  for (int index = 0; index < JobDepth; index++) begin
    jobs.push_back(env.make_job(0, rate, 20, "queue fill"));
    env.submit(jobs[index]);
  end
  env.check_queue_status(JobDepth, 0, "sixteen outstanding");
  extra = env.make_job(0, rate, 20, "seventeenth");
  env.submit_refused(extra, env.alloc_tag(), ErrSubmitFull);
  env.check_errors("seventeenth submit");
  env.submit_refused(extra, jobs[3].cfg.tag, ErrSubmitFull);
  env.check_errors("seventeenth submit with a duplicate tag");
  foreach (jobs[index]) env.send(jobs[index]);
  env.wait_idle("sixteen outstanding");

  // Duplicate tag
  job = env.make_job(0, rate, 20, "duplicate tag");
  env.submit(job);
  extra = env.make_job(0, rate, 20, "duplicate");
  env.submit_refused(extra, job.cfg.tag, ErrSubmitTag);
  env.check_errors("duplicate tag");
  env.send(job);
  env.wait_idle("duplicate tag");

  // Invalid code slot, ahead of a feature fault
  extra = env.make_job(0, rate, 20, "invalid slot");
  extra.cfg.code_slot = 3;
  env.submit_refused(extra, env.alloc_tag(), ErrSubmitCode);
  env.check_errors("invalid code slot");
  extra.cfg.planes = 0;
  env.submit_refused(extra, env.alloc_tag(), ErrSubmitCode);
  env.check_errors("invalid code slot and zero planes");

  // Features
  extra = env.make_job(0, rate, 20, "zero planes");
  extra.cfg.planes = 0;
  env.submit_refused(extra, env.alloc_tag(), ErrSubmitFeature);
  env.check_errors("zero planes");
  for (int planes = 2; planes <= 3; planes++) begin
    job = env.new_job(0);
    job.cfg.planes = planes;
    job.label = $sformatf("%0d planes", planes);
    env.add_noise(job, rate);
    env.channel.llr_table(planes, 3.5, job.cfg.llr);
    if (env.soft_built) begin
      env.predict(job);
      env.submit(job);
      env.send(job);
      env.wait_idle("soft input");
    end else begin
      env.submit_refused(job, env.alloc_tag(), ErrSubmitFeature);
      env.check_errors("planes without soft input");
    end
  end
  job = env.new_job(0);
  job.cfg.ed_enable = 1'b1;
  job.label = "early decision";
  env.add_noise(job, rate);
  if (env.ed_built) begin
    env.predict(job);
    env.submit(job);
    env.send(job);
    env.wait_idle("early decision");
  end else begin
    env.submit_refused(job, env.alloc_tag(), ErrSubmitFeature);
    env.check_errors("early decision not built");
  end

  // A full completion queue holds the pipeline and loses nothing
  env.board.stop();
  jobs.delete();
  for (int index = 0; index < CplDepth + 4; index++)
    jobs.push_back(env.make_job(0, rate, 20, "completion queue full"));
  for (int index = 0; index < CplDepth; index++) begin
    env.submit(jobs[index]);
    env.send(jobs[index]);
  end
  wait_records(env, CplDepth, 0);
  env.check_queue_status(0, CplDepth, "completion queue full");
  for (int index = CplDepth; index < CplDepth + 4; index++) begin
    env.submit(jobs[index]);
    env.send(jobs[index]);
  end
  // Two banks hold the first two extra jobs, the others wait for their frames
  env.wait_cycles(6 * jobs[0].code.iteration_length);
  env.check_queue_status(4, CplDepth, "completions held");
  env.expect_read(RegCplHead0, 32'h8000_00FF, {1'b1, 23'b0, 8'(jobs[0].cfg.tag)}, "head held");
  env.check_irq("completion queue full");
  env.board.polling = 1'b1;
  env.wait_idle("completion queue full");

  // Pop of an empty queue
  env.board.stop();
  env.expect_read(RegCplHead0, '1, '0, "empty head");
  env.expect_read(RegCplHead1, '1, '0, "empty head");
  env.write_refused(RegCplPop, $urandom, ErrPopEmpty);
  env.check_errors("pop of an empty queue");
  env.check_queue_status(0, 0, "after pop of an empty queue");
  env.board.polling = 1'b1;

  // Code writes to a slot in use are refused and change nothing
  job = env.make_job(0, rate, 20, "slot in use");
  env.submit(job);
  env.write_refused(reg_code_cfg(0), env.header_word(job.code, 1'b1), ErrCodeLocked);
  env.write_refused(reg_code_cfg(0), '0, ErrCodeLocked);
  env.write_refused(reg_code_deg(0, 0), 32'h0, ErrCodeLocked);
  env.write(RegCtAddr, 32'h0000_0000);
  env.write_refused(RegCtData, 32'h0000_0101, ErrCodeLocked);
  env.check_errors("code writes to a slot in use");
  env.send(job);
  env.wait_idle("slot in use");

  // A valid slot with no job locks its table and degrees
  env.write_refused(reg_code_deg(0, 1), 32'h0, ErrCodeLocked);
  env.write(RegCtAddr, 32'h0000_0005);
  env.write_refused(RegCtData, 32'h0000_0000, ErrCodeLocked);
  env.check_errors("table writes to a valid slot");
  env.expect_read(RegCtAddr, 32'h0003_03FF, 32'h0000_0005, "CT_ADDR after a refused write");
  good_jobs(env, 2, "after refused table writes");

  // Header ranges
  check_headers(env);

  // Table writes to other slots while a code decodes
  jobs.delete();
  for (int index = 0; index < 6; index++)
    jobs.push_back(env.make_job(0, error_rate(name, RateMid), 20, "decoding during a load"));
  env.run_jobs(jobs);
  env.load_code(1, env.code(env.hazard_code_name()));
  env.load_code(2, env.code(name));
  env.wait_idle("load during decode");
  jobs.delete();
  for (int index = 0; index < 6; index++)
    jobs.push_back(env.make_job(
                   1 + index % 2,
                   error_rate(
                       (index % 2 == 0) ? env.hazard_code_name() : name, RateMid
                   ),
                   20,
                   "after a load during decode"
                   ));
  env.run_jobs(jobs);
  env.wait_idle("codes loaded during decode");

  // Register access faults
  check_access(env);
  good_jobs(env, 2, "after access faults");
endtask

task automatic check_headers(nyl_env env);
  nyl_code code;
  bit [31:0] header;
  nyl_job job;
  code = env.code(env.main_code_name());

  // Rows, columns and degrees out of range, on a free slot
  env.write(reg_code_cfg(3), '0);
  for (int word = 0; word < 4; word++)
    env.write(reg_code_deg(3, word), env.degree_word(code, word));
  for (int kind = 0; kind < 4; kind++) begin
    header = env.header_word(code, 1'b1);
    case (kind)
      0: header[4:0] = 5'd3;
      1: header[4:0] = 5'd21;
      2: header[15:8] = 8'(header[4:0]);
      default: header[15:8] = 8'd153;
    endcase
    env.write_refused(reg_code_cfg(3), header, ErrCodeHeader);
    env.check_errors("header out of range");
  end
  for (int kind = 0; kind < 2; kind++) begin
    header = env.degree_word(code, 0);
    header[5:0] = (kind == 0) ? 6'd3 : 6'd41;
    env.write(reg_code_deg(3, 0), header);
    env.write_refused(reg_code_cfg(3), env.header_word(code, 1'b1), ErrCodeHeader);
    env.check_errors("degree out of range");
  end
  env.expect_read(reg_code_cfg(3), 32'h8000_0000, 32'h0, "slot after refused headers");
  job = env.make_job(0, 0.001, 20, "refused slot");
  job.cfg.code_slot = 3;
  env.submit_refused(job, env.alloc_tag(), ErrSubmitCode);
  env.check_errors("submit to a refused slot");

  // Entry index at the table depth
  env.write(RegCtAddr, {14'b0, 2'd3, 6'b0, 10'(TableDepth)});
  begin
    bit slverr;
    bit [31:0] data;
    env.apb.write(RegCtData, 32'h0, slverr);
    if (!slverr) fail("CT_DATA write at entry 800 accepted");
    env.read(RegErrStatus, data);
    if (data[ErrCodeLocked] == data[ErrCodeHeader])
      fail($sformatf(
           "CT_DATA write at entry 800 set %s, expected CODE_LOCKED or CODE_HEADER", err_names(data)
           ));
    env.allow_err[ErrCodeLocked] = 1'b1;
    env.allow_err[ErrCodeHeader] = 1'b1;
    env.check_errors("entry index 800");
  end

  // Window auto-increment and readback
  env.write(RegCtAddr, {14'b0, 2'd3, 6'b0, 10'd17});
  repeat (3) env.write(RegCtData, 32'h0000_0000);
  env.expect_read(RegCtAddr, 32'h0003_03FF, {14'b0, 2'd3, 6'b0, 10'd20}, "CT_ADDR increment");
  env.expect_read(reg_code_deg(3, 1), 32'h3FFF_FFFF, env.degree_word(code, 1), "CODE_DEG readback");
endtask

task automatic check_access(nyl_env env);
  bit [11:0] unmapped [$];
  bit [11:0] read_only[$];
  bit [31:0] data;
  bit [31:0] earlier;
  env.board.stop();
  unmapped = '{
      12'h00C,
      12'h03C,
      12'h04C,
      12'h058,
      12'h07C,
      12'h098,
      12'h0BC,
      12'h0FC,
      12'h120,
      12'h200,
      12'h400,
      12'hFFC
  };
  read_only = '{
      RegId,
      RegCapability,
      RegLimits,
      RegQueueStatus,
      RegCplHead0,
      RegCplHead1,
      RegIrqStatus,
      RegPerfBusy,
      RegPerfUseful,
      RegPerfStall,
      RegPerfPostWr,
      RegPerfSignWr,
      RegPerfMagWr,
      RegPerfJobs
  };

  // Unmapped reads and writes, read-only writes
  foreach (unmapped[index]) begin
    env.read_refused(unmapped[index]);
    env.check_errors("unmapped read");
    env.write_refused(unmapped[index], $urandom, ErrBadAccess);
    env.check_errors("unmapped write");
  end
  foreach (read_only[index]) begin
    env.write_refused(read_only[index], $urandom, ErrBadAccess);
    env.check_errors("read-only write");
  end
  env.expect_read(RegId, '1, IdValue, "ID after a write");

  // Partial strobes change nothing
  env.write(RegJobCfg, 32'h0001_1405);
  env.write_refused(RegJobCfg, 32'h000F_FFFF, ErrBadAccess, 4'b0111);
  env.write_refused(RegJobCfg, 32'h000F_FFFF, ErrBadAccess, 4'b0000);
  env.expect_read(RegJobCfg, 32'h000F_FFFF, 32'h0001_1405, "JOB_CFG after partial strobes");
  env.write_refused(RegSubmit, {24'b0, 8'(env.alloc_tag())}, ErrBadAccess, 4'b1110);
  env.check_queue_status(0, 0, "partial-strobe submit");
  env.read(RegErrStatus, earlier);
  env.write_refused(RegErrStatus, '1, ErrBadAccess, 4'b1101);
  env.read(RegErrStatus, data);
  if ((data & earlier) != earlier) fail("partial-strobe ERR_STATUS write cleared bits");
  env.check_errors("partial strobes");
  env.staged_valid = 1'b0;

  // Readback of the writable fields
  env.write(RegJobLlr0, 32'h8011_F27F);
  env.write(RegJobLlr1, 32'h0102_FEFD);
  env.write(RegJobThr, 32'h7F40_2001);
  env.expect_read(RegJobLlr0, '1, 32'h8011_F27F, "JOB_LLR0");
  env.expect_read(RegJobLlr1, '1, 32'h0102_FEFD, "JOB_LLR1");
  env.expect_read(RegJobThr, 32'h7F7F_7F7F, 32'h7F40_2001, "JOB_THR");
  env.expect_read(RegCtData, '1, '0, "CT_DATA reads zero");
  env.set_irq_enable(2'b01);
  env.expect_read(RegIrqEnable, 32'h3, 32'h1, "IRQ_ENABLE");

  // Interrupt against each enable with a sticky error set
  env.read_refused(12'h00C);
  for (int enables = 0; enables < 4; enables++) begin
    env.set_irq_enable(2'(enables));
    env.check_irq($sformatf("IRQ_ENABLE %0d with BAD_ACCESS set", enables));
  end
  env.check_errors("interrupt");
  env.check_irq("errors cleared");

  // One W1C bit clears alone
  env.read_refused(12'h00C);
  env.write_refused(RegCplPop, 32'h0, ErrPopEmpty);
  env.write(RegErrStatus, 32'h1 << ErrBadAccess);
  env.expect_read(RegErrStatus, '1, 32'h1 << ErrPopEmpty, "W1C of one bit");
  env.expect_err[ErrBadAccess] = 1'b0;
  env.check_errors("W1C");
  env.set_irq_enable(2'b11);
  env.staged_valid  = 1'b0;
  env.board.polling = 1'b1;
endtask

// =============================================================================
// abort_traffic
// =============================================================================

// Abort by tag, or every job, with the state of each job taken before the
// write and one edge after it. The scoreboard judges the status and the
// beats of an early close by the access cycle against the cycles the beats
// were first shown, and the sticky bits follow the states on both sides.
task automatic abort_window(nyl_env env, nyl_job target, bit all, ref int hits[8],
                            ref int aborts);
  nyl_job_state_e state_before[int];
  nyl_job jobs[$];
  longint unsigned done_cycle;
  longint unsigned abort_cycle;
  bit polling;
  bit all_done_before;
  bit all_done_after;

  // Firmware does not poll while it aborts
  polling = env.board.polling;
  env.board.stop();
  foreach (env.board.pending[index]) begin
    nyl_job job;
    job = env.board.pending[index];
    state_before[job.cfg.tag] = env.job_state(job);
  end
  if (all) env.abort_all();
  else env.abort(target.cfg.tag);
  done_cycle = env.apb.done_cycle;
  abort_cycle = env.abort_cycle;
  @(posedge env.ctrl.clk);

  // Jobs submitted before the abort took effect
  if (all) begin
    foreach (env.board.pending[index])
    if (env.board.pending[index].submit_cycle <= done_cycle) jobs.push_back(env.board.pending[index]);
  end else begin
    jobs.push_back(target);
  end

  all_done_before = 1'b1;
  all_done_after = 1'b1;
  foreach (jobs[index]) begin
    nyl_job job;
    nyl_job_state_e from;
    nyl_job_state_e to;
    job = jobs[index];
    from = state_before.exists(job.cfg.tag) ? state_before[job.cfg.tag] : JobQueued;
    to = env.job_state(job);
    all_done_before &= from == JobDone;
    all_done_after &= to == JobDone;

    // A job aborted before keeps its first outcome, and a second abort may find it late
    if (job.expect_kind == ExpectAbortWindow) begin
      if (from <= JobLast && to >= JobLast) env.allow_err[ErrLateAbort] = 1'b1;
      continue;
    end
    aborts++;
    if (from == to) hits[from]++;
    job.expect_kind = ExpectAbortWindow;
    job.abort_from = from;
    job.abort_to = to;
    job.abort_cycle = longint'(abort_cycle);

    // Sticky bits, due when the state is certain
    if (from <= JobLast && to >= JobLast) env.allow_err[ErrLateAbort] = 1'b1;
    if (from == JobLast && to == JobLast) env.expect_err[ErrLateAbort] = 1'b1;
    if (!all && to == JobDone) env.allow_err[ErrAbortMiss] = 1'b1;
    if (!all && from == JobDone) env.expect_err[ErrAbortMiss] = 1'b1;

    // Aborted while QUEUED fences the tag until its frame is discarded
    if (from == JobQueued) begin
      env.fenced[job.cfg.tag] = 1'b1;
      env.allow_err[ErrUnknownFrame] = 1'b1;
    end
    note($sformatf("abort%s of tag %0d between states %s and %s", all ? " all" : "", job.cfg.tag,
                   from.name(), to.name()));
  end
  if (all && all_done_after) env.allow_err[ErrAbortMiss] = 1'b1;
  if (all && all_done_before) env.expect_err[ErrAbortMiss] = 1'b1;
  env.board.polling = polling;
endtask

// Jobs whose record has not been pushed
function automatic int outstanding_jobs(nyl_env env);
  int count;
  foreach (env.board.pending[index]) count += int'(env.job_state(env.board.pending[index]) != JobDone);
  return count;
endfunction

// Outstanding job in a state, not aborted yet, youngest first
function automatic nyl_job job_in_state(nyl_env env, nyl_job_state_e state);
  for (int index = env.board.pending.size() - 1; index >= 0; index--) begin
    nyl_job job;
    job = env.board.pending[index];
    if (job.expect_kind == ExpectModel && env.job_state(job) == state) return job;
  end
  return null;
endfunction

// Waits for a job in the state and aborts it; the output states are made by
// holding the sink at a chosen beat
task automatic abort_in_state(nyl_env env, nyl_job_state_e state, ref int hits[8],
                              ref int aborts);
  nyl_job job;
  nyl_job paused;
  longint unsigned deadline;
  int info_cols;
  info_cols = env.slot_code[0].info_cols();
  deadline = cycle + 40 * env.slot_code[0].iteration_length;
  paused = null;
  case (state)
    JobShown: env.sink.stop_at_beat = 1 + int'(env.random.next() % (info_cols - 2));
    JobLast: env.sink.stop_at_beat = info_cols - 1;
    JobLoading: begin
      // Pause the next frame halfway, because a short frame loads in a few cycles
      foreach (env.board.pending[index])
      if (paused == null && env.board.pending[index].expect_kind == ExpectModel &&
          env.job_state(env.board.pending[index]) == JobQueued &&
          env.board.pending[index].in_frame != null)
        paused = env.board.pending[index];
      if (paused != null) paused.in_frame.hold_at = 1 + paused.in_frame.beats.size() / 2;
    end
    default: ;
  endcase
  job = null;
  while (job == null && cycle < deadline) begin
    @(posedge env.ctrl.clk);
    if (state == JobShown || state == JobLast) begin
      if (env.sink.held && env.sink.taken_in_frame() >= env.sink.stop_at_beat) begin
        job = env.board.find(env.sink.shown_tid);
        if (job != null && job.expect_kind != ExpectModel) begin
          // Frame of a job aborted before, let it pass and stop the next
          int stop;
          job  = null;
          stop = env.sink.stop_at_beat;
          env.sink.stop_at_beat = -1;
          while (env.sink.mid_frame() || env.sink.held) @(posedge env.ctrl.clk);
          env.sink.stop_at_beat = stop;
        end
      end
    end else if (paused != null) begin
      if (paused.in_frame.accepted >= paused.in_frame.hold_at) job = paused;
    end else begin
      job = job_in_state(env, state);
    end
  end
  if (job != null) abort_window(env, job, 1'b0, hits, aborts);
  else note($sformatf("no job reached %s in time", state.name()));
  if (paused != null) paused.in_frame.hold_at = -1;
  env.wait_cycles(int'(env.random.next() % 20));
  env.sink.stop_at_beat = -1;
endtask

// Holds the poller until the completion queue is full, then aborts a job
// whose TLAST beat was taken while its record waits
task automatic abort_with_record_held(nyl_env env, ref int hits[8], ref int aborts);
  nyl_job job;
  bit [31:0] data;
  longint unsigned deadline;
  env.board.stop();
  deadline = cycle + 200 * env.slot_code[0].iteration_length;
  job = null;
  while (job == null && cycle < deadline) begin
    env.wait_cycles(20);
    env.read(RegQueueStatus, data);
    if (int'(data[12:8]) == CplDepth) job = job_in_state(env, JobLast);
  end
  if (job != null) begin
    env.wait_cycles(50);
    note($sformatf("completion queue full, tag %0d waits after its TLAST beat", job.cfg.tag));
    abort_window(env, job, 1'b0, hits, aborts);
  end else begin
    note("no record held behind a full completion queue in time");
  end
  env.board.polling = 1'b1;
endtask

task automatic test_abort_traffic(nyl_env env);
  nyl_job jobs[$];
  nyl_job_state_e targets[$];
  string name;
  int total;
  int hits[8];
  int aborts;
  bit feeding;
  int fenced_tags[$];
  name = env.main_code_name();
  env.load_code(0, env.code(name));
  total = env.count((env.lanes == 256) ? 56 : 96);

  // Every fourth job runs to a short limit, so READY and DECODING last
  for (int index = 0; index < total; index++)
    if (index % 4 == 1) jobs.push_back(env.make_job(0, 3.0 * error_rate(name, RateHigh), 8, "slow"));
    else jobs.push_back(env.make_job(0, error_rate(name, nyl_rate_e'(index % 3)), 20, "traffic"));

  targets = '{JobLast, JobQueued, JobLoading, JobReady, JobDecoding, JobShown, JobQueued,
              JobDecoding, JobShown, JobLast, JobReady, JobLoading};
  feeding = 1'b1;
  fork
    begin
      // A full stream of jobs, sixteen outstanding where the pipeline allows
      foreach (jobs[index]) begin
        if (index % 12 == 0) random_pacing(env);
        while (outstanding_jobs(env) >= JobDepth) @(posedge env.ctrl.clk);
        env.submit(jobs[index]);
        env.send(jobs[index]);
      end
      feeding = 1'b0;
    end
    begin
      abort_with_record_held(env, hits, aborts);
      foreach (targets[index]) begin
        if (!feeding) break;
        abort_in_state(env, targets[index], hits, aborts);
        // A random abort by tag, and twice an abort of every job
        if (index % 3 == 2 && env.board.pending.size() != 0) begin
          nyl_job job;
          int pick;
          pick = int'(env.random.next() % env.board.pending.size());
          job  = env.board.pending[pick];
          if (job.expect_kind == ExpectModel) abort_window(env, job, 1'b0, hits, aborts);
        end
        if (index == 5 || index == 10) abort_window(env, null, 1'b1, hits, aborts);
        env.wait_cycles(int'(env.random.next() % (2 * env.slot_code[0].iteration_length)));
      end
    end
  join
  env.wait_idle("abort traffic");
  env.allow_err[ErrUnknownFrame] = 1'b1;
  env.check_errors("abort traffic");

  // Every state was hit with the state certain on both sides of the abort
  for (nyl_job_state_e state = JobQueued; state <= JobDone; state = state.next()) begin
    $display("COVER abort_in_%s %0d", state.name(), hits[state]);
    if (hits[state] == 0 && state != JobOutput && state != JobDone)
      fail($sformatf("no abort landed with the job certainly in %s", state.name()));
    if (state == JobDone) break;
  end
  note($sformatf("%0d jobs aborted of %0d", aborts, total));

  // Stale frames were sent for every job, so no tag stays fenced
  foreach (env.fenced[tag])
  if (env.fenced[tag]) begin
    fenced_tags.push_back(tag);
    env.fenced[tag] = 1'b0;
  end
  full_rate(env);
  jobs.delete();
  for (int index = 0; index < 4; index++)
    jobs.push_back(env.make_job(0, error_rate(name, RateLow), 20, "after abort traffic"));
  foreach (jobs[index]) begin
    env.submit(jobs[index], (index < fenced_tags.size()) ? fenced_tags[index] : -1);
    env.send(jobs[index]);
  end
  env.wait_idle("after abort traffic");
endtask

// =============================================================================
// code_writes
// =============================================================================

// Some job on the slot is in DECODING
function automatic bit slot_decoding(nyl_env env, int slot);
  foreach (env.board.pending[index])
  if (env.board.pending[index].cfg.code_slot == slot &&
      env.job_state(env.board.pending[index]) == JobDecoding)
    return 1'b1;
  return 1'b0;
endfunction

// Writes to a slot that outstanding jobs use, all refused and changing nothing
task automatic locked_slot_writes(nyl_env env, int slot, nyl_code code);
  bit [31:0] header;
  bit [31:0] ct_addr;
  header = env.header_word(code, 1'b1);
  env.write_refused(reg_code_cfg(slot), '0, ErrCodeLocked);
  env.write_refused(reg_code_cfg(slot), header ^ 32'h0000_0101, ErrCodeLocked);
  for (int word = 0; word < 4; word++)
    env.write_refused(reg_code_deg(slot, word), ~env.degree_word(code, word), ErrCodeLocked);
  ct_addr = {14'b0, 2'(slot), 6'b0, 10'(env.random.next() % code.num_edges())};
  env.write(RegCtAddr, ct_addr);
  repeat (6) env.write_refused(RegCtData, {16'b0, 16'(env.random.next())}, ErrCodeLocked);
  env.expect_read(RegCtAddr, 32'h0003_03FF, ct_addr, "CT_ADDR after refused table writes");
  env.expect_read(reg_code_cfg(slot), 32'h8000_FF1F, header, "locked slot header");
  for (int word = 0; word < 4; word++)
    env.expect_read(reg_code_deg(slot, word), 32'h3FFF_FFFF, env.degree_word(code, word),
                    "locked slot degrees");
endtask

task automatic test_code_writes(nyl_env env);
  nyl_job jobs[$];
  nyl_job held;
  nyl_job last;
  nyl_code main_code;
  nyl_code hazard_code;
  string main_name;
  string hazard_name;
  bit decoding_seen;
  int refused;
  int accepted;
  main_name   = env.main_code_name();
  hazard_name = env.hazard_code_name();
  main_code   = env.code(main_name);
  hazard_code = env.code(hazard_name);
  env.load_code(0, main_code);
  env.load_code(1, hazard_code);
  random_pacing(env);

  // Slot 0 decodes, and its last job waits for its frame to hold the slot
  for (int index = 0; index < 8; index++)
    jobs.push_back(env.make_job(0, error_rate(main_name, (index % 2 == 0) ? RateMid : RateHigh),
                                20, "decoding during code writes"));
  held = env.make_job(0, error_rate(main_name, RateMid), 20, "holding slot 0");
  env.run_jobs(jobs);
  env.submit(held);
  while (!slot_decoding(env, 0)) @(posedge env.ctrl.clk);

  // Free slots rewritten while slot 0 decodes: slot 1 with the other code, slots 2 and 3
  env.load_code(1, main_code);
  decoding_seen = slot_decoding(env, 0);
  env.load_code(2, hazard_code);
  env.load_code(3, main_code);
  if (!decoding_seen) fail("slot 0 was not decoding through the first slot rewrite");

  // The slot in use refuses every write, as does a valid slot without jobs
  locked_slot_writes(env, 0, main_code);
  env.check_errors("writes to a slot in use");
  env.send(held);
  env.wait_idle("code writes during decode");

  // Every slot decodes as its code says
  jobs.delete();
  for (int index = 0; index < 8; index++) begin
    int slot;
    slot = index % NumSlots;
    jobs.push_back(env.make_job(slot, error_rate(env.slot_code[slot] == hazard_code ?
                                                 hazard_name : main_name, RateMid), 20,
                                $sformatf("slot %0d after rewrites", slot)));
  end
  env.run_jobs(jobs);
  env.wait_idle("decode after rewrites");

  // A header write races the completion of the slot's only job: refused while
  // the job is outstanding, accepted once its record is pushed
  last = env.make_job(1, error_rate(main_name, RateLow), 20, "last job on slot 1");
  env.board.stop();
  env.submit(last);
  env.send(last);
  refused = 0;
  accepted = 0;
  while (accepted < 3 && cycle < last.submit_cycle + 200_000) begin
    bit slverr;
    longint unsigned start;
    longint push;
    start = cycle;
    env.apb.write(reg_code_cfg(1), env.header_word(main_code, 1'b1), slverr);
    push = env.probe.pushed[last.cfg.tag];
    if (slverr) refused++;
    else accepted++;
    if (push < longint'(last.submit_cycle) && !slverr)
      fail("header write accepted while the slot's job was outstanding");
    if (push >= longint'(last.submit_cycle) && push + 2 < longint'(start) && slverr)
      fail("header write refused after the slot's last job completed");
  end
  $display("COVER header_write_refused %0d accepted %0d", refused, accepted);
  if (refused == 0) fail("no header write found the slot's job outstanding");
  env.expect_err[ErrCodeLocked] = 1'b1;
  env.board.polling = 1'b1;
  env.wait_idle("header write racing a completion");
  env.check_errors("header write racing a completion");
  good_jobs(env, 2, "after code writes");
endtask

// =============================================================================
// queue_traffic
// =============================================================================

// The probe samples the access edge of a transfer by the next edge
task automatic probe_settle(nyl_env env);
  @(posedge env.ctrl.clk);
endtask

task automatic test_queue_traffic(nyl_env env);
  nyl_job jobs[$];
  nyl_job job;
  string name;
  real rate;
  int refused_full;
  int tries;
  int records;
  int pops;
  int pops_refused;
  longint unsigned pushes;
  longint unsigned deadline;
  bit [31:0] data;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));

  // Job queue full: submits back to back against a stream, each refused
  // exactly when sixteen jobs are outstanding
  random_pacing(env);
  refused_full = 0;
  tries = 0;
  for (int index = 0; index < env.count((env.lanes == 256) ? 40 : 80); index++)
    jobs.push_back(env.make_job(0, (index % 5 == 0) ? error_rate(name, RateHigh) : rate, 20,
                                "job queue pressure"));
  while (jobs.size() != 0) begin
    bit slverr;
    job = jobs[0];
    job.cfg.tag = env.alloc_tag();
    env.stage(job);
    env.apb.write(RegSubmit, {24'($urandom), 8'(job.cfg.tag)}, slverr);
    probe_settle(env);
    tries++;
    if (env.probe.submit_refused != slverr) fail("probe and APB master disagree on a submit");
    if (slverr) begin
      if (env.probe.submit_outstanding != JobDepth)
        fail($sformatf(
             "submit refused with %0d jobs outstanding and a free tag and valid slot",
             env.probe.submit_outstanding
             ));
      refused_full++;
      env.expect_err[ErrSubmitFull] = 1'b1;
    end else begin
      job.submit_cycle = cycle;
      env.board.expect_job(job);
      env.send(job);
      void'(jobs.pop_front());
    end
    // The queue stays full for long stretches, so back off now and then
    if (slverr && tries % 8 == 0) env.wait_cycles(int'(env.random.next() % 200));
    else env.wait_cycles(int'(env.random.next() % 3));
  end
  env.wait_idle("job queue pressure");
  env.check_errors("job queue pressure");
  $display("COVER submit_refused_full %0d", refused_full);
  $display("COVER submit_with_push_when_full %0d", env.probe.submits_met_push);
  if (refused_full == 0) fail("no submit found the job queue full");

  // Completion queue full under traffic: the pipeline holds, at most one
  // frame runs ahead of the records, and nothing is lost
  env.board.stop();
  for (int index = 0; index < CplDepth + 6; index++)
    jobs.push_back(env.make_job(0, rate, 20, "completion queue pressure"));
  random_pacing(env);
  fork
    begin
      foreach (jobs[index]) begin
        while (env.probe.outstanding >= JobDepth) @(posedge env.ctrl.clk);
        env.submit(jobs[index]);
        env.send(jobs[index]);
      end
    end
  join_none
  deadline = cycle + 400 * env.slot_code[0].iteration_length;
  while (env.probe.records < CplDepth && cycle < deadline) @(posedge env.ctrl.clk);
  if (env.probe.records < CplDepth) fail("completion queue never filled");
  pushes = env.probe.pushes;
  env.wait_cycles(8 * env.slot_code[0].iteration_length);
  env.read(RegQueueStatus, data);
  if (int'(data[12:8]) != CplDepth || env.probe.pushes != pushes)
    fail($sformatf("completion queue full: QUEUE_STATUS 0x%08h, %0d records pushed while full",
                   data, env.probe.pushes - pushes));
  if (env.sink.frames.size() > CplDepth + 1 || (env.sink.frames.size() == CplDepth + 1 &&
      env.sink.mid_frame()))
    fail($sformatf("%0d output frames streamed with %0d records queued", env.sink.frames.size(),
                   CplDepth));
  env.check_irq("completion queue full");
  env.board.polling = 1'b1;
  while (jobs.size() != 0 && !jobs[$].completed) @(posedge env.ctrl.clk);
  env.wait_idle("completion queue pressure");
  jobs.delete();

  // Pops of an empty queue while completions arrive: refused exactly when
  // the queue is empty at the start of the cycle
  env.board.stop();
  pops = 0;
  pops_refused = 0;
  for (int index = 0; index < 8; index++)
    jobs.push_back(env.make_job(0, rate, 20, "pop against pushes"));
  full_rate(env);
  env.run_jobs(jobs);
  while (env.board.pending.size() != 0) begin
    bit slverr;
    env.apb.write(RegCplPop, $urandom, slverr);
    pops++;
    if (slverr) begin
      pops_refused++;
      env.expect_err[ErrPopEmpty] = 1'b1;
    end else begin
      // The head was removed unread, so its frame is checked alone
      nyl_out_frame frame;
      job = env.board.pending.pop_front();
      job.completed = 1'b1;
      env.board.done.push_back(job);
      env.board.take_frame(job.cfg.tag, 1'b1, cycle, frame);
      if (frame == null) fail($sformatf("no output frame for %s", job.describe()));
      else env.board.check_full_frame(job, frame, int'(job.result.status));
    end
  end
  env.wait_idle("pops against pushes");
  env.check_errors("pops against pushes");
  $display("COVER pop_refused %0d of %0d", pops_refused, pops);
  $display("COVER pop_with_push_when_empty %0d", env.probe.pops_met_push);
  $display("COVER push_at_access %0d", env.probe.pushes_at_access);
  if (pops_refused == 0) fail("no pop found the completion queue empty");
  env.board.polling = 1'b1;
  good_jobs(env, 2, "after queue pressure");
endtask

// =============================================================================
// abort_repeat
// =============================================================================

localparam int RepeatRounds = 160;
localparam int RepeatFixedRounds = 64;
localparam int RepeatFixedDelay = 900;
localparam int RepeatLimit = 10;
localparam int RepeatStep = 23;
localparam int RepeatThresholds[2][NumThresholds] = '{'{6, 8, 10, 12}, '{12, 20, 28, 36}};

typedef enum int {
  RepeatAbort,
  RepeatConverge,
  RepeatLimitStop
} nyl_repeat_e;

// Early-decision job on slot 0 with the model outcome a round needs. An abort
// round takes a job that runs to its limit, so it is still decoding at every
// abort point. A convergence round asks for the layer given.
function automatic nyl_job stop_round_job(nyl_env env, nyl_repeat_e kind, int round, int layer);
  nyl_job job;
  string name;
  real rate;
  name = env.main_code_name();
  rate = (kind == RepeatConverge) ? error_rate(name, RateMid) : 3.0 * error_rate(name, RateHigh);
  for (int tries = 0; tries < 60; tries++) begin
    job = env.new_job(0);
    job.cfg.limit = RepeatLimit;
    job.cfg.ed_enable = 1'b1;
    job.cfg.threshold = RepeatThresholds[round%2];
    job.label = $sformatf("round %0d, %s", round, kind.name());
    env.add_noise(job, rate);
    env.predict(job);
    if (kind != RepeatConverge && job.result.status == DecLimit) return job;
    if (kind == RepeatConverge && job.result.status == DecSuccess &&
        job.result.iterations >= 2 && (stop_layer(job) == layer || tries >= 40))
      return job;
  end
  fail($sformatf("round %0d: no %s job found, last %s", round, kind.name(),
                 job.result.describe()));
  return job;
endfunction

// Job on the narrow code of slot 1 with up to two bit errors
function automatic nyl_job narrow_round_job(nyl_env env, int round);
  nyl_job job;
  job = env.new_job(1);
  job.cfg.limit = RepeatLimit;
  job.cfg.ed_enable = 1'b1;
  job.cfg.threshold = RepeatThresholds[round%2];
  job.label = $sformatf("round %0d, narrow code", round);
  env.add_flips(job, int'(env.random.next() % 3));
  env.predict(job);
  return job;
endfunction

// Every round decodes one early-decision job of the main code and stops it,
// then one job of the narrow code. Three rounds in four abort the first job
// while it decodes, with the access cycle stepped through two iteration
// lengths from one iteration length after the frame's TLAST beat. The fourth
// ends it by convergence or by its limit. Each stop flushes the layer that
// the core had started to read.
//
// A fixed delay, from the argument or +ABORT_DELAY, aborts the first job of
// every round with its access cycle exactly that many cycles after TLAST.
task automatic test_abort_repeat(nyl_env env, int fixed_delay = 0);
  nyl_code main;
  int length;
  int rounds;
  int plusarg_delay;
  int counts[3];
  counts = '{0, 0, 0};
  if (!env.ed_built) begin
    fail("abort_repeat needs a build with early decision");
    return;
  end
  if ($value$plusargs("ABORT_DELAY=%d", plusarg_delay)) fixed_delay = plusarg_delay;
  if (fixed_delay < 0) begin
    fail($sformatf("abort_repeat: negative abort delay %0d", fixed_delay));
    return;
  end
  rounds = env.count((fixed_delay > 0) ? RepeatFixedRounds : RepeatRounds);
  if (fixed_delay > 0) note($sformatf("every round aborted %0d cycles after TLAST", fixed_delay));
  main = env.code(env.main_code_name());
  env.load_code(0, main);
  env.load_code(1, narrow_code(env, 4, (env.lanes > CrcBits) ? 1 : 2, "narrow"));
  length = main.iteration_length;
  full_rate(env);

  for (int round = 0; round < rounds; round++) begin
    nyl_repeat_e kind;
    nyl_job job;
    nyl_job narrow;
    longint core_take;
    longint out_take;
    int delay;
    if (fixed_delay > 0 || round % 4 != 3) kind = RepeatAbort;
    else kind = (round % 8 == 3) ? RepeatConverge : RepeatLimitStop;
    counts[kind]++;
    job = stop_round_job(env, kind, round, counts[RepeatConverge] % main.rows);
    note($sformatf("round %0d: %s, last layer %0d, model %s", round, kind.name(), stop_layer(job),
                   job.result.describe()));

    env.submit(job);
    env.send(job);
    if (kind == RepeatAbort) begin
      // The poller is parked, so the ABORT write waits for no other transfer
      if (fixed_delay > 0) delay = fixed_delay;
      else delay = length + (counts[RepeatAbort] * RepeatStep) % (2 * length);
      job.expect_kind = ExpectAborted;
      wait_frame_done(env, job.in_frame);
      env.board.stop();
      while (cycle + 3 < job.in_frame.last_cycle + longint'(delay)) @(posedge env.ctrl.clk);
      env.abort(job.cfg.tag);
      job.abort_cycle = longint'(env.abort_cycle);
      env.board.polling = 1'b1;
    end
    while (!job.completed) @(posedge env.ctrl.clk);

    core_take = env.probe.core_take[job.cfg.tag];
    out_take  = env.probe.out_take[job.cfg.tag];
    if (kind == RepeatAbort) begin
      note($sformatf("round %0d: ABORT access %0d cycles after TLAST, %0d after the core take",
                     round, job.abort_cycle - longint'(job.in_frame.last_cycle),
                     job.abort_cycle - core_take));
      if (job.abort_cycle - longint'(job.in_frame.last_cycle) != longint'(delay))
        fail($sformatf("round %0d: ABORT access %0d cycles after TLAST, planned %0d", round,
                       job.abort_cycle - longint'(job.in_frame.last_cycle), delay));
      if (core_take < longint'(job.submit_cycle) || core_take >= job.abort_cycle ||
          out_take <= job.abort_cycle)
        fail($sformatf("round %0d: ABORT access cycle %0d outside the decode, core take %0d, %s",
                       round, job.abort_cycle, core_take,
                       $sformatf("output take %0d", out_take)));
    end

    narrow = narrow_round_job(env, round);
    env.submit(narrow);
    env.send(narrow);
    env.wait_idle($sformatf("round %0d", round));
  end

  $display("COVER abort_repeat_aborts %0d", counts[RepeatAbort]);
  $display("COVER abort_repeat_converged %0d", counts[RepeatConverge]);
  $display("COVER abort_repeat_limits %0d", counts[RepeatLimitStop]);
  env.check_errors("abort repeat");
endtask

// =============================================================================
// tag_reuse
// =============================================================================

// With the poller parked, one tag is submitted again as soon as its record is
// pushed, so its records wait in the completion queue one behind another.
// Even rounds follow each use with a job of another tag, odd rounds use the
// tag alone, and every round ends with 16 records waiting. Each round starts
// with both queues empty, so the tag is the first one accepted.
task automatic test_tag_reuse(nyl_env env);
  string name;
  real rate;
  name = env.main_code_name();
  rate = error_rate(name, RateLow);
  env.load_code(0, env.code(name));

  for (int round = 0; round < env.count(4); round++) begin
    nyl_job job;
    nyl_job last;
    bit others;
    int tag;
    int uses;
    string where;
    others = round % 2 == 0;
    uses = others ? CplDepth / 2 : CplDepth;
    where = $sformatf("round %0d, %0d uses of one tag", round, uses);
    env.board.stop();
    tag = env.alloc_tag();

    for (int reuse = 0; reuse < uses; reuse++) begin
      job = env.make_job(0, rate, 20, "tag reused while its records wait");
      env.submit(job, tag);
      env.send(job);
      last = job;
      if (others) begin
        last = env.make_job(0, rate, 20, "other tag between the uses");
        env.submit(last);
        env.send(last);
      end
      while (env.probe.pushed[tag] < longint'(job.submit_cycle)) @(posedge env.ctrl.clk);
    end
    while (env.probe.pushed[last.cfg.tag] < longint'(last.submit_cycle))
      @(posedge env.ctrl.clk);

    env.check_queue_status(0, others ? 2 * uses : uses, {where, ", records waiting"});
    env.board.polling = 1'b1;
    env.wait_idle(where);
    env.check_errors(where);
    env.check_queue_status(0, 0, {where, ", drained"});
  end
endtask
