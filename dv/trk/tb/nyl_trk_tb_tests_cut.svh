// =============================================================================
// nyl_trk_tb_tests_cut.svh
// Long frames after a frame cut short
// =============================================================================

localparam int CutEarlyMaxBeat = 7;
localparam int CutLongFrames   = 6;

// Stream of one or more sequences, each of short frames, one frame cut short
// and complete long frames, with the beat of each TLAST (-1 for a complete
// frame)
class nyl_trk_cut_plan;
  int planes[$];
  int cols[$];
  int ctxs[$];
  int cut[$];
endclass

// Short frames, a frame of a long job cut at the given beat (-1 for a random
// early beat) and six complete long frames of random plane counts
function automatic void cut_append(nyl_trk_cut_plan plan, int short_planes[$], int short_cols,
                                   int cut_planes, int cut_beat);
  foreach (short_planes[place]) begin
    plan.planes.push_back(short_planes[place]);
    plan.cols.push_back((short_cols == 0) ? $urandom_range(1, ShortFrameMaxCols) : short_cols);
    plan.ctxs.push_back($urandom_range(0, 3));
    plan.cut.push_back(-1);
  end

  plan.planes.push_back(cut_planes);
  plan.cols.push_back($urandom_range(LongFrameCols, LongFrameMaxCols));
  plan.ctxs.push_back($urandom_range(0, 3));
  plan.cut.push_back((cut_beat < 0) ? $urandom_range(1, CutEarlyMaxBeat) : cut_beat);

  for (int place = 0; place < CutLongFrames; place++) begin
    plan.planes.push_back($urandom_range(1, TrkMaxPlanes));
    plan.cols.push_back(($urandom_range(1) == 0) ? LongFrameCols :
                                                   $urandom_range(LongFrameCols + 1,
                                                                  LongFrameMaxCols));
    plan.ctxs.push_back($urandom_range(0, 3));
    plan.cut.push_back(-1);
  end
endfunction

// As mix_send, with the frames of the plan cut at their TLAST beats. The
// source holds the frames until the first eight jobs are submitted.
task automatic cut_send(nyl_trk_env env, string label, nyl_trk_cut_plan plan,
                        nyl_trk_mix_stream stream);
  nyl_trk_job_t fields;
  int ahead;
  int next;

  fields = env.random_job(plan.ctxs[0], TrkMaxPlanes, plan.cols[0]);
  fields.min_err = 8'($urandom_range(1, 4));
  if (env.word_known[plan.ctxs[0]])
    fields.read_offset = nyl_trk_round_offset(env.model.words[plan.ctxs[0]].offset);

  // Frames held until the first jobs are in
  ahead = (plan.planes.size() < TrkJobDepth) ? plan.planes.size() : TrkJobDepth;
  env.source.hold = 1'b1;
  fork
    begin
      while (stream.items.size() < ahead) @(posedge env.ctrl.clk);
      env.source.hold = 1'b0;
    end
  join_none

  // Submit ahead and drain
  next = 0;
  while (next < plan.planes.size() || env.jobs.size() != 0) begin
    if (next < plan.planes.size() && env.jobs.size() < TrkJobDepth) begin
      nyl_trk_job_t job;
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      nyl_trk_frame frame;
      real drift;
      job = fields;
      job.ctx = 8'(plan.ctxs[next]);
      job.planes = 2'(plan.planes[next]);
      job.cols = 8'(plan.cols[next]);
      job.update = $urandom_range(9) != 0;
      drift = env.random.uniform() * 6.0 - 3.0;
      env.draw_page(job, real'(int'(job.read_offset)) + drift, 2.0 + env.random.uniform(),
                    1.5e-2, beats);
      if (plan.cut[next] >= 0) beats = beats[0:plan.cut[next]];
      env.fw.get();
      if (next == 0) env.stage(job);
      else env.stage_cfg(job);
      env.submit_staged(job, env.new_tag(), item);
      env.fw.put();
      if (item == null) begin
        fail($sformatf("%s: job %0d refused", label, next));
        env.source.hold = 1'b0;
        return;
      end
      frame = env.frame_for(item, beats);
      frame.no_gaps = 1'b1;
      env.source.push(frame);
      stream.items.push_back(item);
      stream.frames.push_back(frame);
      stream.queued.push_back(cycle);
      next++;
    end else begin
      bit popped;
      nyl_trk_cpl_t got;
      env.pop_record(popped, got);
      if (!popped) env.wait_cycles(1);
    end
  end
  env.source.hold = 1'b0;

  // Every frame taken at one beat a cycle
  foreach (stream.frames[index])
  if (stream.frames[index].last_cycle - stream.frames[index].first_cycle + 1 !=
      stream.frames[index].beats.size())
    fail($sformatf("%s: frame %0d of tag %0d took %0d cycles for %0d beats", label, index,
                   stream.items[index].job.tag,
                   stream.frames[index].last_cycle - stream.frames[index].first_cycle + 1,
                   stream.frames[index].beats.size()));
