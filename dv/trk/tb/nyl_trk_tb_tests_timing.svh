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
// Back-to-back frames of mixed plane counts
// =============================================================================

// Plane counts of a de Bruijn sequence of order 3 over 1 to 3, with its first
// two entries repeated at the end, so that every ordered triple, and so every
// pair, follows back to back exactly once
localparam int MixOrderPlanes[29] = '{1, 1, 1, 2, 1, 1, 3, 1, 2, 2, 1, 2, 3, 1, 3, 2, 1, 3, 3, 2,
                                      2, 2, 3, 2, 3, 3, 3, 1, 1};

// A boundary is judged only when the job after it was submitted at least
// this many cycles before the TLAST beat ahead of it, so that the job is
// offered when that frame ends
localparam int MixSubmitLead = 8;

class nyl_trk_mix_result;
  string name;
  int boundaries;
  int lost_boundaries;
  int worst_lost;
  string worst_text;
  int min_lead;
  int worst_push;

  function new(string group_name);
    name = group_name;
    min_lead = -1;
    worst_lost = 0;
    worst_push = 0;
  endfunction
endclass

// Jobs and frames of one stream, in stream order, with the cycle in which
// each frame was handed to the source
class nyl_trk_mix_stream;
  nyl_trk_tb_job items[$];
  nyl_trk_frame frames[$];
  longint unsigned queued[$];
endclass

// One job per entry, all submitted and sent with the frames back to back.
// Every job shares the level fields of the first, so only JOB_CFG is written
// between submits. Unpopped jobs are kept to 8, so that records and
// outstanding jobs together never fill the completion queue.
task automatic mix_send(nyl_trk_env env, string label, int planes[$], int cols[$], int ctxs[$],
                        nyl_trk_mix_stream stream);
  nyl_trk_job_t fields;
  int next;

  fields = env.random_job(ctxs[0], TrkMaxPlanes, cols[0]);
  fields.min_err = 8'($urandom_range(1, 4));
  if (env.word_known[ctxs[0]])
    fields.read_offset = nyl_trk_round_offset(env.model.words[ctxs[0]].offset);

  // Submit ahead and drain
  next = 0;
  while (next < planes.size() || env.jobs.size() != 0) begin
    if (next < planes.size() && env.jobs.size() < TrkJobDepth) begin
      nyl_trk_job_t job;
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      nyl_trk_frame frame;
      real drift;
      job = fields;
      job.ctx = 8'(ctxs[next]);
      job.planes = 2'(planes[next]);
      job.cols = 8'(cols[next]);
      job.update = $urandom_range(9) != 0;
      drift = env.random.uniform() * 6.0 - 3.0;
      env.draw_page(job, real'(int'(job.read_offset)) + drift, 2.0 + env.random.uniform(),
                    1.5e-2, beats);
      env.fw.get();
      if (next == 0) env.stage(job);
      else env.stage_cfg(job);
      env.submit_staged(job, env.new_tag(), item);
      env.fw.put();
      if (item == null) begin
        fail($sformatf("%s: job %0d refused", label, next));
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

  // Every frame taken at one beat a cycle
  foreach (stream.frames[index])
  if (stream.frames[index].last_cycle - stream.frames[index].first_cycle + 1 !=
      stream.frames[index].beats.size())
    fail($sformatf("%s: frame %0d of tag %0d took %0d cycles for %0d beats", label, index,
                   stream.items[index].job.tag,
                   stream.frames[index].last_cycle - stream.frames[index].first_cycle + 1,
                   stream.frames[index].beats.size()));
endtask

// Cycles lost between frames index - 1 and index, or -1 when the job of the
// second frame was submitted too late for the boundary to be judged
function automatic int mix_lost(string label, nyl_trk_mix_stream stream, int index,
                                nyl_trk_mix_result result);
  int lead;
  lead = int'(stream.frames[index-1].last_cycle) - int'(stream.items[index].submit_cycle);
  if (stream.queued[index] >= stream.frames[index-1].last_cycle || lead < MixSubmitLead) begin
    fail($sformatf("%s: tag %0d was submitted in cycle %0d and queued in cycle %0d, too late for the TLAST before it in cycle %0d, so its boundary cannot be judged",
                   label, stream.items[index].job.tag, stream.items[index].submit_cycle,
                   stream.queued[index], stream.frames[index-1].last_cycle));
    return -1;
  end
  if (result.min_lead < 0 || lead < result.min_lead) result.min_lead = lead;
  return int'(stream.frames[index].first_cycle - stream.frames[index-1].last_cycle) - 1;
