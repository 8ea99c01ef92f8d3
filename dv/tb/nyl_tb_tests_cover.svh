// =============================================================================
// nyl_tb_tests_cover.svh
// Directed tests for the corners of the test plan
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Parity bit of a lane in the bank-wide posterior word, after the data of
// every lane. The frozen bit is stored only in early-decision builds.
function automatic int posterior_parity_bit(nyl_env env, int lane);
  return env.lanes * ($bits(nyl_pkg::nyl_post_t) + int'(env.ed_built)) + lane;
endfunction

// Parity bit of an eight-lane granule in the magnitude word
function automatic int magnitude_parity_bit(nyl_env env, int granule);
  return env.lanes * $bits(nyl_pkg::nyl_mag_lane_t) + granule;
endfunction

// Job the model runs to its limit, on a code slot
function automatic nyl_job limit_job(nyl_env env, int slot, real ber, int limit, string label);
  nyl_job job;
  for (int tries = 0; tries < 40; tries++) begin
    job = env.new_job(slot);
    job.cfg.limit = limit;
    job.cfg.stall_window = 0;
    job.label = label;
    env.add_noise(job, ber);
    env.predict(job);
    if (job.result.status == DecLimit) return job;
  end
  fail($sformatf("%s: no job found that runs to its limit", label));
  return job;
endfunction

// =============================================================================
// abort_output
// =============================================================================

// Frame N holds its TLAST beat while job N+1 decodes. The sink is then freed
// and job N+1 aborted a swept number of cycles later, so the abort meets it
// with its decoded token waiting, in OUTPUT before its first beat, and while
// its beats are taken at full rate.
task automatic test_abort_output(nyl_env env);
  nyl_code code;
  real rate;
  int hits[8];
  int aborts;
  int sweep;
  int lates;
  int misses;
  int on_take;
  code = env.code(env.main_code_name());
  env.load_code(0, code);
  rate = error_rate(code.name, RateLow);
  sweep = code.info_cols() + 12;

  for (int delay = 0; delay < sweep; delay++) begin
    nyl_job ahead;
    nyl_job target;
    ahead = env.make_job(0, rate, 20, "frame held on TLAST");
    target = env.make_job(0, rate, 20, $sformatf("aborted %0d cycles after the release", delay));
    env.sink.use_credits = 1'b1;
    env.sink.credits = code.info_cols() - 1;
    env.submit(ahead);
    env.submit(target);
    env.send(ahead);
    env.send(target);
    wait_shown(env, ahead.cfg.tag, 1'b1);

    // The next job decodes while the TLAST beat is held
    while (env.probe.core_take[target.cfg.tag] < longint'(target.submit_cycle))
      @(posedge env.ctrl.clk);
    env.wait_cycles((target.result.iterations + 2) * code.iteration_length + 100);
    if (env.job_state(target) != JobDecoding)
      note($sformatf("tag %0d left the core while the sink held the frame ahead",
                     target.cfg.tag));

    env.board.stop();
    @(posedge env.ctrl.clk);
    sink_free(env);
    env.wait_cycles(delay);
    abort_window(env, target, 1'b0, hits, aborts);
    env.board.polling = 1'b1;
    env.wait_idle("abort during output");

    // Too late before the record is pushed, a miss from the push cycle on
    env.allow_err[ErrLateAbort] = 1'b0;
    env.allow_err[ErrAbortMiss] = 1'b0;
    env.expect_err[ErrLateAbort] = 1'b0;
    env.expect_err[ErrAbortMiss] = 1'b0;
    if (target.late) begin
      if (env.sink.last_shown[target.cfg.tag] - 1 == target.abort_cycle) on_take++;
      if (env.probe.pushed[target.cfg.tag] <= target.abort_cycle) begin
        env.expect_err[ErrAbortMiss] = 1'b1;
        misses++;
      end else begin
        env.expect_err[ErrLateAbort] = 1'b1;
        lates++;
      end
    end
    env.check_errors("abort during output");
  end

  note($sformatf("%0d aborts, certain states: decoding %0d, output %0d, shown %0d, last %0d",
                 aborts, hits[JobDecoding], hits[JobOutput], hits[JobShown], hits[JobLast]));
  note($sformatf("%0d aborts too late, %0d after the record was pushed, %0d in the TLAST take",
                 lates, misses, on_take));
  good_jobs(env, 2, "after aborts during output");
endtask

// =============================================================================
// slot0_write
// =============================================================================

// Slot 0 is written while a job of slot 1 decodes, then used
task automatic test_slot0_write(nyl_env env);
  nyl_code main;
  nyl_code other;
  nyl_job slow;
  main = env.code(env.main_code_name());
  other = env.code(env.hazard_code_name());
  env.load_code(0, main);
  env.load_code(1, other);
  random_pacing(env);
  good_jobs(env, 2, "before the slot 0 write");

  slow = limit_job(env, 1, 3.0 * error_rate(other.name, RateHigh), 100, "slot 1 decoding");
  env.submit(slow);
  env.send(slow);
  wait_frame_done(env, slow.in_frame);
  while (env.job_state(slow) != JobDecoding) @(posedge env.ctrl.clk);
  env.wait_cycles(2 * other.iteration_length);
  if (env.job_state(slow) != JobDecoding) fail("slot 1 job left the core before the write");
  env.load_code(0, main);
  if (env.job_state(slow) != JobDecoding) fail("slot 1 job left the core during the write");
  env.wait_idle("slot 0 written while slot 1 decodes");
  env.check_errors("slot 0 written while slot 1 decodes");

  good_jobs(env, 4, "after the slot 0 write");
endtask

// =============================================================================
// parity_load
// =============================================================================

// Posterior faults between a column's load and the initial syndrome walk,
// one on a data bit and one on a parity bit, then a magnitude parity bit
// flipped in the core
task automatic test_parity_load(nyl_env env);
  nyl_code code;
  code = env.code(env.main_code_name());
  env.load_code(0, code);
  random_pacing(env);
  good_jobs(env, 2, "before faults");

  for (int kind = 0; kind < 2; kind++) begin
    nyl_job job;
    nyl_in_frame frame;
    nyl_fault_t faults[$];
    string label;
    int half;
    int column;
    int bit_index;
    label = (kind == 0) ? "posterior data bit while loading" :
        "posterior parity bit while loading";
    job = env.make_job(0, error_rate(code.name, RateLow), 20, label);
    job.expect_kind = ExpectParity;
    job.memory = MemPosterior;
    half = job.beats.size() / 2;
    env.submit(job);
    frame = env.frame_of(job);
    frame.hold_at = half;
    job.in_frame = frame;
    env.source.push(frame);
    wait_accepted(env, frame, half);
    env.wait_cycles(5);

    // Either bank may hold the frame, and the idle one is written in full before its next use
    column = int'(env.random.next() % (half / job.cfg.planes));
    bit_index = (kind == 0) ? lane_bit(env) :
        posterior_parity_bit(env, int'(env.random.next() % env.lanes));
    faults.push_back(fault_at(FaultBank0, column, bit_index));
    faults.push_back(fault_at(FaultBank1, column, bit_index));
    note($sformatf("tag %0d: column %0d bit %0d flipped with %0d beats loaded", job.cfg.tag,
                   column, bit_index, frame.accepted));
    apply_faults(env, faults);
    frame.hold_at = -1;
    env.wait_idle(label);
    good_jobs(env, 2, {"after ", label});
  end

  // Magnitude parity bits, hit in the second or third iteration
  begin
    nyl_job job;
    nyl_fault_t faults[$];
    job = slow_job(env, 30);
    job.expect_kind = ExpectParity;
    job.memory = MemMagnitude;
    job.label = "magnitude parity bit";
    env.submit(job);
    env.send(job);
    wait_frame_done(env, job.in_frame);
    env.wait_cycles(2 * code.iteration_length + int'(env.random.next() % code.iteration_length));
    expect_no_output(env, job, job.label);
    for (int layer = 0; layer < code.rows; layer++)
      faults.push_back(fault_at(FaultMagnitude, layer,
                                magnitude_parity_bit(env, int'(env.random.next() % (env.lanes / 8)))));
    apply_faults(env, faults);
    env.wait_idle(job.label);
    good_jobs(env, 2, "after magnitude parity bit");
  end
endtask

// =============================================================================
// limit_max
// =============================================================================

// Iteration limit 255 with no stall window, on a frame the model cannot decode
task automatic test_limit_max(nyl_env env);
  nyl_code code;
  nyl_job job;
  code = env.code(env.main_code_name());
  env.load_code(0, code);
  full_rate(env);
  job = limit_job(env, 0, 3.0 * error_rate(code.name, RateHigh), 255, "limit 255");
  if (job.result.iterations != 255)
    fail($sformatf("model ran %0d iterations at limit 255", job.result.iterations));
  env.submit(job);
  env.send(job);
  env.wait_idle("limit 255");
  good_jobs(env, 2, "after limit 255");
endtask
