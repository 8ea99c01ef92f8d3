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