endfunction

function automatic string mix_boundary_text(string label, nyl_trk_mix_stream stream, int index,
                                            int lost);
  nyl_trk_tb_job first;
  nyl_trk_tb_job second;
  string text;
  first = stream.items[index-1];
  second = stream.items[index];
  text = $sformatf("%s frames %0d and %0d: TLAST of tag %0d (ctx %0d, %0d planes, %0d columns) in cycle %0d, first beat of tag %0d (ctx %0d, %0d planes, %0d columns) in cycle %0d, %0d cycles with s_axis_tready low",
                   label, index - 1, index, first.job.tag, first.job.ctx, first.job.planes,
                   first.job.cols, stream.frames[index-1].last_cycle, second.job.tag,
                   second.job.ctx, second.job.planes, second.job.cols,
                   stream.frames[index].first_cycle, lost);
  if (index >= 2)
    text = {text, $sformatf(", behind a frame of %0d planes and %0d columns",
                            stream.items[index-2].job.planes, stream.items[index-2].job.cols)};
  return text;
endfunction

// Record push from the TLAST beat, taken at the estimator's hand-over
function automatic void mix_push(nyl_trk_mix_stream stream, nyl_trk_mix_result result);
`ifndef NYL_NETLIST
  foreach (stream.items[index]) begin
    int push;
    push = int'(stream.items[index].push_cycle) - int'(stream.frames[index].last_cycle);
    if (push > result.worst_push) result.worst_push = push;
  end
`endif
endfunction

// A stream with no cycle lost at any boundary
task automatic mix_run(nyl_trk_env env, string label, int planes[$], int cols[$], int ctxs[$],
                       nyl_trk_mix_result result);
  nyl_trk_mix_stream stream;
  stream = new();
  mix_send(env, label, planes, cols, ctxs, stream);

  // Cycles lost at each boundary
  for (int index = 1; index < stream.frames.size(); index++) begin
    int lost;
    string text;
    lost = mix_lost(label, stream, index, result);
    if (lost < 0) continue;
    result.boundaries++;
    if (lost == 0) continue;
    text = mix_boundary_text(label, stream, index, lost);
    note({"lost: ", text});
    result.lost_boundaries++;
    if (lost > result.worst_lost) begin
      result.worst_lost = lost;
      result.worst_text = text;
    end
  end

  mix_push(stream, result);
endtask

task automatic mix_report(nyl_trk_mix_result result);
  note($sformatf("%s: %0d boundaries, %0d with cycles lost, worst %0d, submits at least %0d cycles ahead, records pushed at most %0d cycles after TLAST",
                 result.name, result.boundaries, result.lost_boundaries, result.worst_lost,
                 result.min_lead, result.worst_push));
  if (result.lost_boundaries != 0)
    fail($sformatf("%s: cycles lost at %0d of %0d boundaries, worst %0d cycles at %s", result.name,
                   result.lost_boundaries, result.boundaries, result.worst_lost,
                   result.worst_text));
endtask