endtask

// Every frame of a stream with its cycles
function automatic void cut_show(string label, nyl_trk_cut_plan plan, nyl_trk_mix_stream stream);
  note({"frames of ", label, ":"});
  foreach (stream.items[index]) begin
    string push;
    push = "";
`ifndef NYL_NETLIST
    push = $sformatf(", record pushed in cycle %0d", stream.items[index].push_cycle);
`endif
    note($sformatf("  frame %0d: tag %0d ctx %0d, %0d planes, %0d columns, %0d beats%s, submitted in cycle %0d, queued in cycle %0d, beats in cycles %0d to %0d%s",
                   index, stream.items[index].job.tag, stream.items[index].job.ctx,
                   stream.items[index].job.planes, stream.items[index].job.cols,
                   stream.frames[index].beats.size(),
                   (plan.cut[index] >= 0) ? $sformatf(" (cut at beat %0d)", plan.cut[index]) : "",
                   stream.items[index].submit_cycle, stream.queued[index],
                   stream.frames[index].first_cycle, stream.frames[index].last_cycle, push));
  end
endfunction

// Idle cycles after each cut-short frame and between the complete long
// frames behind it
task automatic cut_run(nyl_trk_env env, string label, nyl_trk_cut_plan plan,
                       nyl_trk_mix_result after_cut[2], nyl_trk_mix_result between,
                       ref int over_limit, ref int shown_worst);
  nyl_trk_mix_stream stream;
  int failed_worst;
  stream = new();
  cut_send(env, label, plan, stream);
  if (stream.frames.size() != plan.planes.size()) return;

  failed_worst = -1;
  for (int index = 1; index < stream.frames.size(); index++) begin
    nyl_trk_mix_result result;
    string text;
    int lost;
    bit behind_cut;
    if (stream.items[index].job.cols < LongFrameCols || plan.cut[index] >= 0) continue;
    behind_cut = plan.cut[index-1] >= 0;
    if (!behind_cut && stream.items[index-1].job.cols < LongFrameCols) continue;
    result = !behind_cut ? between : (plan.cut[index-1] == 0) ? after_cut[0] : after_cut[1];
    lost = mix_lost(label, stream, index, result);
    if (lost < 0) continue;
    result.boundaries++;
    if (lost == 0) continue;
    result.lost_boundaries++;
    text = mix_boundary_text(label, stream, index, lost);
    if (lost > result.worst_lost) begin
      result.worst_lost = lost;
      result.worst_text = text;
    end
    if (!behind_cut && lost > MaxBoundaryLoss) begin
      note($sformatf("over: %s, above the limit of %0d%s", text, MaxBoundaryLoss,
                     short_push_text(stream, index)));
      over_limit++;
      if (lost > failed_worst) failed_worst = lost;
    end
  end
  mix_push(stream, between);

  // Frames of the first stream over the limit and of each worse one
  if (failed_worst > shown_worst) begin
    cut_show(label, plan, stream);
    shown_worst = failed_worst;
  end
endtask

