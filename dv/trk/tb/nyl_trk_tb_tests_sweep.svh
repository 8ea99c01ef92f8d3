// =============================================================================
// nyl_trk_tb_tests_sweep.svh
// Abort and context write sweeps of the tracking engine
// =============================================================================

// =============================================================================
// Abort in every cycle of a job
// =============================================================================

// Seven records wait, so the job under test takes the last entry and the jobs
// behind it cannot start. Variant 0 sends only the job's frame and sweeps from
// before its TLAST, variant 1 sends the next job's frame too and sweeps from
// that frame's TLAST, so the next job's page waits in the abort cycle.
task automatic abort_case(nyl_trk_env env, int variant, bit update, int offset,
                          output bit late, input int planes = 3, input bit check_all = 1'b1);
  nyl_trk_tb_job job;
  nyl_trk_tb_job next;
  nyl_trk_tb_job last;
  nyl_trk_beat_t job_beats[$];
  nyl_trk_beat_t next_beats[$];
  nyl_trk_beat_t last_beats[$];
  nyl_trk_frame frame;
  nyl_trk_frame next_frame;
  longint unsigned reference;
  real drift;

  fill_completions(env, 15, TrkCplDepth - 1);
  drift = (1.5 + 4.0 * env.random.uniform()) * (($urandom_range(1) == 0) ? 1.0 : -1.0);
  drifted_job(env, 1, planes, 12, drift, update, job, job_beats);
  drifted_job(env, 2, 3, 2, 2.0, 1'b1, next, next_beats);
  drifted_job(env, 3, 1, 1, 2.0, 1'b1, last, last_beats);

  frame = env.frame_for(job, job_beats);
  frame.no_gaps = 1'b1;
  env.source.push(frame);
  if (variant == 1) begin
    next_frame = env.frame_for(next, next_beats);
    next_frame.no_gaps = 1'b1;
    env.source.push(next_frame);
    frame = next_frame;
  end

  // The frame is counted at one beat a cycle, so its TLAST cycle is known
  while (frame.accepted == 0) @(posedge env.ctrl.clk);
  reference = frame.first_cycle + frame.beats.size() - 1;
  env.abort(longint'(reference) + longint'(offset));
  late = 1'b0;
  foreach (push_log[index])
  if (push_log[index].tag == job.job.tag && push_log[index].cycle >= job.submit_cycle &&
      push_log[index].cycle < env.apb.access_cycle)
    late = 1'b1;
  env.drain();
  if (frame.done && frame.last_cycle != reference)
    fail($sformatf("frame of tag %0d ended in cycle %0d, expected %0d with no gap", frame.tid,
                   frame.last_cycle, reference));
  if (check_all) env.check_all_contexts();
  else for (int ctx = 1; ctx <= 3; ctx++) env.check_context(ctx);
endtask

task automatic test_abort_sweep(nyl_trk_env env);
  init_contexts(env, 1, 3);
  init_contexts(env, 15, 15);
  env.source.gap_percent = 0;
  for (int variant = 0; variant < 2; variant++) begin
    for (int kind = 0; kind < 2; kind++) begin
      int late_runs;
      int offset;
      late_runs = 0;
      for (offset = (variant == 0) ? -6 : 0; offset < env.count(150) && late_runs < 3; offset++)
      begin
        bit late;
        abort_case(env, variant, kind == 0, offset, late);
        late_runs = late ? late_runs + 1 : 0;
      end
      note($sformatf("abort sweep variant %0d update %0b: offsets up to %0d", variant, kind == 0,
                     offset - 1));
      if (late_runs < 3) fail("abort sweep ended before the job's record came ahead of the abort");
    end
  end
  env.check_errors();
endtask

// =============================================================================
// Abort of a frame with no job behind it
// =============================================================================

// The frame's first beat is placed relative to the abort cycle, from the
// abort cycle itself back to the frame's last beat
task automatic test_abort_frame(nyl_trk_env env);
  init_contexts(env, 0, 3);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(18); round++) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_frame frame;
    longint unsigned abort_cycle;
    longint unsigned low_before;
    int shift;
    int planes;

    planes = 1 + round % 3;
    drifted_job(env, round % 4, planes, $urandom_range(4, 40), 2.0, 1'b1, item, beats);
    while (env.source.vif.tready !== 1'b1) @(posedge env.ctrl.clk);
    case (round / 3 % 6)
      0: shift = 0;
      1: shift = 1;
      2: shift = 2;
      3: shift = 3;
      4: shift = beats.size() / 2;
      default: shift = beats.size() - 1;
    endcase
    abort_cycle = cycle + 10 + shift;
    frame = env.frame_for(item, beats);
    frame.no_gaps = 1'b1;
    frame.start_at = abort_cycle - shift;
    env.source.push(frame);
    low_before = tready_low_cycles;
    env.abort(abort_cycle);
    if (env.apb.access_cycle != abort_cycle) fail("abort not placed in its cycle");
    while (!frame.done) @(posedge env.ctrl.clk);
    if (frame.first_cycle != abort_cycle - shift)
      fail($sformatf("first beat in cycle %0d, expected %0d", frame.first_cycle,
                     abort_cycle - shift));
    if (tready_low_cycles != low_before || frame.last_cycle != frame.first_cycle +
        beats.size() - 1)
      fail($sformatf("s_axis_tready low during an aborted frame (first beat %0d, abort %0d)",
                     frame.first_cycle, abort_cycle));
    env.drain();

    // The next job's frame is matched as usual
    env.random_traffic_job(round % 4, planes, $urandom_range(1, 8));
    env.drain();
  end
  env.check_errors();
endtask

// =============================================================================
// Context writes around the estimator
// =============================================================================

// The write's command cycle is swept over the job's read, update and push.
// Kind 0 updates, kind 1 has update clear, kind 2 starts from a context that
// was never written and kind 3 from a word with a flipped bit. Seven records
// wait, so the job takes the last entry and the job behind it on the same
// context waits until they are popped.
task automatic write_case(nyl_trk_env env, int kind, int ctx, int offset, output bit late);
  nyl_trk_tb_job job;
  nyl_trk_tb_job next;
  nyl_trk_beat_t job_beats[$];
  nyl_trk_beat_t next_beats[$];
  nyl_trk_frame frame;
  nyl_trk_ctx_t word;
  nyl_trk_cpl_t got;
  nyl_trk_cpl_t held;
  nyl_trk_cpl_t first;
  nyl_trk_ctx_t held_word;
  nyl_trk_ctx_t first_word;
  nyl_trk_ctx_rsp_t response;
  bit held_write;
  bit first_write;
  bit refused;
  bit written_first;
  longint unsigned command_cycle;
  longint unsigned push_cycle;
  longint unsigned land_cycle;
  longint unsigned reference;

  if (kind == 3) env.corrupt(ctx, $urandom_range(0, TrkCtxWordW));
  fill_completions(env, 15, TrkCplDepth - 1);
  drifted_job(env, ctx, $urandom_range(1, 3), 8, 2.0 + 3.0 * env.random.uniform(), kind != 1,
              job, job_beats);
  drifted_job(env, ctx, 1, 2, 1.0, 1'b1, next, next_beats);
  word = env.random_context();
  env.fw.get();
  env.reg_write(TrkRegCtxWdata0, 32'(word[TrkCtxLowW-1:0]));
  env.reg_write(TrkRegCtxWdata1, 32'(word[TrkCtxWordW-1:TrkCtxLowW]));
  env.fw.put();

  frame = env.frame_for(job, job_beats);
  frame.no_gaps = 1'b1;
  env.source.push(frame);
  env.send(next, next_beats);
  while (frame.accepted == 0) @(posedge env.ctrl.clk);
  reference = frame.first_cycle + frame.beats.size() - 1;

  // Write command, then a second command that may find the first in progress
  env.fw.get();
  env.apb.write(TrkRegCtxCmd, {23'h0, 1'b1, 8'(ctx)}, refused, 4'hF,
                longint'(reference) + longint'(offset));
  command_cycle = env.apb.access_cycle;
  if (refused) fail("context write refused with no command in progress");
  env.ctx_command(ctx, 1'b0, '0, 2, 0, refused);
  env.ctx_wait(1'b0, ctx);
  env.fw.put();

  // Fillers, then the job's record decides the order
  repeat (TrkCplDepth - 1) env.pop_record_any();
  env.peek_record(got);
  response = env.model.context_read(ctx);
  env.model.estimator.run(job.page, response, held, held_word, held_write);
  response.word = word;
  response.valid = 1'b1;
  response.perr = 1'b0;
  env.model.estimator.run(job.page, response, first, first_word, first_write);

  push_cycle = 0;
  foreach (push_log[index])
  if (push_log[index].tag == job.job.tag && push_log[index].cycle >= job.submit_cycle &&
      push_cycle == 0)
    push_cycle = push_log[index].cycle;
  land_cycle = 0;
  foreach (table_write_log[index])
  if (table_write_log[index].ctx == ctx && table_write_log[index].word == word &&
      table_write_log[index].cycle >= command_cycle && land_cycle == 0)
    land_cycle = table_write_log[index].cycle;
  late = command_cycle > push_cycle;

  // A write that lands before the push landed before the read, because a
  // held context takes no APB write. The record must follow that order, which
  // also decides when both orders give the same record.
  written_first = land_cycle != 0 && land_cycle < push_cycle;
  if (land_cycle == 0) fail($sformatf("context write to %0d never landed", ctx));
  if (written_first && command_cycle > push_cycle)
    fail($sformatf("tag %0d saw a context write issued after its record was pushed",
                   job.job.tag));
  if (!written_first && command_cycle <= reference)
    fail($sformatf("tag %0d did not see a context write issued in cycle %0d, before its TLAST",
                   job.job.tag, command_cycle));
  if (got !== (written_first ? first : held)) begin
    env.describe("got        ", got);
    env.describe("write first", first);
    env.describe("write held ", held);
    fail($sformatf("tag %0d record does not follow its write, command in cycle %0d, landed in %0d, push in %0d",
                   job.job.tag, command_cycle, land_cycle, push_cycle));
  end
  if (written_first) begin
    env.model.context_write(ctx, word);
    env.word_known[ctx] = 1'b1;
    env.pop_record_any();
  end else begin
    env.pop_record_any();
    env.model.context_write(ctx, word);
    env.word_known[ctx] = 1'b1;
  end
  env.drain();
  env.check_context(ctx);
  env.check_errors();
endtask

task automatic test_write_sweep(nyl_trk_env env);
  int fresh;
  init_contexts(env, 1, 3);
  init_contexts(env, 15, 15);
  env.source.gap_percent = 0;
  lookups_on(100, 1, 3);
  fresh = 64;
  for (int kind = 0; kind < 4; kind++) begin
    int late_runs;
    int offset;
    late_runs = 0;
    for (offset = -6; offset < env.count(120) && late_runs < 3; offset++) begin
      bit late;
      int ctx;
      ctx = 1 + (offset & 1);
      if (kind == 2) begin
        ctx = fresh;
        fresh++;
        lkp_contexts.push_back(ctx);
      end
      write_case(env, kind, ctx, offset, late);
      late_runs = late ? late_runs + 1 : 0;
    end
    note($sformatf("write sweep kind %0d: offsets up to %0d", kind, offset - 1));
    if (late_runs < 3) fail("write sweep ended before the job's record came ahead of the write");
  end
  note($sformatf("%0d context commands refused with CTX_BUSY", ctx_busy_refusals));
  if (ctx_busy_refusals == 0) fail("no context command found another in progress");
endtask

// =============================================================================
// Aborts in random traffic
// =============================================================================

// Bursts of random jobs, each ended by an abort at a random point. No frame is
// left waiting to start at the abort, so every job outstanding then has its
// frame counted, in flight or discarded.
task automatic test_abort_traffic(nyl_trk_env env);
  lookups_on(50, 0, 7);
  init_contexts(env, 0, 7);
  env.source.gap_percent = 10;
  for (int round = 0; round < env.count(40); round++) begin
    int jobs;
    jobs = $urandom_range(1, 10);
    for (int index = 0; index < jobs; index++) begin
      env.random_traffic_job($urandom_range(0, 7), $urandom_range(1, 3), $urandom_range(1, 24), 8);
      if ($urandom_range(2) == 0) env.pop_record_any();
    end
    env.wait_cycles($urandom_range(0, 150));
    while (env.source.frames.size() > 1 ||
           (env.source.frames.size() == 1 && env.source.frames[0].accepted == 0))
      @(posedge env.ctrl.clk);
    env.abort();
    env.drain();
    env.check_all_contexts();
  end
endtask