// Frames of 16 columns or more sent back to back lose no cycle, whatever the
// plane counts of the frames before them
task automatic test_throughput_mix(nyl_trk_env env);
  nyl_trk_mix_result results[$];
  nyl_trk_mix_result result;
  int planes[$];
  int cols[$];
  int ctxs[$];
  bit seen[27];
  int worst;
  int worst_push;
  int lost_boundaries;

  init_contexts(env, 0, 3);
  lookups_on(30, 0, 3);
  env.source.gap_percent = 0;
  env.apb.idle_max = 0;

  // Four frames on one context with one, three, one and one planes
  result = new("one context, 1 3 1 1");
  planes = {1, 3, 1, 1};
  cols = {16, 16, 16, 16};
  ctxs = {1, 1, 1, 1};
  mix_run(env, "1 3 1 1", planes, cols, ctxs, result);
  results.push_back(result);

  // Every ordered pair and triple, each from an idle engine
  result = new("pairs and triples from idle");
  for (int length = 2; length <= 3; length++) begin
    for (int code = 0; code < ((length == 2) ? 9 : 27); code++) begin
      string label;
      planes.delete();
      cols.delete();
      ctxs.delete();
      label = "";
      for (int place = length - 1; place >= 0; place--) begin
        int count;
        count = 1 + (code / ((place == 2) ? 9 : (place == 1) ? 3 : 1)) % 3;
        planes.push_back(count);
        cols.push_back(16);
        ctxs.push_back($urandom_range(0, 3));
        label = {label, (label.len() != 0) ? " " : "", $sformatf("%0d", count)};
      end
      mix_run(env, label, planes, cols, ctxs, result);
    end
  end
  results.push_back(result);

  // Every triple in one stream, at 16 columns, then at 17 to 40
  for (int wide = 0; wide < 2; wide++) begin
    result = new(wide ? "triples in one stream, 17 to 40 columns" :
                        "triples in one stream, 16 columns");
    planes.delete();
    cols.delete();
    ctxs.delete();
    foreach (MixOrderPlanes[index]) begin
      planes.push_back(MixOrderPlanes[index]);
      cols.push_back(wide ? $urandom_range(17, 40) : 16);
      ctxs.push_back($urandom_range(0, 3));
    end
    foreach (seen[index]) seen[index] = 1'b0;
    for (int index = 2; index < planes.size(); index++)
      seen[9 * (planes[index-2] - 1) + 3 * (planes[index-1] - 1) + planes[index] - 1] = 1'b1;
    foreach (seen[index])
    if (!seen[index]) fail($sformatf("plane triple %0d of the stream order is missing", index));
    mix_run(env, wide ? "stream 17-40" : "stream 16", planes, cols, ctxs, result);
    results.push_back(result);
  end

  // Random plane counts, half of the frames of 16 columns
  result = new("random stream");
  planes.delete();
  cols.delete();
  ctxs.delete();
  for (int index = 0; index < env.count(200); index++) begin
    planes.push_back($urandom_range(1, TrkMaxPlanes));
    cols.push_back(($urandom_range(1) == 0) ? 16 : $urandom_range(17, 40));
    ctxs.push_back($urandom_range(0, 3));
  end
  mix_run(env, "random", planes, cols, ctxs, result);
  results.push_back(result);

  // Summary
  worst = 0;
  worst_push = 0;
  lost_boundaries = 0;
  foreach (results[index]) begin
    mix_report(results[index]);
    if (results[index].worst_lost > worst) worst = results[index].worst_lost;
    if (results[index].worst_push > worst_push) worst_push = results[index].worst_push;
    lost_boundaries += results[index].lost_boundaries;
  end
  env.apb.idle_max = 2;
  $display("METRIC mix_boundary_lost_max %0d", worst);
  $display("METRIC mix_boundaries_lost %0d", lost_boundaries);
  note($sformatf("at most %0d cycles lost between back-to-back frames of mixed plane counts, none allowed, target at most %0d",
                 worst, MaxBoundaryLoss));
`ifndef NYL_NETLIST
  $display("METRIC mix_record_push_max %0d", worst_push);
  note($sformatf("records pushed at most %0d cycles after TLAST, limit %0d for a visible record",
                 worst_push, MaxRecordLatency));
  if (worst_push > MaxRecordLatency)
    fail($sformatf("record pushed %0d cycles after TLAST, limit %0d", worst_push,
                   MaxRecordLatency));
`endif
endtask

// =============================================================================
// Long frames after short frames
// =============================================================================

