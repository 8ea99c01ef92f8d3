// =============================================================================
// nyl_tb_tests_decode.svh
// Decode, acceptance and throughput tests
// =============================================================================

// =============================================================================
// Operating points
// =============================================================================

typedef enum int {
  RateLow,
  RateMid,
  RateHigh,
  RateThree
} nyl_rate_e;

// Raw error rates where the model averages about 2, 4 and 8 iterations at
// limit 20. The last arm serves the small codes, and fail_fast also takes it
// for low_rate, where it only needs rates harsh enough to stop the decode.
function automatic real error_rate(string code_name, nyl_rate_e level);
  case (code_name)
    "default": begin
      case (level)
        RateLow:  return 0.0002;
        RateMid:  return 0.002;
        RateHigh: return 0.0065;
        default:  return 0.001;
      endcase
    end
    "hazard": begin
      case (level)
        RateLow:  return 0.0005;
        RateMid:  return 0.006;
        RateHigh: return 0.016;
        default:  return 0.004;
      endcase
    end
    default: begin
      case (level)
        RateLow:  return 0.005;
        RateMid:  return 0.02;
        RateHigh: return 0.03;
        default:  return 0.012;
      endcase
    end
  endcase
endfunction

// Stimulus pacing, drawn per group of jobs
function automatic void random_pacing(nyl_env env);
  env.sink.ready_percent = 30 + int'(env.random.next() % 71);
  env.source.gap_percent = int'(env.random.next() % 40);
endfunction

function automatic void full_rate(nyl_env env);
  env.sink.ready_percent = 100;
  env.source.gap_percent = 0;
endfunction

// Model outcome against the rule of the algorithm specification
function automatic void expect_model(nyl_job job, nyl_decode_status_e status, int iterations,
                                     int unsat);
  if (job.result.status != status || job.result.iterations != iterations ||
      job.result.unsat != unsat)
    fail($sformatf(
         "model gives %s for %s, the specification requires %s iterations %0d unsat %0d",
         job.result.describe(),
         job.label,
         status.name(),
         iterations,
         unsat
         ));
endfunction

