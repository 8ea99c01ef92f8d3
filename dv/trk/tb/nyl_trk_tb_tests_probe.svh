// =============================================================================
// nyl_trk_tb_tests_probe.svh
// Tests added for faults in the page slots
// =============================================================================

// =============================================================================
// Page behind a page that ends before its side issue
// =============================================================================

localparam int CutPushCycles = 3;

// Two three-plane jobs of one column keep the estimator busy while a frame
// cut short and a complete frame of 16 columns queue behind them, both of
// jobs of at least 16 columns, so that their pages wait. Each page is taken
// in the push cycle of the page before it. A cut-short page is therefore
// pushed at most 3 cycles after the push before it, and the complete page
// behind it within its own cycles per job of that push, whenever the page
// had reached the unit's slots by then (3 cycles after its TLAST beat).
task automatic test_page_release(nyl_trk_env env);
  int judged[TrkMaxPlanes+1][TrkMaxPlanes+1];
  int worst[TrkMaxPlanes+1][TrkMaxPlanes+1];
  int cut_judged;
  int cut_worst;

  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(180); round++) begin
    nyl_trk_tb_job items[$];
    nyl_trk_frame frames[$];
    int planes[4];
    int cols[4];
    int cut_planes;
    int next_planes;

    // Busy jobs, the cut-short job, the job behind it
    cut_planes = 1 + round % TrkMaxPlanes;
    next_planes = 1 + (round / TrkMaxPlanes) % TrkMaxPlanes;
    planes = '{3, 3, cut_planes, next_planes};
    cols = '{1, 1, $urandom_range(16, 40), 16};

    env.source.hold = 1'b1;
    for (int index = 0; index < 4; index++) begin
      nyl_trk_job_t job;
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      nyl_trk_frame frame;
      int ctx;
      ctx = (round + index) % 4;
      job = env.random_job(ctx, planes[index], cols[index]);
      if (env.word_known[ctx]) job.read_offset = nyl_trk_round_offset(env.model.words[ctx].offset);
      if (index < 2)
        env.draw_page(job, real'(int'(job.read_offset)) + env.random.uniform() * 6.0 - 3.0,
                      2.0 + env.random.uniform(), 1.5e-2, beats);
      else
        env.random_page(job, 6, beats);
      if (index == 2) beats = beats[0:$urandom_range(0, beats.size() - 2)];
      env.submit(job, env.new_tag(), item);
      if (item == null) begin
        fail($sformatf("round %0d: job %0d refused", round, index));
        break;
      end
      frame = env.frame_for(item, beats);
      frame.no_gaps = 1'b1;
      env.source.push(frame);
      items.push_back(item);
      frames.push_back(frame);
    end
    env.source.hold = 1'b0;
    if (items.size() != 4) break;
    while (!frames[3].done) @(posedge env.ctrl.clk);
    env.drain();

    // Pushes of the cut-short page and of the page behind it
    for (int index = 2; index < 4; index++) begin
      int limit;
      int gap;
      if (frames[index].last_cycle + 3 > items[index-1].push_cycle) continue;
      limit = (index == 2) ? CutPushCycles : EstCycles[next_planes];
      gap = int'(items[index].push_cycle) - int'(items[index-1].push_cycle);
      if (index == 2) begin
        cut_judged++;
        if (gap > cut_worst) cut_worst = gap;
      end else begin
        judged[cut_planes][next_planes]++;
        if (gap > worst[cut_planes][next_planes]) worst[cut_planes][next_planes] = gap;
      end
      if (gap > limit)
        fail($sformatf("round %0d: record of tag %0d (%0d planes, %0s) pushed in cycle %0d, %0d cycles after the push of tag %0d (%0d planes, %0s) in cycle %0d, limit %0d; TLAST of tag %0d in cycle %0d",
                       round, items[index].job.tag, planes[index],
                       (index == 2) ? "cut short" : "complete", items[index].push_cycle, gap,
                       items[index-1].job.tag, planes[index-1],
                       (index == 3) ? "cut short" : "complete", items[index-1].push_cycle,
                       limit, items[index].job.tag, frames[index].last_cycle));
    end
  end

  // Every pair of plane counts judged
  note($sformatf("cut-short pages: %0d judged, push gap at most %0d, limit %0d", cut_judged,
                 cut_worst, CutPushCycles));
  if (cut_judged == 0) fail("no cut-short page waited behind a busy estimator");
  for (int cut = 1; cut <= TrkMaxPlanes; cut++) begin
    for (int next = 1; next <= TrkMaxPlanes; next++) begin
      note($sformatf("cut short of %0d planes, then %0d planes: %0d pairs judged, push gap at most %0d, limit %0d",
                     cut, next, judged[cut][next], worst[cut][next], EstCycles[next]));
      if (judged[cut][next] == 0)
        fail($sformatf("no page of %0d planes waited behind a cut-short page of %0d planes",
                       next, cut));
    end
  end
  env.check_errors();
endtask