localparam int LongFrameCols    = 16;
localparam int LongFrameMaxCols = 40;
localparam int HandoffLoss      = 1;
localparam int RunStartLoss     = 0;
localparam int ShortRunLoss     = 0;
localparam int ShortRunFrames   = 3;
localparam int ShortLeadFrames  = 4;

typedef enum int {
  GapBeforeShort,
  GapRunStart,
  GapRunEarly,
  GapRunLate
} short_gap_e;

localparam string ShortGapNames[4] = '{
    "before a short frame",
    "before the first long frame of a run",
    "after long frames 1 to 3 of a run",
    "after later long frames of a run or in a run from idle"
};

// A short frame is taken once the page ahead of it is the last one left for
// the estimator, so it waits for the jobs still ahead of that page: one after
// a short frame and two after a long one, each at most the estimator's cycles
// for its plane count. A page reaches an idle estimator 3 cycles after its
// TLAST beat, so a short frame can wait one cycle more. A long frame is taken
// while up to two pages wait, so a run of them loses no cycle, whatever
// frames come before it.
function automatic int short_gap_limit(nyl_trk_mix_stream stream, int index,
                                       output short_gap_e kind);
  int limit;
  int ahead;
  int run;
  if (stream.items[index].job.cols < LongFrameCols) begin
    kind = GapBeforeShort;
    ahead = (stream.items[index-1].job.cols >= LongFrameCols) ? 2 : 1;
    limit = HandoffLoss;
    for (int back = 2; back <= ahead + 1 && index - back >= 0; back++)
      limit += EstCycles[stream.items[index-back].job.planes];
    return limit;
  end

  // Long frames of the run up to the TLAST
  run = 0;
  while (index - 1 - run >= 0 && stream.items[index-1-run].job.cols >= LongFrameCols) run++;
  if (run == 0) begin
    kind = GapRunStart;
    return RunStartLoss;
  end
  if (run <= ShortRunFrames && index - 1 - run >= 0) begin
    kind = GapRunEarly;
    return ShortRunLoss;
  end
  kind = GapRunLate;
  return 0;
endfunction

// Push cycles of the records ahead of a gap, which show when the estimator
// took each page
function automatic string short_push_text(nyl_trk_mix_stream stream, int index);
  string text;
  text = "";
`ifndef NYL_NETLIST
  for (int back = ShortRunFrames; back >= 1; back--) begin
    if (index - back < 0) continue;
    if (text.len() == 0) text = ", records of the frames before pushed in cycles";
    text = {text, $sformatf(" %0d", stream.items[index-back].push_cycle)};
  end
`endif
  return text;
endfunction

task automatic short_judge(string label, nyl_trk_mix_stream stream,
                           nyl_trk_mix_result classes[4], nyl_trk_mix_result records);
  for (int index = 1; index < stream.frames.size(); index++) begin
    short_gap_e kind;
    int limit;
    int lost;
    nyl_trk_mix_result result;
    limit = short_gap_limit(stream, index, kind);
    result = classes[kind];
    lost = mix_lost(label, stream, index, result);
    if (lost < 0) continue;
    result.boundaries++;
    if (lost != 0) result.lost_boundaries++;
    if (lost > result.worst_lost) begin
      result.worst_lost = lost;
      result.worst_text = $sformatf("%s, limit %0d", mix_boundary_text(label, stream, index,
                                                                       lost), limit);
    end
    if (lost > limit)
      fail($sformatf("%s, above the limit of %0d %s%s",
                     mix_boundary_text(label, stream, index, lost), limit, ShortGapNames[kind],
                     short_push_text(stream, index)));
  end
  mix_push(stream, records);
endtask

// Long frames from an idle engine ahead of the first short run, so that the
// firmware is several jobs ahead when the short frames start
function automatic void short_lead_in(ref int planes[$], ref int cols[$]);
  for (int place = 0; place < ShortLeadFrames; place++) begin
    planes.push_back($urandom_range(1, TrkMaxPlanes));
    cols.push_back($urandom_range(LongFrameCols, LongFrameMaxCols));
  end
endfunction