// One to three short frames, a frame of a job of at least 16 columns cut on
// its first beat or a few beats in, then six complete frames of 16 columns or
// more, all sent back to back. At most two cycles are lost between the
// complete long frames. The gap behind the cut-short frame is measured.
task automatic test_long_after_cut(nyl_trk_env env);
  nyl_trk_mix_result after_cut[2];
  nyl_trk_mix_result between[3];
  nyl_trk_cut_plan plan;
  string cut_names[2] = '{"beat 0", "an early beat"};
  int short_planes[$];
  int worst;
  int worst_cut;
  int worst_push;
  int over_limit;
  int shown_worst;

  init_contexts(env, 0, 3);
  lookups_on(30, 0, 3);
  env.source.gap_percent = 0;
  env.apb.idle_max = 0;
  after_cut[0] = new("behind a frame cut at beat 0");
  after_cut[1] = new("behind a frame cut at an early beat");
  between[0] = new("short frames of one column of each plane count from idle");
  between[1] = new("short frames of 1 to 4 columns of mixed plane counts from idle");
  between[2] = new("sequences in one stream");
  over_limit = 0;
  shown_worst = -1;

  // One to three short frames of one column, of each plane count, ahead of
  // a frame cut short of each plane count
  for (int shorts = 1; shorts <= 3; shorts++) begin
    for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
      for (int cut_planes = 1; cut_planes <= TrkMaxPlanes; cut_planes++) begin
        for (int kind = 0; kind < 2; kind++) begin
          string label;
          short_planes.delete();
          repeat (shorts) short_planes.push_back(planes);
          plan = new();
          cut_append(plan, short_planes, 1, cut_planes, (kind == 0) ? 0 : -1);
          label = $sformatf("%0d short of %0d planes, cut of %0d planes at %s", shorts, planes,
                            cut_planes, cut_names[kind]);
          cut_run(env, label, plan, after_cut, between[0], over_limit, shown_worst);
        end
      end
    end
  end

  // Random short frames from idle
  for (int round = 0; round < env.count(24); round++) begin
    int kind;
    short_planes.delete();
    repeat ($urandom_range(1, 3)) short_planes.push_back($urandom_range(1, TrkMaxPlanes));
    kind = round % 2;
    plan = new();
    cut_append(plan, short_planes, 0, $urandom_range(1, TrkMaxPlanes), (kind == 0) ? 0 : -1);
    cut_run(env, $sformatf("random %0d", round), plan, after_cut, between[1], over_limit,
            shown_worst);
  end

  // Sequences back to back, with the estimator busy as each starts
  plan = new();
  for (int round = 0; round < env.count(12); round++) begin
    short_planes.delete();
    repeat ($urandom_range(1, 3)) short_planes.push_back($urandom_range(1, TrkMaxPlanes));
    cut_append(plan, short_planes, ($urandom_range(1) == 0) ? 1 : 0,
               $urandom_range(1, TrkMaxPlanes), ($urandom_range(1) == 0) ? 0 : -1);
  end
  cut_run(env, "stream", plan, after_cut, between[2], over_limit, shown_worst);

  // Summary
  env.apb.idle_max = 2;
  worst = 0;
  worst_cut = 0;
  worst_push = 0;
  foreach (between[group]) begin
    note($sformatf("%s: %0d boundaries between complete long frames, %0d with cycles lost, worst %0d, submits at least %0d cycles ahead, records pushed at most %0d cycles after TLAST",
                   between[group].name, between[group].boundaries,
                   between[group].lost_boundaries, between[group].worst_lost,
                   between[group].min_lead, between[group].worst_push));
    if (between[group].worst_text.len() != 0) note({"  worst: ", between[group].worst_text});
    if (between[group].boundaries == 0)
      fail($sformatf("%s: no boundary between long frames was judged", between[group].name));
    if (between[group].worst_lost > worst) worst = between[group].worst_lost;
    if (between[group].worst_push > worst_push) worst_push = between[group].worst_push;
  end
  foreach (after_cut[kind]) begin
    note($sformatf("%s: %0d boundaries, %0d with cycles lost, worst %0d",
                   after_cut[kind].name, after_cut[kind].boundaries,
                   after_cut[kind].lost_boundaries, after_cut[kind].worst_lost));
    if (after_cut[kind].worst_text.len() != 0) note({"  worst: ", after_cut[kind].worst_text});
    if (after_cut[kind].boundaries == 0)
      fail($sformatf("%s: no boundary was judged", after_cut[kind].name));
    if (after_cut[kind].worst_lost > worst_cut) worst_cut = after_cut[kind].worst_lost;
  end
  $display("METRIC long_after_cut_lost_max %0d", worst);
  $display("METRIC long_after_cut_over_limit %0d", over_limit);
  $display("METRIC long_after_cut_gap_beat0_max %0d", after_cut[0].worst_lost);
  $display("METRIC long_after_cut_gap_early_max %0d", after_cut[1].worst_lost);
  note($sformatf("at most %0d cycles lost between back-to-back complete frames of 16 columns or more behind a frame cut short, limit %0d",
                 worst, MaxBoundaryLoss));
  if (over_limit != 0)
    foreach (between[group])
    if (between[group].worst_lost > MaxBoundaryLoss)
      fail($sformatf("%s: %0d cycles lost at worst, limit %0d, at %s", between[group].name,
                     between[group].worst_lost, MaxBoundaryLoss, between[group].worst_text));
  note($sformatf("at most %0d cycles with s_axis_tready low between a frame cut short and the next frame of 16 columns or more",
                 worst_cut));
`ifndef NYL_NETLIST
  $display("METRIC long_after_cut_record_push_max %0d", worst_push);
  note($sformatf("records pushed at most %0d cycles after TLAST, limit %0d for a visible record",
                 worst_push, MaxRecordLatency));
  if (worst_push > MaxRecordLatency)
    fail($sformatf("record pushed %0d cycles after TLAST, limit %0d", worst_push,
                   MaxRecordLatency));
`endif
endtask
