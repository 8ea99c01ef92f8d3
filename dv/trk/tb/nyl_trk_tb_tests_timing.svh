// =============================================================================
// nyl_trk_tb_tests_timing.svh
// Input rate, latency and gain tests
// =============================================================================

// Estimator cycles per job by plane count, from the algorithm specification
localparam int EstCycles[4] = '{0, 12, 36, 43};
localparam int MaxBoundaryLoss = 2;
localparam int MaxRecordLatency = 100;

// =============================================================================
// Back-to-back frames
// =============================================================================

// Eight jobs are submitted before their frames, so every frame finds its job
// offered and the completion queue has room for all eight records. Returns
// the largest number of cycles lost between a TLAST beat and the next first
// beat.
task automatic frame_batch(nyl_trk_env env, int planes, int min_cols, int max_cols,
                           output int worst);
  nyl_trk_tb_job items[$];
  nyl_trk_beat_t pages[$][$];
  nyl_trk_frame frames[$];
  worst = 0;
  for (int index = 0; index < TrkJobDepth; index++) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    drifted_job(env, index % 4, planes, $urandom_range(min_cols, max_cols),
                env.random.uniform() * 6.0 - 3.0, 1'b1, item, beats);
    items.push_back(item);
    pages.push_back(beats);
  end
  foreach (items[index]) begin
    nyl_trk_frame frame;
    nyl_trk_beat_t beats[$];
    beats = pages[index];
    frame = env.frame_for(items[index], beats);
    frame.no_gaps = 1'b1;
    frames.push_back(frame);
    env.source.push(frame);
  end
  while (!frames[$].done) @(posedge env.ctrl.clk);
  for (int index = 1; index < frames.size(); index++) begin
    int lost;
    lost = int'(frames[index].first_cycle - frames[index-1].last_cycle) - 1;
    if (lost > worst) worst = lost;
    if (lost > MaxBoundaryLoss && min_cols >= 16)
      note($sformatf("%0d cycles lost after the TLAST of tag %0d in cycle %0d (%0d planes, %0d and %0d columns)",
                     lost, items[index-1].job.tag, frames[index-1].last_cycle, planes,
                     items[index-1].job.cols, items[index].job.cols));
  end
  env.drain();
endtask

// One-column frames see the estimator's cycles per job
task automatic test_one_column(nyl_trk_env env);
  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    int worst;
    worst = 0;
    for (int round = 0; round < env.count(4); round++) begin
      int lost;
      frame_batch(env, planes, 1, 1, lost);
      if (lost > worst) worst = lost;
    end
    $display("METRIC one_column_lost_p%0d %0d", planes, worst);
    note($sformatf("%0d-plane one-column frames: at most %0d cycles lost per frame, limit %0d",
                   planes, worst, EstCycles[planes]));
    if (worst > EstCycles[planes])
      fail($sformatf("%0d cycles lost after a one-column frame, above the estimator's %0d",
                     worst, EstCycles[planes]));
  end
endtask

// Frames of at least 16 columns lose at most two cycles at each boundary
task automatic test_throughput(nyl_trk_env env);
  int worst;
  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  worst = 0;
  for (int round = 0; round < env.count(12); round++) begin
    int lost;
    int planes;
    planes = 1 + round % 3;
    if (round < 3) frame_batch(env, planes, 16, 16, lost);
    else frame_batch(env, planes, 16, 48, lost);
    if (lost > worst) worst = lost;
  end
  $display("METRIC boundary_lost_max %0d", worst);
  note($sformatf("at most %0d cycles lost between frames of 16 columns or more, limit %0d", worst,
                 MaxBoundaryLoss));
  if (worst > MaxBoundaryLoss)
    fail($sformatf("%0d cycles lost between back-to-back frames, limit %0d", worst,
                   MaxBoundaryLoss));
endtask

// =============================================================================
// Latency
// =============================================================================

// CPL_HEAD0 is read back to back from the frame's TLAST. A read whose setup
// cycle lies 100 cycles or more after the TLAST must show the record.
task automatic test_latency(nyl_trk_env env);
  int worst;
  init_contexts(env, 0, 3);
  lookups_on(100, 0, 3);
  env.source.gap_percent = 0;
  env.apb.idle_max = 0;
  worst = 0;
  for (int round = 0; round < env.count(30); round++) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_frame frame;
    bit [31:0] head;
    longint unsigned last;
    int latency;
    drifted_job(env, round % 4, 1 + round % 3, $urandom_range(1, TrkMaxCols), 2.0, 1'b1, item,
                beats);
    frame = env.frame_for(item, beats);
    frame.no_gaps = 1'b1;
    env.source.push(frame);
    while (!frame.done) @(posedge env.ctrl.clk);
    last = frame.last_cycle;
    forever begin
      // The read that would pass the limit is set up exactly on it instead
      if (cycle + 2 <= last + MaxRecordLatency && cycle + 6 > last + MaxRecordLatency) begin
        bit slverr;
        env.apb.read(TrkRegCplHead0, head, slverr, last + MaxRecordLatency + 1);
      end else begin
        env.reg_read(TrkRegCplHead0, head);
      end
      if (head[31]) break;
      if (env.apb.setup_cycle >= last + MaxRecordLatency) begin
        fail($sformatf("no record %0d cycles after TLAST", env.apb.setup_cycle - last));
        break;
      end
    end
    latency = int'(env.apb.setup_cycle - last);
    if (latency > worst) worst = latency;
    env.drain();
  end
  $display("METRIC record_latency_max %0d", worst);
  $display("METRIC lookups_checked %0d", lookup_count);
  note($sformatf("records seen at most %0d cycles after TLAST (read resolution 4 cycles), limit %0d",
                 worst, MaxRecordLatency));
endtask

// =============================================================================
// Updates at every gain shift
// =============================================================================

// The page optimum lies a few steps above or below the tracked offset, more
// for larger gains, so that every gain moves the offset both ways
task automatic test_gain_sweep(nyl_trk_env env);
  int moved_up[8];
  int moved_down[8];
  init_contexts(env, 0, 0);
  for (int gain = 0; gain < 8; gain++) begin
    for (int round = 0; round < env.count(6); round++) begin
      nyl_trk_ctx_t word;
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      nyl_trk_job_t job;
      nyl_trk_offset_t old_offset;
      bit popped;
      nyl_trk_cpl_t got;
      real drift;
      word = env.random_context();
      word.gain = 3'(gain);
      word.lower = -8'sd100;
      word.upper = 8'sd100;
      word.offset = 12'($urandom_range(0, 640) - 320);
      word.max_step = (round == 5) ? 8'd8 : 8'd255;
      env.ctx_write(1, word);
      old_offset = word.offset;
      job = env.random_job(1, 1 + round % 3, 24);
      job.update = 1'b1;
      job.read_offset = nyl_trk_round_offset(word.offset);
      drift = (2.0 + real'(gain) + 2.0 * env.random.uniform()) * ((round % 2 == 0) ? 1.0 : -1.0);
      env.draw_page(job, real'(int'(job.read_offset)) + drift, 2.5, 8e-3, beats);
      env.submit(job, env.new_tag(), item);
      env.send(item, beats);
      do env.pop_record(popped, got); while (!popped);
      if (got.status inside {TrkUpdated, TrkOneSided}) begin
        if ($signed(got.offset) > $signed(old_offset)) moved_up[gain]++;
        if ($signed(got.offset) < $signed(old_offset)) moved_down[gain]++;
      end
      env.check_context(1);
    end
  end
  for (int gain = 0; gain < 8; gain++) begin
    note($sformatf("gain %0d: %0d updates up, %0d down", gain, moved_up[gain], moved_down[gain]));
    if (moved_up[gain] == 0 || moved_down[gain] == 0)
      fail($sformatf("gain %0d was not seen moving the offset both ways", gain));
  end
endtask
