// =============================================================================
// nyl_trk_tb_tests_meet.svh
// Requests that meet a completion or a sticky event
// =============================================================================

// =============================================================================
// Submit and pop in the cycles around a push
// =============================================================================

// The oldest job's record is pushed while a submit or a pop is placed at a
// swept offset from its TLAST. Kind 0 submits a new tag with 8 jobs
// outstanding, kind 1 submits the oldest job's tag with 7 outstanding and
// kind 2 pops the record ahead of it. The push cycle decides the outcome.
task automatic meet_case(nyl_trk_env env, int kind, int offset, output bit late);
  nyl_trk_tb_job oldest;
  nyl_trk_tb_job item;
  nyl_trk_beat_t beats[$];
  nyl_trk_frame frame;
  nyl_trk_job_t job;
  nyl_trk_cpl_t unused;
  longint unsigned reference;
  longint unsigned access;
  longint unsigned push_cycle;
  nyl_trk_submit_e result;
  bit slverr;
  bit popped;
  int tag;

  if (kind == 2) fill_completions(env, 15, 1);
  drifted_job(env, 1, 3, 8, 3.0, 1'b1, oldest, beats);
  for (int index = (kind == 2) ? 2 : 1; index < ((kind == 1) ? 7 : 8); index++) begin
    nyl_trk_beat_t unused_beats[$];
    env.submit(env.random_job(2, 1, 2), env.new_tag(), item);
  end
  job = env.random_job(2, 1, 2);
  tag = (kind == 1) ? int'(oldest.job.tag) : env.new_tag();
  env.fw.get();
  env.stage(job);
  env.fw.put();

  frame = env.frame_for(oldest, beats);
  frame.no_gaps = 1'b1;
  env.source.push(frame);
  while (frame.accepted == 0) @(posedge env.ctrl.clk);
  reference = frame.first_cycle + frame.beats.size() - 1;

  if (kind == 2) begin
    env.pop_record(popped, unused, longint'(reference) + longint'(offset));
    access = env.apb.access_cycle;
  end else begin
    env.fw.get();
    env.apb.write(TrkRegSubmit, 32'(tag), slverr, 4'hF, longint'(reference) + longint'(offset));
    access = env.apb.access_cycle;
  end

  // The model retires the oldest job when its push came by the access cycle
  push_cycle = 0;
  while (push_cycle == 0 && cycle < access + 200) begin
    foreach (push_log[index])
    if (push_log[index].tag == oldest.job.tag && push_log[index].cycle >= oldest.submit_cycle)
      push_cycle = push_log[index].cycle;
    if (push_cycle == 0) @(posedge env.ctrl.clk);
  end
  late = push_cycle != 0 && push_cycle < access;
  if (kind != 2) begin
    if (push_cycle != 0 && push_cycle <= access) begin
      while (env.model.records.size() < 1 + ((env.jobs[0] == oldest) ? 0 : 1))
        if (!env.model.complete(unused)) begin
          fail("model cannot retire the oldest job");
          break;
        end
    end
    job.tag = 8'(tag);
    result = env.model.submit(job, 8'(tag));
    if (slverr !== (result != TrkSubmitAccepted))
      fail($sformatf("submit of tag %0d in cycle %0d, push in cycle %0d: pslverr %0b, expected %s",
                     tag, access, push_cycle, slverr, result.name()));
    if (result == TrkSubmitAccepted) begin
      item = new();
      item.job = job;
      item.submit_cycle = access;
      env.jobs.push_back(item);
    end
    env.fw.put();
  end

  // Frames for the rest
  foreach (env.jobs[index]) begin
    if (env.jobs[index].has_frame) continue;
    beats.delete();
    env.random_page(env.jobs[index].job, 2, beats);
    env.send(env.jobs[index], beats);
  end
  env.drain();
  env.check_errors();
endtask

task automatic test_meet_sweep(nyl_trk_env env);
  init_contexts(env, 1, 2);
  init_contexts(env, 15, 15);
  env.source.gap_percent = 0;
  for (int kind = 0; kind < 3; kind++) begin
    int late_runs;
    int offset;
    late_runs = 0;
    for (offset = 2; offset < env.count(120) && late_runs < 3; offset++) begin
      bit late;
      meet_case(env, kind, offset, late);
      late_runs = late ? late_runs + 1 : 0;
    end
    note($sformatf("meet sweep kind %0d: offsets up to %0d", kind, offset - 1));
    if (late_runs < 3) fail("meet sweep ended before the push came ahead of the request");
  end
  sticky_meet(env);
endtask

// =============================================================================
// Sticky bit cleared in the cycle it is set again
// =============================================================================

// A frame with an unknown tag is placed around the access cycle of an
// ERR_STATUS clear. The bit must stay set when its event comes in or after
// the clear's cycle.
task automatic sticky_meet(nyl_trk_env env);
  for (int shift = -4; shift <= 4; shift++) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_beat_t wrong[$];
    nyl_trk_frame frame;
    longint unsigned clear_cycle;
    longint unsigned event_cycle;
    bit [31:0] value;

    // An offered job keeps s_axis_tready high for the wrong frame
    drifted_job(env, 1, 1, 2, 1.0, 1'b1, item, beats);
    env.reg_write(TrkRegErrStatus, 32'h0000_007F);
    while (env.source.vif.tready !== 1'b1) @(posedge env.ctrl.clk);
    clear_cycle = cycle + 12;
    wrong = beats;
    frame = new();
    frame.fill((int'(item.job.tag) + 1) % 256, wrong);
    frame.no_gaps = 1'b1;
    frame.start_at = longint'(clear_cycle) + longint'(shift);
    env.source.push(frame);
    env.reg_write(TrkRegErrStatus, 32'(1 << TrkErrUnknownFrame), 1'b0, 4'hF, clear_cycle);
    while (!frame.done) @(posedge env.ctrl.clk);
    env.wait_cycles(4);
    event_cycle = 0;
    foreach (unknown_cycles[index])
    if (unknown_cycles[index] >= frame.first_cycle && event_cycle == 0)
      event_cycle = unknown_cycles[index];
    env.reg_read(TrkRegErrStatus, value);
    if (event_cycle == 0) fail("no discard seen for a frame with an unknown tag");
    else if (value[TrkErrUnknownFrame] !== (event_cycle >= clear_cycle))
      fail($sformatf("UNKNOWN_FRAME %0b after a clear in cycle %0d and its event in cycle %0d",
                     value[TrkErrUnknownFrame], clear_cycle, event_cycle));
    note($sformatf("UNKNOWN_FRAME event %0d cycles after its clear", longint'(event_cycle) -
                   longint'(clear_cycle)));
    env.model.errors[TrkErrUnknownFrame] = value[TrkErrUnknownFrame];
    env.send(item, beats);
    env.drain();
    env.check_errors();
  end
endtask

// =============================================================================
// Tag submitted again while its records wait
// =============================================================================

// Job of one to three planes on a context, submitted with the given tag and sent
task automatic reuse_job(nyl_trk_env env, int ctx, int tag);
  nyl_trk_job_t job;
  nyl_trk_tb_job item;
  nyl_trk_beat_t beats[$];
  job = env.random_job(ctx, $urandom_range(1, 3), $urandom_range(2, 12));
  if (env.word_known[ctx]) job.read_offset = nyl_trk_round_offset(env.model.words[ctx].offset);
  env.random_page(job, 4, beats);
  env.submit(job, tag, item);
  if (item == null) fail($sformatf("submit of tag %0d with its records waiting refused", tag));
  else env.send(item, beats);
endtask

// One tag is submitted again once its record is in the completion queue, and
// no record is popped until the round ends, so the tag's records wait one
// behind another. Even rounds follow each use with a job of another tag, odd
// rounds use the tag alone, and every round ends with 8 records waiting. Each
// round starts with both queues empty, so the tag is the first one accepted.
task automatic test_tag_reuse(nyl_trk_env env);
  init_contexts(env, 0, 3);
  for (int round = 0; round < env.count(4); round++) begin
    bit others;
    int tag;
    int uses;
    int records;
    others = round % 2 == 0;
    uses = others ? TrkCplDepth / 2 : TrkCplDepth;
    tag = env.new_tag();
    records = 0;

    for (int reuse = 0; reuse < uses; reuse++) begin
      reuse_job(env, (round + reuse) % 4, tag);
      records++;
      if (others) begin
        reuse_job(env, (round + reuse + 1) % 4, env.new_tag());
        records++;
      end

      // The model retires the jobs whose records are in, which frees the tag
      wait_records(env, records);
      while (env.model.jobs.size() != 0) begin
        nyl_trk_cpl_t unused;
        if (!env.model.complete(unused)) begin
          fail("model cannot complete a job the engine completed");
          break;
        end
      end
    end

    env.reg_expect(TrkRegQueueStatus, 32'(records) << 8,
                   $sformatf("QUEUE_STATUS with %0d records of round %0d", records, round));
    env.drain();
    env.check_errors();
  end
endtask