// Crafted miscorrection, a valid codeword with a corrupted CRC and a few errors
function automatic nyl_job crafted_crc_job(nyl_env env, int slot, int flips);
  nyl_job job;
  job = env.new_job(slot, 1'b1);
  job.label = "crafted CRC";
  env.add_flips(job, flips);
  env.predict(job);
  if (job.result.status != DecCrcFail)
    fail($sformatf("crafted CRC case: model gives %s", job.result.describe()));
  return job;
endfunction

// =============================================================================
// smoke
// =============================================================================

task automatic test_smoke(nyl_env env);
  nyl_job jobs [$];
  string  name;
  name = env.main_code_name();
  env.check_identity();
  env.load_code(0, env.code(name));
  for (int index = 0; index < env.count(4); index++)
    jobs.push_back(env.make_job(0, error_rate(name, RateLow), 20, "smoke"));
  env.sink.ready_percent = 80;
  env.source.gap_percent = 10;
  env.run_jobs(jobs);
  env.wait_idle("smoke");
  env.check_irq("smoke");
endtask

// =============================================================================
// accept_low, accept_mid, accept_high
// =============================================================================

task automatic test_accept(nyl_env env, int level);
  string name;
  real rate;
  int total;
  int iterations;
  int failures;
  nyl_job job;
  iterations = 0;
  failures = 0;
  name = env.main_code_name();
  rate = error_rate(name, nyl_rate_e'(level));
  total = env.count(140);
  env.load_code(0, env.code(name));
  note($sformatf("%0d codewords of code %s at raw error rate %g", total, name, rate));

  for (int index = 0; index < total; index++) begin
    if (index % 20 == 0) random_pacing(env);
    if (index % 50 == 25) job = crafted_crc_job(env, 0, 1 + int'(env.random.next() % 4));
    else job = env.make_job(0, rate, 20, "accept");
    iterations += job.result.iterations;
    failures += job.result.status != DecSuccess;
    while (env.board.pending.size() >= JobDepth) @(posedge env.ctrl.clk);
    env.submit(job);
    env.send(job);
  end
  env.wait_idle("accept");
  note($sformatf(
       "model: %0d codewords, %.2f iterations on average, %0d not SUCCESS",
       total,
       real'(iterations) / real'(total),
       failures
       ));
endtask

// =============================================================================
// corners
// =============================================================================

task automatic test_corners(nyl_env env);
  nyl_job jobs [$];
  nyl_job job;
  string  name;
  name = env.main_code_name();
  env.load_code(0, env.code(name));
  random_pacing(env);

  // All-zero LLR table converges on the all-zero word, which fails the CRC
  job = env.new_job(0);
  job.label = "all-zero LLR";
  env.add_noise(job, error_rate(name, RateMid));
  foreach (job.cfg.llr[index]) job.cfg.llr[index] = 0;
  env.predict(job);
  expect_model(job, DecCrcFail, 0, 0);
  jobs.push_back(job);

  // Clean on arrival, also with limit zero
  for (int limit = 0; limit < 2; limit++) begin
    job = env.new_job(0);
    job.label = "clean";
    job.cfg.limit = limit * 20;
    env.add_flips(job, 0);
    env.predict(job);
    expect_model(job, DecSuccess, 0, 0);
    jobs.push_back(job);
  end

  // Saturated posteriors from confidently wrong input, -128 read as -127
  for (int level = 0; level < 3; level++) begin
    job = env.new_job(0);
    job.label = "saturated";
    job.cfg.llr[0] = 8'sd127;
    job.cfg.llr[1] = (level == 0) ? -8'sd128 : -8'sd127;
    env.add_noise(job, error_rate(name, nyl_rate_e'(level)));
    env.predict(job);
    jobs.push_back(job);
  end

  // Limit zero
  job = env.make_job(0, error_rate(name, RateMid), 0, "limit zero");
  expect_model(job, DecLimit, 0, job.result.initial_unsat);
  jobs.push_back(job);

  // Clean codeword behind a slow one, and behind a limit-zero one
  job = env.make_job(0, 3.0 * error_rate(name, RateHigh), 20, "slow");
  jobs.push_back(job);
  job = env.new_job(0);
  job.label = "clean behind slow";
  env.add_flips(job, 0);
  env.predict(job);
  jobs.push_back(job);
  jobs.push_back(env.make_job(0, error_rate(name, RateMid), 0, "limit zero"));
  job = env.new_job(0);
  job.label = "clean behind limit zero";
  env.add_flips(job, 0);
  env.predict(job);
  jobs.push_back(job);

  // Every offset, short limits
  for (int offset = 0; offset < 8; offset++) begin
    job = env.new_job(0);
    job.label = $sformatf("offset %0d", offset);
    job.cfg.offset = offset;
    env.add_noise(job, error_rate(name, RateMid));
    env.predict(job);
    jobs.push_back(job);
  end
  for (int limit = 1; limit < 4; limit++)
    jobs.push_back(env.make_job(0, error_rate(name, RateHigh), limit, "short limit"));

  // Hard read with unused table entries set
  job = env.new_job(0);
  job.label = "unused LLR entries";
  for (int index = 2; index < NumLlr; index++) job.cfg.llr[index] = byte'(env.random.next());
  env.add_noise(job, error_rate(name, RateMid));
  env.predict(job);
  jobs.push_back(job);

  // A single bit error and the largest LLR magnitude
  job = env.new_job(0);
  job.label = "one error";
  env.add_flips(job, 1);
  job.cfg.set_hard_llr(127);
  env.predict(job);
  jobs.push_back(job);

  env.run_jobs(jobs);
  env.wait_idle("corners");
endtask

// =============================================================================
// stop_positions
// =============================================================================

// Layer of the last visit, -1 when no layer ran
function automatic int stop_layer(nyl_job job);
  if (job.result.layer_visits == 0) return -1;
  return (job.result.layer_visits - 1) % job.code.rows;
endfunction

// Aborts at a free time after the frame is in
task automatic abort_later(nyl_env env, nyl_job job, int delay);
  while (job.in_frame == null || !job.in_frame.done) @(posedge env.ctrl.clk);
  env.wait_cycles(delay);
  env.abort(job.cfg.tag);
  job.abort_cycle = longint'(env.abort_cycle);
endtask

task automatic stop_batch(nyl_env env, int slot, string name);
  nyl_job jobs[$];
  nyl_job job;
  nyl_code code;
  bit covered[int];
  int attempts;
  real rates[3];
  code = env.slot_code[slot];
  rates[0] = error_rate(name, RateLow);
  rates[1] = error_rate(name, RateMid);
  rates[2] = error_rate(name, RateHigh);

  // Converged at every layer position the model reaches
  attempts = 0;
  while (covered.size() < code.rows && attempts < env.count(
      12
  ) * code.rows) begin
    job = env.make_job(slot, rates[attempts%3], 20, "converged");
    attempts++;
    if (job.result.status == DecSuccess && !covered.exists(stop_layer(job))) begin
      covered[stop_layer(job)] = 1'b1;
      job.label = $sformatf("converged at layer %0d", stop_layer(job));
      jobs.push_back(job);
    end
  end
  note($sformatf(
       "code %s: convergence at %0d of %0d layer positions from %0d candidates",
       name,
       covered.size(),
       code.rows,
       attempts
       ));

  // Limit and limit zero stops
  for (int limit = 1; limit <= 3; limit++)
    jobs.push_back(env.make_job(slot, 3.0 * rates[2], limit, $sformatf("limit %0d", limit)));
  jobs.push_back(env.make_job(slot, rates[1], 0, "limit zero"));
  jobs.push_back(env.make_job(slot, rates[1], 0, "limit zero"));

  // Aborts at free times, the outcome depends on the state reached
  for (int index = 0; index < 4; index++) begin
    job = env.make_job(slot, 3.0 * rates[2], 20, "abort");
    job.expect_kind = ExpectAnyAbort;
    job.early_beats = EarlyAny;
    jobs.push_back(job);
  end

  // Shuffle, keeping consecutive jobs on one code so both banks hold it
  for (int index = jobs.size() - 1; index > 0; index--) begin
    int other;
    other = int'(env.random.next() % (index + 1));
    job = jobs[index];
    jobs[index] = jobs[other];
    jobs[other] = job;
  end

  random_pacing(env);
  foreach (jobs[index]) begin
    while (env.board.pending.size() >= JobDepth) @(posedge env.ctrl.clk);
    env.submit(jobs[index]);
    env.send(jobs[index]);
    if (jobs[index].expect_kind == ExpectAnyAbort) begin
      automatic nyl_job target = jobs[index];
      automatic int delay = int'(env.random.next() % (4 * code.iteration_length));
      fork
        abort_later(env, target, delay);
      join_none
    end
  end
  env.wait_idle($sformatf("stop positions, code %s", name));
endtask

task automatic test_stop_positions(nyl_env env);
  string main_name;
  string hazard_name;
  main_name   = env.main_code_name();
  hazard_name = env.hazard_code_name();
  env.load_code(0, env.code(main_name));
  env.load_code(1, env.code(hazard_name));

  // The small codes are cheap, so they get more rounds of random stops
  repeat ((env.lanes == 256) ? 1 : 4) begin
    stop_batch(env, 0, main_name);
    stop_batch(env, 1, hazard_name);
  end

  // A free abort may land after completion or on the TLAST beat
  env.allow_err[ErrAbortMiss] = 1'b1;
  env.allow_err[ErrLateAbort] = 1'b1;
  env.check_errors("stop positions");
endtask

// =============================================================================
// throughput
// =============================================================================

// Mean model iterations over a fixed sample
function automatic real mean_iterations(nyl_env env, nyl_job sample[$], real rate);
  int total;
  foreach (sample[index]) begin
    env.add_noise(sample[index], rate);
    env.predict(sample[index]);
    total += sample[index].result.iterations;
  end
  return real'(total) / real'(sample.size());
endfunction

// Raw error rate where the model averages the given iterations
function automatic real find_rate(nyl_env env, int slot, real target, int samples);
  nyl_job sample[$];
  real low;
  real high;
  real middle;
  real mean;
  for (int index = 0; index < samples; index++) sample.push_back(env.new_job(slot));
  low  = 1.0e-4;
  high = 1.0e-2;
  repeat (7) begin
    middle = $sqrt(low * high);
    mean   = mean_iterations(env, sample, middle);
    note($sformatf("rate search: %g gives %.2f iterations", middle, mean));
    if (mean < target) low = middle;
    else high = middle;
  end
  return $sqrt(low * high);
endfunction

task automatic test_throughput(nyl_env env);
  nyl_job jobs[$];
  nyl_code code;
  real rate;
  real cycles_per_codeword;
  real steady;
  real slot_use;
  real mean;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned useful;
  longint unsigned post_writes;
  longint unsigned sign_writes;
  longint unsigned mag_writes;
  bit [31:0] perf[7];
  int total;
  int settle;

  code = env.code(env.main_code_name());
  env.load_code(0, code);
  rate  = find_rate(env, 0, 3.0, 32);
  total = env.count(100);

  // Jobs and the counts the model predicts
  for (int index = 0; index < total; index++) begin
    jobs.push_back(env.make_job(0, rate, 20, "throughput"));
    mean += jobs[index].result.iterations;
    for (int visit = 0; visit < jobs[index].result.layer_visits; visit++)
    useful += longint'(code.degrees[visit%code.rows]);
    post_writes += longint'(jobs[index].result.posterior_writes);
    sign_writes += longint'(jobs[index].result.sign_writes);
    mag_writes += longint'(jobs[index].result.magnitude_writes);
  end
  mean /= real'(total);
  note($sformatf("rate %g, model mean %.2f iterations over %0d codewords", rate, mean, total));

  // Full-rate input, output always ready
  full_rate(env);
  env.board.eager = 1'b1;
  env.write(RegPerfCtrl, 32'h1);
  env.probe.back_to_back_checked = 0;
  env.probe.back_to_back_lost = 0;
  env.probe.back_to_back_cycles = 0;
  env.probe.watch_input = 1'b1;
  env.run_jobs(jobs);
  env.wait_idle("throughput");
  env.probe.watch_input = 1'b0;
  for (int index = 0; index < 7; index++) env.read(RegPerfBusy + 12'(4 * index), perf[index]);

  // Figures
  start = jobs[0].in_frame.first_cycle;
  finish = jobs[total-1].complete_cycle;
  cycles_per_codeword = real'(finish - start) / real'(total);
  settle = total / 4;
  steady = real'(jobs[total-1].frame_end_cycle - jobs[settle].frame_end_cycle) /
      real'(total - 1 - settle);
  slot_use = (perf[0] == 0) ? 0.0 : real'(perf[1]) / real'(perf[0]);
  $display("METRIC raw_error_rate %g", rate);
  $display("METRIC model_iterations %.3f", mean);
  $display("METRIC cycles_per_codeword %.1f", cycles_per_codeword);
  $display("METRIC steady_interval %.1f", steady);
  $display("METRIC slot_use %.4f", slot_use);
  $display("METRIC stall_cycles_per_codeword %.1f", real'(perf[2]) / real'(total));
  $display("METRIC input_frames_back_to_back %0d", env.probe.back_to_back_checked);
  $display("METRIC input_frames_held %0d", env.probe.back_to_back_lost);
  $display("METRIC input_cycles_lost %0d", env.probe.back_to_back_cycles);
  if (cycles_per_codeword > 2300.0)
    fail($sformatf("cycles per codeword %.1f above the 2300 target", cycles_per_codeword));
  if (slot_use < 0.85) fail($sformatf("slot use %.4f below the 0.85 target", slot_use));

  // A frame that follows a TLAST beat, with a job waiting and a bank free, starts at once
  if (env.probe.back_to_back_checked == 0)
    fail("no input frame followed a TLAST beat with a bank free, so back-to-back input was not checked");
  if (env.probe.back_to_back_lost != 0)
    fail($sformatf(
         "%0d of %0d input frames waited after a TLAST beat with a job waiting and a bank free",
         env.probe.back_to_back_lost,
         env.probe.back_to_back_checked
         ));

  // Counters against the model
  if (perf[1] != 32'(useful)) fail($sformatf("PERF_USEFUL %0d, model %0d", perf[1], useful));
  if (perf[3] != 32'(post_writes))
    fail($sformatf("PERF_POST_WR %0d, model %0d", perf[3], post_writes));
  if (perf[4] != 32'(sign_writes))
    fail($sformatf("PERF_SIGN_WR %0d, model %0d", perf[4], sign_writes));
  if (perf[5] != 32'(mag_writes))
    fail($sformatf("PERF_MAG_WR %0d, model %0d", perf[5], mag_writes));
  if (perf[6] != 32'(total)) fail($sformatf("PERF_JOBS %0d, expected %0d", perf[6], total));
  if (perf[1] > perf[0]) fail($sformatf("PERF_USEFUL %0d above PERF_BUSY %0d", perf[1], perf[0]));
endtask

// =============================================================================
// reduced_smoke
// =============================================================================

task automatic test_reduced_smoke(nyl_env env);
  nyl_job jobs [$];
  string  names[2];
  names[0] = env.main_code_name();
  names[1] = env.hazard_code_name();
  env.check_identity();
  env.load_code(0, env.code(names[0]));
  env.load_code(1, env.code(names[1]));
  for (int level = 0; level < 3; level++)
    for (int index = 0; index < env.count(12); index++)
      for (int slot = 0; slot < 2; slot++)
        jobs.push_back(env.make_job(slot, error_rate(names[slot], nyl_rate_e'(level)), 20, "reduced"
                       ));
  for (int slot = 0; slot < 2; slot++) begin
    jobs.push_back(crafted_crc_job(env, slot, 2));
    jobs.push_back(env.make_job(slot, error_rate(names[slot], RateMid), 0, "limit zero"));
  end
  for (int index = 0; index < jobs.size(); index += 12) begin
    nyl_job group[$];
    random_pacing(env);
    for (int member = index; member < index + 12 && member < jobs.size(); member++)
    group.push_back(jobs[member]);
    env.run_jobs(group);
  end
  env.wait_idle("reduced smoke");
endtask

// =============================================================================
// early_decision
// =============================================================================

task automatic test_early_decision(nyl_env env);
  nyl_job jobs[$];
  nyl_job twin;
  nyl_job job;
  string name;
  int thresholds[4][4];
  longint unsigned writes[2];
  bit [31:0] post;
  bit [31:0] sign;
  longint unsigned post_expected;
  longint unsigned sign_expected;
  if (!env.ed_built) begin
    fail("early_decision needs a build with early decision");
    return;
  end
  name = env.main_code_name();
  env.load_code(0, env.code(name));
  thresholds = '{'{6, 8, 10, 12}, '{12, 20, 28, 36}, '{24, 40, 56, 72}, '{40, 64, 96, 127}};

  // Each codeword twice, with and without early decision
  for (int index = 0; index < env.count(24); index++) begin
    job = env.new_job(0);
    job.cfg.ed_enable = 1'b1;
    job.cfg.threshold = thresholds[index%4];
    job.label = $sformatf("early decision, thresholds %p", job.cfg.threshold);
    env.add_noise(job, error_rate(name, (index % 3 == 0) ? RateMid : RateThree));
    env.predict(job);
    writes[1] += longint'(job.result.posterior_writes) + longint'(job.result.sign_writes);
    post_expected += longint'(job.result.posterior_writes);
    sign_expected += longint'(job.result.sign_writes);
    twin = new();
    twin.code = job.code;
    twin.codeword = job.codeword;
    twin.true_info = 1'b1;
    twin.beats = job.beats;
    twin.label = "same codeword without early decision";
    env.predict(twin);
    writes[0] += longint'(twin.result.posterior_writes) + longint'(twin.result.sign_writes);
    post_expected += longint'(twin.result.posterior_writes);
    sign_expected += longint'(twin.result.sign_writes);
    jobs.push_back(job);
    jobs.push_back(twin);
  end

  // Early-decision jobs stopped by short limits and limit zero
  for (int limit = 0; limit < 4; limit++) begin
    job = env.new_job(0);
    job.cfg.ed_enable = 1'b1;
    job.cfg.limit = limit;
    job.cfg.threshold = thresholds[limit];
    job.label = $sformatf("early decision, limit %0d", limit);
    env.add_noise(job, error_rate(name, RateHigh));
    env.predict(job);
    post_expected += longint'(job.result.posterior_writes);
    sign_expected += longint'(job.result.sign_writes);
    jobs.push_back(job);
  end

  env.write(RegPerfCtrl, 32'h1);
  random_pacing(env);
  env.run_jobs(jobs);
  env.wait_idle("early decision");
  env.read(RegPerfPostWr, post);
  env.read(RegPerfSignWr, sign);
  if (post != 32'(post_expected))
    fail($sformatf("PERF_POST_WR %0d, model %0d", post, post_expected));
  if (sign != 32'(sign_expected))
    fail($sformatf("PERF_SIGN_WR %0d, model %0d", sign, sign_expected));
  $display("METRIC ed_write_cut %.4f", 1.0 - real'(writes[1]) / real'(writes[0]));
endtask

// =============================================================================
// soft
// =============================================================================

task automatic test_soft(nyl_env env);
  nyl_job jobs[$];
  nyl_job hard;
  nyl_job job;
  string name;
  real rate;
  if (!env.soft_built) begin
    fail("soft needs a build with soft input");
    return;
  end
  name = env.main_code_name();
  env.load_code(0, env.code(name));
  rate = 1.6 * error_rate(name, RateHigh);

  // A failed hard read, then the same page sensed again with more planes
  for (int index = 0; index < env.count(30); index++) begin
    hard = env.make_job(0, rate, 10, "hard read");
    jobs.push_back(hard);
    job = new();
    job.code = hard.code;
    job.codeword = hard.codeword;
    job.true_info = 1'b1;
    job.cfg.planes = 2 + index % 2;
    job.cfg.limit = 20;
    job.label = $sformatf("soft read, %0d planes", job.cfg.planes);
    env.channel.set_raw_ber(rate);
    env.channel.set_soft_spacing(0.2 + 0.1 * (index % 3));
    env.channel.read(job.code, job.codeword, job.cfg.planes, job.beats);
    env.channel.llr_table(job.cfg.planes, 3.5, job.cfg.llr);
    env.predict(job);
    jobs.push_back(job);
  end
  random_pacing(env);
  env.run_jobs(jobs);
  env.wait_idle("soft");
endtask

// =============================================================================
// fail_fast
// =============================================================================

// Codes of dv/tests/cases, each run where the build has its circulant size
function automatic void case_code_names(output string names[$]);
  names = '{"default", "hazard", "low_rate", "small", "small_hazard"};
endfunction

// Steady-state iteration length from the code's report, -1 when missing
function automatic int reported_iteration_length(string path);
  int file;
  int length;
  string line;
  string words[$];
  length = -1;
  file = $fopen(path, "r");
  if (file == 0) return -1;
  while ($fgets(line, file) > 0) begin
    nyl_split_words(line, words);
    if (words.size() >= 4 && words[0] == "steady-state" && words[1] == "iteration" &&
        nyl_is_number(words[2]) && words[3] == "cycles")
      length = words[2].atoi();
  end
  $fclose(file);
  return length;
endfunction

// A job the model stops with the given status
function automatic nyl_job fail_fast_job(nyl_env env, int slot, string name, int limit,
                                         int window, nyl_decode_status_e status);
  nyl_job job;
  for (int tries = 0; tries < 40; tries++) begin
    job = env.new_job(slot);
    job.cfg.limit = limit;
    job.cfg.stall_window = window;
    job.label = (status == DecLimit) ? $sformatf("%s limit %0d", name, limit) :
        $sformatf("%s stall window %0d", name, window);
    env.add_noise(job, ((tries % 2 == 0) ? 3.0 : 1.5) * error_rate(name, RateHigh));
    env.predict(job);
    if (job.result.status == status) return job;
  end
  fail($sformatf("%s: no codeword found that the model stops with %s", job.label, status.name()));
  return null;
endfunction

task automatic test_fail_fast(nyl_env env);
  string names[$];
  int limits[$];
  int windows[$];
  int slot;
  real worst;
  int measured;
  limits  = '{1, 2, 3, 5, 20};
  windows = '{1, 2, 3, 4};
  case_code_names(names);
  full_rate(env);
  env.board.eager = 1'b1;
  slot = 0;

  foreach (names[index]) begin
    nyl_code code;
    int length;
    nyl_job jobs[$];
    string name;
    name = names[index];
    code = new();
    if (!code.load({env.case_dir, "/", name, ".code"}, {env.case_dir, "/", name, ".ainv"})) begin
      fail($sformatf("cannot load code %s: %s", name, code.error));
      continue;
    end
    if (code.z != env.lanes) begin
      note($sformatf("code %s has Z %0d, not run on a build of %0d lanes", name, code.z, env.lanes));
      continue;
    end
    length = reported_iteration_length({env.case_dir, "/", name, ".txt"});
    if (length <= 0) begin
      fail($sformatf("no steady-state iteration length in the report of code %s", name));
      continue;
    end
    if (length != code.iteration_length)
      fail($sformatf(
           "code %s: report gives an iteration length of %0d, the code file %0d",
           name,
           length,
           code.iteration_length
           ));
    env.codes[name] = code;
    env.load_code(slot, code);

    // One job at a time, LIMIT at each limit, then STALL at each window
    foreach (limits[step]) jobs.push_back(fail_fast_job(env, slot, name, limits[step], 0, DecLimit));
    foreach (windows[step])
      jobs.push_back(fail_fast_job(env, slot, name, 60, windows[step], DecStall));
    foreach (jobs[step]) begin
      nyl_job job;
      longint start;
      longint elapsed;
      longint bound;
      job = jobs[step];
      if (job == null) continue;
      env.submit(job);
      env.send(job);
      env.wait_idle("fail fast");

      // From the cycle the core takes the codeword to the record seen at CPL_HEAD0
      start = env.probe.core_take[job.cfg.tag];
      if (start < longint'(job.submit_cycle)) begin
        fail($sformatf("%s: the core was never seen taking the codeword", job.label));
        continue;
      end
      elapsed = longint'(job.complete_cycle) - start;
      bound = longint'((job.result.status == DecLimit) ? job.cfg.limit : job.result.iterations) *
          longint'(length) + 300;
      note($sformatf(
           "%s: %0d iterations, %0d cycles from the core taking the codeword, bound %0d",
           job.label,
           job.result.iterations,
           elapsed,
           bound
           ));
      if (elapsed > bound)
        fail($sformatf(
             "%s: completion visible %0d cycles after the core took the codeword, bound %0d",
             job.label,
             elapsed,
             bound
             ));
      if (real'(elapsed) / real'(bound) > worst) worst = real'(elapsed) / real'(bound);
      measured++;
    end
    slot = (slot + 1) % NumSlots;
  end
  if (measured == 0) fail("no code of this build was measured");
  $display("METRIC fail_fast_worst_fraction %.3f", worst);
endtask
