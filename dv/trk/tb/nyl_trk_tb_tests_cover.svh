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

// Frame built ahead, given to its job once the job is submitted
function automatic void frame_of(nyl_trk_env env, nyl_trk_tb_job item, nyl_trk_frame frame,
                                 const ref nyl_trk_beat_t beats[$]);
  item.page = nyl_trk_count(item.job, beats);
  item.frame = frame;
  item.has_frame = 1'b1;
  env.model.frame(item.page.input_error ? TrkFrameWrongLength : TrkFrameCounted, item.page);
  env.planes_count[item.job.planes]++;
endfunction

// The next frame follows a one-beat frame with no gap and must wait with
// s_axis_tready low until its job is submitted some 50 cycles later, and is
// then counted for that job. The one-beat frame takes the only job and ends
// it INPUT_ERROR, or ABORTED with the abort in the cycle of its beat. In the
// last mode its beat waits behind the pages of two short jobs when the abort
// comes, so its job is taken without a frame and the beat is discarded ahead
// of the next frame.
task automatic test_one_beat_offer(nyl_trk_env env);
  string mode_names[4] = '{"beat after the submit", "beat waiting for the submit",
                           "aborted in the beat's cycle", "aborted while the beat waits"};

  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(32); round++) begin
    nyl_trk_tb_job item;
    nyl_trk_tb_job next;
    nyl_trk_job_t first_job;
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_beat_t next_beats[$];
    nyl_trk_frame frame;
    nyl_trk_frame next_frame;
    nyl_trk_frame ahead[$];
    int mode;
    int first_tag;
    int tag;
    longint unsigned abort_cycle;
    longint unsigned submit_cycle;
    longint unsigned watch_from;
    longint unsigned early_cycle;
    longint unsigned ready_cycles[$];
    bit watching;
    bit resent;

    // Every mode meets short and long jobs on both sides, and every pair of
    // plane counts comes up. A beat held back by short pages is of a short job.
    mode = round % 4;
    first_job = env.random_job(round % 4, 1 + (round / 2) % 3,
                               ((round / 4) % 2 == 0 || mode == 3) ? $urandom_range(1, 15) :
                               $urandom_range(16, 40));
    job = env.random_job((round + 1) % 4, 1 + (round + round / 3) % 3,
                         ((round / 8) % 2 == 0) ? $urandom_range(1, 15) :
                         $urandom_range(16, 40));

    // One-beat frame, and the next job's frame right behind it
    env.random_page(first_job, 2, beats);
    beats = beats[0:0];
    env.random_page(job, 2, next_beats);
    first_tag = env.new_tag();
    tag = env.new_tag();
    frame = new();
    frame.fill(first_tag, beats);
    frame.no_gaps = 1'b1;
    next_frame = new();
    next_frame.fill(tag, next_beats);
    next_frame.no_gaps = 1'b1;

    // Cycles with s_axis_tready high
    watching = 1'b1;
    fork
      while (watching) begin
        @(posedge env.ctrl.clk);
        if (env.source.vif.tready === 1'b1) ready_cycles.push_back(cycle);
      end
    join_none

    // Two three-plane jobs of one column ahead, so that one page waits while
    // the estimator works on the other
    if (mode == 3) begin
      for (int index = 0; index < 2; index++) begin
        nyl_trk_job_t filler;
        nyl_trk_tb_job filler_item;
        nyl_trk_beat_t filler_beats[$];
        filler = env.random_job((round + 2) % 4, 3, 1);
        env.random_page(filler, 2, filler_beats);
        env.submit(filler, env.new_tag(), filler_item);
        if (filler_item != null) ahead.push_back(env.frame_for(filler_item, filler_beats));
      end
      if (ahead.size() != 2) begin
        fail("job ahead of the one-beat job refused");
        watching = 1'b0;
        break;
      end
    end

    // One-beat job
    if (mode == 1) begin
      env.source.push(frame);
      env.source.push(next_frame);
      env.wait_cycles($urandom_range(1, 8));
    end
    env.submit(first_job, first_tag, item);
    if (item == null) begin
      fail($sformatf("submit of tag %0d refused", first_tag));
      watching = 1'b0;
      break;
    end
    if (mode != 3) frame_of(env, item, frame, beats);
    if (mode == 2) begin
      while (env.source.vif.tready !== 1'b1) @(posedge env.ctrl.clk);
      abort_cycle = cycle + 10;
      frame.start_at = abort_cycle;
    end
    if (mode != 1) begin
      foreach (ahead[index]) env.source.push(ahead[index]);
      env.source.push(frame);
      env.source.push(next_frame);
    end

    // Abort in the beat's cycle, or while it waits
    if (mode == 3) begin
      while (!ahead[$].done) @(posedge env.ctrl.clk);
      abort_cycle = cycle + 3;
    end
    if (mode >= 2) begin
      env.abort(abort_cycle);
      if (env.apb.access_cycle != abort_cycle) fail("abort not placed in its cycle");
    end
    if (mode == 3) begin
      if (frame.accepted != 0 && frame.first_cycle <= abort_cycle)
        fail($sformatf("one-beat frame of tag %0d taken in cycle %0d, before the abort in cycle %0d with a page waiting",
                       first_tag, frame.first_cycle, abort_cycle));
      watch_from = abort_cycle + 1;
    end else begin
      while (!frame.done) @(posedge env.ctrl.clk);
      if (mode == 1 && frame.first_cycle <= item.submit_cycle)
        fail($sformatf("one-beat frame of tag %0d taken in cycle %0d, its submit in cycle %0d",
                       first_tag, frame.first_cycle, item.submit_cycle));
      if (mode == 2 && frame.first_cycle != abort_cycle)
        fail($sformatf("one-beat frame in cycle %0d, expected the abort cycle %0d",
                       frame.first_cycle, abort_cycle));
      watch_from = frame.last_cycle + 1;
    end

    // Firmware submits the next job some 50 cycles later
    env.wait_cycles($urandom_range(40, 60));
    env.submit(job, tag, next);
    submit_cycle = env.apb.access_cycle;
    if (next == null) begin
      fail($sformatf("submit of tag %0d refused", tag));
      watching = 1'b0;
      break;
    end

    // Ready low up to the submit's access cycle
    early_cycle = 0;
    foreach (ready_cycles[index])
    if (ready_cycles[index] >= watch_from && ready_cycles[index] <= submit_cycle &&
        early_cycle == 0)
      early_cycle = ready_cycles[index];
    if (early_cycle != 0)
      fail($sformatf("s_axis_tready high in cycle %0d with no job offered, after the one-beat frame of tag %0d (%0d columns, %0d planes, %s), low expected from cycle %0d to the submit of tag %0d in cycle %0d",
                     early_cycle, first_tag, first_job.cols, first_job.planes,
                     mode_names[mode], watch_from, tag, submit_cycle));

    // A frame taken before the submit was discarded, so its job gets a new one
    resent = next_frame.accepted != 0 && next_frame.first_cycle <= submit_cycle;
    if (resent) begin
      note($sformatf("frame of tag %0d taken from cycle %0d and discarded, sent again",
                     tag, next_frame.first_cycle));
      env.model.errors[TrkErrUnknownFrame] = 1'b1;
      next_frame = new();
      next_frame.fill(tag, next_beats);
      next_frame.no_gaps = 1'b1;
      env.source.push(next_frame);
    end
    frame_of(env, next, next_frame, next_beats);

    // The job is offered from the cycle after the access cycle and ready is a
    // flop, so the first beat is taken one or two cycles after the access. A
    // beat left from the aborted job goes first, discarded for its tag.
    while (!next_frame.done) @(posedge env.ctrl.clk);
    watching = 1'b0;
    if (mode == 3) begin
      env.model.errors[TrkErrUnknownFrame] = 1'b1;
      if (frame.first_cycle > submit_cycle + 2)
        fail($sformatf("beat of aborted tag %0d taken in cycle %0d, submit in cycle %0d",
                       first_tag, frame.first_cycle, submit_cycle));
      if (next_frame.first_cycle != frame.first_cycle + 1)
        fail($sformatf("first beat of tag %0d accepted in cycle %0d, the discarded beat in cycle %0d",
                       tag, next_frame.first_cycle, frame.first_cycle));
    end else if (!resent && next_frame.first_cycle > submit_cycle + 2) begin
      fail($sformatf("first beat of tag %0d accepted in cycle %0d, submit in cycle %0d",
                     tag, next_frame.first_cycle, submit_cycle));
    end
    if (next_frame.last_cycle - next_frame.first_cycle != next_beats.size() - 1)
      fail($sformatf("frame of tag %0d took %0d cycles for %0d beats", tag,
                     next_frame.last_cycle - next_frame.first_cycle + 1, next_beats.size()));
    env.drain();
  end
  env.check_errors();
endtask