// Runs of frames of 1 to 15 columns followed back to back by runs of 16 to
// 40 columns, against the allowances of the interface specification
task automatic test_throughput_short(nyl_trk_env env);
  nyl_trk_mix_result classes[4];
  nyl_trk_mix_result records;
  nyl_trk_mix_stream stream;
  int planes[$];
  int cols[$];
  int ctxs[$];

  init_contexts(env, 0, 3);
  lookups_on(30, 0, 3);
  env.source.gap_percent = 0;
  env.apb.idle_max = 0;
  foreach (classes[kind]) classes[kind] = new(ShortGapNames[kind]);
  records = new("records");

  // The estimator holds one short page and the other waits as the run
  // starts, for every pair of plane counts, then three one-plane frames of
  // 16 columns, the shortest long frames
  short_lead_in(planes, cols);
  for (int code = 0; code < TrkMaxPlanes * TrkMaxPlanes; code++) begin
    planes.push_back($urandom_range(1, TrkMaxPlanes));
    cols.push_back($urandom_range(1, 3));
    planes.push_back(1 + code / TrkMaxPlanes);
    cols.push_back(1);
    planes.push_back(1 + code % TrkMaxPlanes);
    cols.push_back(1);
    for (int place = 0; place < 2 * ShortRunFrames; place++) begin
      bit first;
      first = place < ShortRunFrames;
      planes.push_back(first ? 1 : $urandom_range(1, TrkMaxPlanes));
      cols.push_back(first ? LongFrameCols : $urandom_range(LongFrameCols, LongFrameMaxCols));
    end
  end
  foreach (planes[index]) ctxs.push_back($urandom_range(0, 3));
  stream = new();
  mix_send(env, "pairs", planes, cols, ctxs, stream);
  short_judge("pairs", stream, classes, records);

  // Random runs
  planes.delete();
  cols.delete();
  ctxs.delete();
  short_lead_in(planes, cols);
  for (int run = 0; run < env.count(60); run++) begin
    int shorts;
    int longs;
    bit tight;
    shorts = $urandom_range(1, 5);
    longs = $urandom_range(4, 8);
    tight = $urandom_range(2) == 0;
    for (int place = 0; place < shorts; place++) begin
      planes.push_back($urandom_range(1, TrkMaxPlanes));
      cols.push_back(($urandom_range(1) == 0) ? $urandom_range(1, 3) :
                                                $urandom_range(1, LongFrameCols - 1));
    end
    for (int place = 0; place < longs; place++) begin
      if (tight && place < ShortRunFrames) begin
        planes.push_back(1);
        cols.push_back(LongFrameCols);
      end else begin
        planes.push_back($urandom_range(1, TrkMaxPlanes));
        cols.push_back(($urandom_range(1) == 0) ? LongFrameCols :
                                                  $urandom_range(LongFrameCols + 1,
                                                                 LongFrameMaxCols));
      end
    end
  end
  foreach (planes[index]) ctxs.push_back($urandom_range(0, 3));
  stream = new();
  mix_send(env, "random", planes, cols, ctxs, stream);
  short_judge("random", stream, classes, records);

  // Summary
  env.apb.idle_max = 2;
  foreach (classes[kind]) begin
    note($sformatf("%s: %0d boundaries, %0d with cycles lost, worst %0d, submits at least %0d cycles ahead",
                   classes[kind].name, classes[kind].boundaries, classes[kind].lost_boundaries,
                   classes[kind].worst_lost, classes[kind].min_lead));
    if (classes[kind].worst_text.len() != 0) note({"  worst: ", classes[kind].worst_text});
    if (classes[kind].boundaries == 0)
      fail($sformatf("no boundary %s was judged", classes[kind].name));
  end
  $display("METRIC short_gap_before_short_max %0d", classes[GapBeforeShort].worst_lost);
  $display("METRIC short_gap_run_start_max %0d", classes[GapRunStart].worst_lost);
  $display("METRIC short_gap_run_early_max %0d", classes[GapRunEarly].worst_lost);
  $display("METRIC short_gap_run_late_max %0d", classes[GapRunLate].worst_lost);
