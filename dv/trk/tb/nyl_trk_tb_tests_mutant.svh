// =============================================================================
// nyl_trk_tb_tests_mutant.svh
// Tests added for faults that the other tests missed
// =============================================================================

// =============================================================================
// Pages with one population empty or nearly empty
// =============================================================================

// Pages of all ones, all zeros, or all but a few cells of one value, read
// around the tracked offset at a high error rate so that the sides of the
// present population are used. In half of the jobs min_err is set to one of
// the page's own counts, so that a side sits exactly at its minimum count.
task automatic test_extreme_pages(nyl_trk_env env);
  lookups_on(50, 0, 3);
  init_contexts(env, 0, 3);
  for (int round = 0; round < env.count(64); round++) begin
    nyl_trk_job_t job;
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_page_t page;
    int counts[$];
    int ctx;
    real spread;
    real zero_mean;
    real one_mean;

    ctx = round % 4;
    job = env.random_job(ctx, 1 + (round / 4) % 3, $urandom_range(1, 12));
    if (env.word_known[ctx] && $urandom_range(3) != 0)
      job.read_offset = nyl_trk_round_offset(env.model.words[ctx].offset);
    spread = 1.0 + 3.0 * env.random.uniform();
    nyl_trk_page_model::place(spread,
                              real'(int'(job.read_offset)) + env.random.uniform() * 12.0 - 6.0,
                              $pow(10.0, -2.5 + 1.5 * env.random.uniform()), zero_mean,
                              one_mean);
    env.pages.set(zero_mean, one_mean, spread);
    case (round % 4)
      0: env.pages.ones_fraction = 1.0;
      1: env.pages.ones_fraction = 0.0;
      2: env.pages.ones_fraction = 1.0 - 0.004 * env.random.uniform();
      default: env.pages.ones_fraction = 0.004 * env.random.uniform();
    endcase
    env.pages.read(job, beats);

    // Minimum count on a count of the page
    page = nyl_trk_count(job, beats);
    for (int level = 0; level < TrkLevels; level++) begin
      if (!nyl_trk_level_used(int'(job.planes), level)) continue;
      if (page.e10[level] inside {[1 : 255]}) counts.push_back(int'(page.e10[level]));
      if (page.e01[level] inside {[1 : 255]}) counts.push_back(int'(page.e01[level]));
    end
    if (counts.size() != 0 && $urandom_range(1) == 0)
      job.min_err = 8'(counts[$urandom_range(counts.size() - 1)]);

    env.wait_room();
    env.submit(job, env.new_tag(), item);
    if (item == null) fail("job of an extreme page refused");
    else env.send(item, beats);
    if ($urandom_range(2) == 0) env.pop_record_any();
  end
  env.pages.ones_fraction = 0.5;
  env.drain();
endtask

// =============================================================================
// Context read result around later commands
// =============================================================================

// CTX_STATUS.invalid and perr give the result of the last read. A read
// command clears them, so a CTX_STATUS read set up straight after the
// command, while busy is set, sees both clear. A write command leaves them
// as the last read found them.
task automatic test_ctx_status(nyl_trk_env env);
  int busy_seen;
  init_contexts(env, 0, 7);
  env.apb.idle_max = 0;
  busy_seen = 0;
  for (int round = 0; round < env.count(36); round++) begin
    nyl_trk_ctx_t word;
    bit [31:0] status;
    bit invalid;
    bit perr;
    bit slverr;
    int first;
    int second;

    // A read that leaves invalid, perr or neither set
    case (round % 3)
      0: first = 128 + $urandom_range(0, 127);
      1: begin
        first = $urandom_range(0, 7);
        env.corrupt(first, $urandom_range(0, TrkCtxWordW));
      end
      default: first = $urandom_range(0, 7);
    endcase
    env.check_context(first);
    invalid = !env.model.valid[first];
    perr = env.model.valid[first] && env.model.perr[first];

    // A write command keeps the result
    if ($urandom_range(1) == 0) begin
      second = $urandom_range(0, 7);
      env.ctx_write(second, env.random_context());
      env.reg_read(TrkRegCtxStatus, status);
      if (status[2:0] !== {perr, invalid, 1'b0} || status[15:8] !== 8'(second))
        fail($sformatf("CTX_STATUS 0x%08h after a write of context %0d, expected invalid %0b perr %0b",
                       status, second, invalid, perr));
    end

    // A read command clears it from its access cycle
    second = ($urandom_range(1) == 0) ? $urandom_range(0, 7) : 128 + $urandom_range(0, 127);
    env.fw.get();
    env.apb.burst_begin();
    env.apb.write(TrkRegCtxCmd, {23'h0, 1'b0, 8'(second)}, slverr);
    env.apb.read(TrkRegCtxStatus, status, slverr);
    env.apb.burst_end();
    if (status[0]) begin
      busy_seen++;
      if (status[2:1] !== 2'b00 || status[15:8] !== 8'(second))
        fail($sformatf("CTX_STATUS 0x%08h while a read of context %0d is in progress",
                       status, second));
    end
    env.ctx_wait(1'b1, second);
    env.fw.put();
    env.check_context(second);
    if (round % 3 == 1) env.ctx_write(first, env.random_context());
  end
  note($sformatf("CTX_STATUS read while busy after %0d of %0d read commands", busy_seen,
                 env.count(36)));
  if (busy_seen == 0) fail("no CTX_STATUS read came while a read command was in progress");
endtask

// =============================================================================
// Contexts and levels at the ends of their ranges
// =============================================================================

// Context fields over their whole ranges, lower limits above upper ones
// included, and level offsets spread up to the ends of the 8-bit range, so
// that estimates, steps, limits, page counts and lookups saturate
task automatic test_extreme_levels(nyl_trk_env env);
  lookups_on(50, 0, 7);
  for (int round = 0; round < env.count(96); round++) begin
    nyl_trk_ctx_t word;
    nyl_trk_job_t job;
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    int ctx;
    int spacing;
    int below;
    int above;
    real spread;

    ctx = round % 8;
    if (round < 8 || $urandom_range(2) == 0) begin
      word = TrkCtxWordW'({$urandom, $urandom});
      if ($urandom_range(3) == 0) word.pages = 14'h3FFE + 14'($urandom_range(1));
      if ($urandom_range(3) == 0) word.sigma = 10'h3FF - 10'($urandom_range(15));
      if ($urandom_range(3) == 0) begin
        word.lower = -8'sd128;
        word.upper = 8'sd127;
      end
      env.ctx_write(ctx, word);
    end

    job = env.random_job(ctx, 1 + round % 3, $urandom_range(1, 16));
    job.update = $urandom_range(7) != 0;
    job.min_err = ($urandom_range(3) == 0) ? 8'($urandom_range(1, 255)) : 8'($urandom_range(1, 8));
    spacing = $urandom_range(1, 42);
    below = 0;
    above = 0;
    for (int level = TrkHardLevel - 1; level >= 0; level--) begin
      below -= $urandom_range(1, spacing);
      job.soft_offset[level] = 8'(below);
    end
    for (int level = TrkHardLevel + 1; level < TrkLevels; level++) begin
      above += $urandom_range(1, spacing);
      job.soft_offset[level-1] = 8'(above);
    end
    case ($urandom_range(3))
      0: job.read_offset = 8'sd127 - 8'($urandom_range(7));
      1: job.read_offset = -8'sd128 + 8'($urandom_range(7));
      default: job.read_offset = 8'($urandom);
    endcase
    spread = 1.0 + 19.0 * env.random.uniform();
    env.draw_page(job, real'(int'(job.read_offset)) + env.random.uniform() * 120.0 - 60.0,
                  spread, $pow(10.0, -3.0 + 2.0 * env.random.uniform()), beats);

    env.submit(job, env.new_tag(), item);
    if (item == null) fail("job with levels at the ends of their range refused");
    else env.send(item, beats);
    env.drain();
  end
endtask

// =============================================================================
// Abort with jobs queued behind the counted ones
// =============================================================================

// Up to 8 jobs are submitted and only the oldest few get their frames, so
// the abort finds jobs not yet offered at every position of the job queue.
// Each must end ABORTED without a frame, and the jobs submitted after the
// abort must be matched to their frames as usual.
task automatic test_abort_queued(nyl_trk_env env);
  lookups_on(30, 0, 7);
  init_contexts(env, 0, 7);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(48); round++) begin
    nyl_trk_tb_job items[$];
    nyl_trk_beat_t pages[$][$];
    int queued;
    int sent;

    queued = $urandom_range(1, TrkJobDepth);
    sent = $urandom_range(0, queued - 1);
    for (int index = 0; index < queued; index++) begin
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      drifted_job(env, (round + index) % 8, $urandom_range(1, 3), $urandom_range(1, 8),
                  env.random.uniform() * 6.0 - 3.0, 1'b1, item, beats);
      if (item == null) fail("submit refused with room in the job queue");
      items.push_back(item);
      pages.push_back(beats);
    end
    for (int index = 0; index < sent; index++) begin
      nyl_trk_beat_t beats[$];
      beats = pages[index];
      env.send(items[index], beats);
    end
    while (!env.source.idle()) @(posedge env.ctrl.clk);
    env.wait_cycles($urandom_range(0, 60));
    env.abort();
    env.drain();
    repeat ($urandom_range(1, 3))
      env.random_traffic_job($urandom_range(0, 7), $urandom_range(1, 3), $urandom_range(1, 8));
    env.drain();
    for (int ctx = 0; ctx < 8; ctx++) env.check_context(ctx);
  end
  env.check_errors();
endtask
