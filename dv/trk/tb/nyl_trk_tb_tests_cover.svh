// =============================================================================
// nyl_trk_tb_tests_cover.svh
// Tracking engine tests of limit values and rare cycles
// =============================================================================

// =============================================================================
// Offsets and levels at their limits
// =============================================================================

// Words at the top and bottom of the offset range, looked up in every cycle,
// then jobs whose outer levels sit at -128 and +127 DAC steps, so that the
// one-sided estimate and the lookup rounding saturate
task automatic test_offset_limits(nyl_trk_env env);
  int offsets[4] = '{2047, 2040, 2024, -2048};

  foreach (offsets[index]) begin
    nyl_trk_ctx_t word;
    word = env.random_context();
    word.offset = 12'(offsets[index]);
    env.ctx_write(index, word);
  end
  lookups_on(100, 0, 3);
  env.wait_cycles(200);
  lookups_on(30, 0, 7);

  // Outer levels at the limits, with steps large enough to pass them
  for (int ctx = 4; ctx < 8; ctx++) begin
    nyl_trk_ctx_t word;
    word = env.random_context();
    word.max_step = 8'($urandom_range(16, 255));
    env.ctx_write(ctx, word);
  end

  for (int round = 0; round < env.count(24); round++) begin
    nyl_trk_job_t job;
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    int ctx;
    int planes;
    real drift;

    ctx = 4 + round % 4;
    planes = 2 + round % 2;
    job = env.random_job(ctx, planes, $urandom_range(4, 24));
    job.min_err = 8'($urandom_range(1, 3));
    if (planes == 3) begin
      job.soft_offset[0] = -8'sd128;
      job.soft_offset[TrkSoftLevels-1] = 8'sd127;
    end else begin
      job.soft_offset[1] = -8'sd128;
      job.soft_offset[TrkSoftLevels-2] = 8'sd127;
    end
    if (env.word_known[ctx]) job.read_offset = nyl_trk_round_offset(env.model.words[ctx].offset);

    // Drift far to one side in half of the rounds
    drift = (round % 4 < 2) ? 2.0 : 24.0;
    if ($urandom_range(1) == 0) drift = -drift;
    env.draw_page(job, real'(int'(job.read_offset)) + drift, 1.0 + 3.0 * env.random.uniform(),
                  1.0e-2, beats);
    env.wait_room();
    env.submit(job, env.new_tag(), item);
    if (item == null) fail($sformatf("job with levels at the limits refused in round %0d", round));
    else env.send(item, beats);
    if ($urandom_range(1) == 0) env.pop_record_any();
  end
  env.drain();
  env.check_errors();
endtask

// =============================================================================
// Aborted one-beat frame
// =============================================================================

// The only beat of a short frame arrives in the abort cycle, so the job ends
// aborted on its first beat and the next frame must be matched as usual
task automatic test_abort_one_beat(nyl_trk_env env);
  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(6); round++) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_frame frame;
    longint unsigned abort_cycle;

    drifted_job(env, round % 4, 1 + round % 3, $urandom_range(1, 12), 2.0, 1'b1, item, beats);
    beats = beats[0:0];
    while (env.source.vif.tready !== 1'b1) @(posedge env.ctrl.clk);
    abort_cycle = cycle + 10;
    frame = env.frame_for(item, beats);
    frame.no_gaps = 1'b1;
    frame.start_at = abort_cycle;
    env.source.push(frame);
    env.abort(abort_cycle);
    if (env.apb.access_cycle != abort_cycle) fail("abort not placed in its cycle");
    while (!frame.done) @(posedge env.ctrl.clk);
    if (frame.first_cycle != abort_cycle)
      fail($sformatf("one-beat frame in cycle %0d, expected the abort cycle %0d",
                     frame.first_cycle, abort_cycle));
    env.drain();

    // Next job on a frame of its own length
    env.random_traffic_job(round % 4, 1 + round % 3, $urandom_range(1, 8));
    env.drain();
  end
  env.check_errors();
endtask

// =============================================================================
// Frame behind a one-beat frame
// =============================================================================

// A one-beat frame takes its job and ends it INPUT_ERROR in one cycle, and no
// job is queued behind it. The next frame follows with no gap, so its first
// beat must wait with s_axis_tready low until its job is submitted, and its
// frame is then counted for that job.
task automatic test_one_beat_offer(nyl_trk_env env);
  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(6); round++) begin
    nyl_trk_tb_job item;
    nyl_trk_tb_job next;
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_beat_t next_beats[$];
    nyl_trk_frame frame;
    nyl_trk_frame next_frame;
    int tag;

    // One-beat frame of the only job
    drifted_job(env, round % 4, 1 + round % 3, (round < 3) ? $urandom_range(1, 15) :
                $urandom_range(16, 40), 2.0, 1'b1, item, beats);
    beats = beats[0:0];
    frame = env.frame_for(item, beats);
    frame.no_gaps = 1'b1;

    // Frame of a job not yet submitted
    job = env.random_job((round + 1) % 4, 1 + (round + 1) % 3, $urandom_range(2, 12));
    env.random_page(job, 2, next_beats);
    tag = env.new_tag();
    next_frame = new();
    next_frame.fill(tag, next_beats);
    next_frame.no_gaps = 1'b1;

    env.source.push(frame);
    env.source.push(next_frame);
    while (!frame.done) @(posedge env.ctrl.clk);
    env.wait_cycles(20);

    if (next_frame.accepted != 0) begin
      fail($sformatf("first beat of tag %0d accepted in cycle %0d with no job offered, after the one-beat frame of tag %0d in cycle %0d",
                     tag, next_frame.first_cycle, item.job.tag, frame.last_cycle));
      env.model.errors[TrkErrUnknownFrame] = 1'b1;
      while (!next_frame.done) @(posedge env.ctrl.clk);
      env.drain();
      break;
    end

    // Its job, matched to the waiting frame
    env.submit(job, tag, next);
    if (next == null) begin
      fail($sformatf("submit of tag %0d refused", tag));
      break;
    end
    next.page = nyl_trk_count(next.job, next_beats);
    next.frame = next_frame;
    next.has_frame = 1'b1;
    env.model.frame(TrkFrameCounted, next.page);
    env.drain();
  end
  env.check_errors();
endtask