`ifndef NYL_NETLIST
  $display("METRIC short_record_push_max %0d", records.worst_push);
  note($sformatf("records pushed at most %0d cycles after TLAST, limit %0d for a visible record",
                 records.worst_push, MaxRecordLatency));
  if (records.worst_push > MaxRecordLatency)
    fail($sformatf("record pushed %0d cycles after TLAST, limit %0d", records.worst_push,
                   MaxRecordLatency));
`endif
endtask

// =============================================================================
// Long frames right after short frames
// =============================================================================

localparam int ShortFrameMaxCols = 4;
localparam int LongRunMinFrames  = 6;
localparam int LongRunMaxFrames  = 9;

// The source holds the frames until the first eight jobs, or all of a
// shorter stream, are submitted, so that the stream starts from an idle
// engine with every job of the first frames offered
task automatic long_send(nyl_trk_env env, string label, int planes[$], int cols[$],
                         int ctxs[$], nyl_trk_mix_stream stream);
  int ahead;
  ahead = (planes.size() < TrkJobDepth) ? planes.size() : TrkJobDepth;
  env.source.hold = 1'b1;
  fork
    begin
      while (stream.items.size() < ahead) @(posedge env.ctrl.clk);
      env.source.hold = 1'b0;
    end
  join_none
  mix_send(env, label, planes, cols, ctxs, stream);
  env.source.hold = 1'b0;
endtask

// Idle cycles between consecutive frames of 16 columns or more
task automatic long_judge(string label, nyl_trk_mix_stream stream, nyl_trk_mix_result result);
  for (int index = 1; index < stream.frames.size(); index++) begin
    int lost;
    string text;
    if (stream.items[index-1].job.cols < LongFrameCols ||
        stream.items[index].job.cols < LongFrameCols)
      continue;
    lost = mix_lost(label, stream, index, result);
    if (lost < 0) continue;
    result.boundaries++;
    if (lost == 0) continue;
    text = mix_boundary_text(label, stream, index, lost);
    result.lost_boundaries++;
    if (lost > result.worst_lost) begin
      result.worst_lost = lost;
      result.worst_text = text;
    end
    if (lost > MaxBoundaryLoss)
      fail($sformatf("%s, above the limit of %0d%s", text, MaxBoundaryLoss,
                     short_push_text(stream, index)));
  end
  mix_push(stream, result);
endtask

task automatic long_run(nyl_trk_env env, string label, int planes[$], int cols[$], int ctxs[$],
                        nyl_trk_mix_result result);
  nyl_trk_mix_stream stream;
  stream = new();
  long_send(env, label, planes, cols, ctxs, stream);
  long_judge(label, stream, result);
endtask

// Short frames of the given plane count, or of random ones for 0, then a
// run of long frames of mixed plane counts
function automatic void long_append(int shorts, int short_planes, ref int planes[$],
                                    ref int cols[$], ref int ctxs[$]);
  int longs;
  for (int place = 0; place < shorts; place++) begin
    planes.push_back((short_planes == 0) ? $urandom_range(1, TrkMaxPlanes) : short_planes);
    cols.push_back($urandom_range(1, ShortFrameMaxCols));
    ctxs.push_back($urandom_range(0, 3));
  end
  longs = $urandom_range(LongRunMinFrames, LongRunMaxFrames);
  for (int place = 0; place < longs; place++) begin
    planes.push_back($urandom_range(1, TrkMaxPlanes));
    cols.push_back(($urandom_range(1) == 0) ? LongFrameCols :
                                              $urandom_range(LongFrameCols + 1, LongFrameMaxCols));
    ctxs.push_back($urandom_range(0, 3));
  end
endfunction

// Frames of 16 columns or more sent back to back right after one to three
// frames of 1 to 4 columns lose at most two cycles at each boundary
task automatic test_long_after_short(nyl_trk_env env);
  nyl_trk_mix_result results[4];
  int planes[$];
  int cols[$];
  int ctxs[$];
  int worst;
  int worst_push;

  init_contexts(env, 0, 3);
  lookups_on(30, 0, 3);
  env.source.gap_percent = 0;
  env.apb.idle_max = 0;
  results[0] = new("two three-plane frames of 1 column, six one-plane frames of 16 columns");
  results[1] = new("short frames of each count and plane count from idle");
  results[2] = new("three-plane short frames, one-plane frames of 16 columns from idle");
  results[3] = new("random runs in one stream");

  // Eight jobs on context 1, all submitted before the frames
  planes = {3, 3, 1, 1, 1, 1, 1, 1};
  cols = {1, 1, 16, 16, 16, 16, 16, 16};
  ctxs = {1, 1, 1, 1, 1, 1, 1, 1};
  long_run(env, "3 3 1 1 1 1 1 1", planes, cols, ctxs, results[0]);

  // One to three short frames of every plane count
  for (int shorts = 1; shorts <= 3; shorts++) begin
    for (int short_planes = 0; short_planes <= TrkMaxPlanes; short_planes++) begin
      string label;
      planes.delete();
      cols.delete();
      ctxs.delete();
      long_append(shorts, short_planes, planes, cols, ctxs);
      label = $sformatf("%0d short of %s planes", shorts,
                        (short_planes == 0) ? "mixed" : $sformatf("%0d", short_planes));
      long_run(env, label, planes, cols, ctxs, results[1]);
    end
  end

  // One-plane frames of 16 columns right after three-plane frames of 1 to 4
  // columns, then mixed long frames
  for (int shorts = 1; shorts <= 3; shorts++) begin
    for (int short_cols = 1; short_cols <= ShortFrameMaxCols; short_cols++) begin
      planes.delete();
      cols.delete();
      ctxs.delete();
      for (int place = 0; place < shorts; place++) begin
        planes.push_back(3);
        cols.push_back(short_cols);
        ctxs.push_back($urandom_range(0, 3));
      end
      for (int place = 0; place < LongRunMinFrames; place++) begin
        planes.push_back(1);
        cols.push_back(LongFrameCols);
        ctxs.push_back($urandom_range(0, 3));
      end
      long_append(0, 0, planes, cols, ctxs);
      long_run(env, $sformatf("%0d three-plane of %0d columns", shorts, short_cols), planes,
               cols, ctxs, results[2]);
    end
  end

  // Short runs behind long runs, with the estimator busy as they start
  planes.delete();
  cols.delete();
  ctxs.delete();
  for (int run = 0; run < env.count(24); run++)
    long_append($urandom_range(1, 3), $urandom_range(0, TrkMaxPlanes), planes, cols, ctxs);
  long_run(env, "random", planes, cols, ctxs, results[3]);

  // Summary
  env.apb.idle_max = 2;
  worst = 0;
  worst_push = 0;
  foreach (results[group]) begin
    note($sformatf("%s: %0d boundaries between long frames, %0d with cycles lost, worst %0d, submits at least %0d cycles ahead, records pushed at most %0d cycles after TLAST",
                   results[group].name, results[group].boundaries,
                   results[group].lost_boundaries, results[group].worst_lost,
                   results[group].min_lead, results[group].worst_push));
    if (results[group].worst_text.len() != 0) note({"  worst: ", results[group].worst_text});
    if (results[group].boundaries == 0)
      fail($sformatf("%s: no boundary between long frames was judged", results[group].name));
    if (results[group].worst_lost > worst) worst = results[group].worst_lost;
    if (results[group].worst_push > worst_push) worst_push = results[group].worst_push;
  end
  $display("METRIC long_after_short_lost_max %0d", worst);
  note($sformatf("at most %0d cycles lost between back-to-back frames of 16 columns or more after short frames, limit %0d",
                 worst, MaxBoundaryLoss));
`ifndef NYL_NETLIST
  $display("METRIC long_after_short_record_push_max %0d", worst_push);
  note($sformatf("records pushed at most %0d cycles after TLAST, limit %0d for a visible record",
                 worst_push, MaxRecordLatency));
  if (worst_push > MaxRecordLatency)
    fail($sformatf("record pushed %0d cycles after TLAST, limit %0d", worst_push,
                   MaxRecordLatency));
`endif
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
