// =============================================================================
// nyl_trk_tb_tests.svh
// Tests of the tracking engine testbench
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

localparam bit [31:0] CapabilityValue = {8'(TrkMaxCols), 2'h0, 2'(TrkMaxPlanes),
                                         4'(TrkCplDepth), 4'(TrkJobDepth), 3'h0,
                                         9'(TrkContexts)};

task automatic init_contexts(nyl_trk_env env, int first, int last);
  for (int ctx = first; ctx <= last; ctx++) env.ctx_write(ctx, env.random_context());
endtask

// Random jobs on a set of contexts, with context writes between them to
// contexts that no unpopped job names
task automatic random_jobs(nyl_trk_env env, int jobs, int first, int last, int max_cols,
                           int write_percent);
  for (int index = 0; index < jobs; index++) begin
    int ctx;
    int cols;
    ctx = $urandom_range(first, last);
    cols = ($urandom_range(9) == 0) ? $urandom_range(1, max_cols) :
        $urandom_range(1, (max_cols < 24) ? max_cols : 24);
    env.random_traffic_job(ctx, $urandom_range(1, 3), cols, $urandom_range(0, 12));
    if ($urandom_range(99) < write_percent) begin
      int target;
      bit busy;
      target = $urandom_range(first, last);
      busy = 1'b0;
      foreach (env.jobs[item]) if (int'(env.jobs[item].job.ctx) == target) busy = 1'b1;
      if (!busy) env.ctx_write(target, env.random_context());
    end
    if ($urandom_range(3) == 0) env.pop_record_any();
    if ($urandom_range(19) == 0) env.source.gap_percent = $urandom_range(0, 40);
  end
endtask

// Records waiting in the completion queue
task automatic wait_records(nyl_trk_env env, int wanted);
  bit [31:0] status;
  do begin
    env.reg_read(TrkRegQueueStatus, status);
  end while (int'(status[11:8]) < wanted);
endtask

// Filler jobs of one column on a context, left in the completion queue
task automatic fill_completions(nyl_trk_env env, int ctx, int fillers);
  for (int index = 0; index < fillers; index++) begin
    nyl_trk_job_t job;
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    job = env.random_job(ctx, 1, 1);
    job.update = 1'b0;
    env.random_page(job, 2, beats);
    env.submit(job, env.new_tag(), item);
    env.send(item, beats);
  end
  wait_records(env, fillers);
endtask

// Job of a given size with a page drifted from its read offset
task automatic drifted_job(nyl_trk_env env, int ctx, int planes, int cols, real drift,
                           bit update, output nyl_trk_tb_job item,
                           output nyl_trk_beat_t beats[$]);
  nyl_trk_job_t job;
  job = env.random_job(ctx, planes, cols);
  job.update = update;
  if (env.word_known[ctx]) job.read_offset = nyl_trk_round_offset(env.model.words[ctx].offset);
  env.draw_page(job, real'(int'(job.read_offset)) + drift, 2.0 + env.random.uniform(), 1.5e-2,
                beats);
  env.submit(job, env.new_tag(), item);
endtask

// =============================================================================
// Basic
// =============================================================================

task automatic test_smoke(nyl_trk_env env);
  bit [31:0] value;
  lookups_on(20, 0, 7);
  env.reg_expect(TrkRegId, TrkIdValue, "ID");
  env.reg_expect(TrkRegCapability, CapabilityValue, "CAPABILITY");
  env.reg_expect(TrkRegQueueStatus, 32'h0002_0000, "QUEUE_STATUS");
  init_contexts(env, 0, 3);
  for (int planes = 1; planes <= 3; planes++) begin
    env.random_traffic_job(planes - 1, planes, 4);
    env.random_traffic_job(planes, planes, 12);
  end

  // Interrupt on a waiting record
  env.reg_write(TrkRegIrqEnable, 32'h1);
  wait_records(env, 1);
  env.wait_cycles(4);
  if (env.ctrl.irq !== 1'b1) fail("irq low with a record waiting and CPL_READY enabled");
  env.reg_read(TrkRegIrqStatus, value);
  if (value[0] !== 1'b1) fail($sformatf("IRQ_STATUS 0x%08h with a record waiting", value));
  env.drain();
  env.wait_cycles(4);
  if (env.ctrl.irq !== 1'b0) fail("irq high with the completion queue empty");
  env.reg_write(TrkRegIrqEnable, 32'h0);
endtask

task automatic test_random_jobs(nyl_trk_env env);
  lookups_on(50, 0, 15);
  env.source.gap_percent = 10;
  init_contexts(env, 0, 15);
  random_jobs(env, env.count(320), 0, 15, TrkMaxCols, 8);
endtask

// Frames of different contexts, planes and lengths with no gap between them
task automatic test_back_to_back(nyl_trk_env env);
  lookups_on(30, 0, 7);
  init_contexts(env, 0, 7);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(12); round++) begin
    for (int index = 0; index < TrkJobDepth; index++) begin
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      int ctx;
      ctx = (round + index) % 8;
      drifted_job(env, ctx, 1 + (index + round) % 3, $urandom_range(1, 40),
                  env.random.uniform() * 8.0 - 4.0, 1'b1, item, beats);
      env.send(item, beats);
    end
    env.drain();
  end
endtask

// =============================================================================
// Framing
// =============================================================================

task automatic test_framing(nyl_trk_env env);
  lookups_on(20, 0, 7);
  init_contexts(env, 0, 7);
  for (int round = 0; round < env.count(6); round++) begin
    for (int kind = 0; kind < 3; kind++) begin
      nyl_trk_tb_job item;
      nyl_trk_beat_t beats[$];
      nyl_trk_beat_t wrong[$];
      nyl_trk_frame frame;
      int length;
      drifted_job(env, $urandom_range(0, 7), $urandom_range(1, 3), $urandom_range(1, 20), 2.0,
                  1'b1, item, beats);
      length = beats.size();
      case (kind)
        // Wrong tag ahead of the job's own frame
        0: begin
          int tag;
          tag = (int'(item.job.tag) + 1 + $urandom_range(100)) % 256;
          wrong = beats;
          repeat ($urandom_range(0, 3)) wrong.push_back(beats[0]);
          frame = new();
          frame.fill(tag, wrong);
          env.source.push(frame);
          env.model.errors[TrkErrUnknownFrame] = 1'b1;
          env.send(item, beats);
        end
        // Short
        1: begin
          repeat ($urandom_range(1, length - 1 > 0 ? length - 1 : 1)) void'(beats.pop_back());
          if (beats.size() == 0) beats.push_back('0);
          env.send(item, beats);
        end
        // Long
        default: begin
          repeat ($urandom_range(1, 6)) beats.push_back({8{$urandom}});
          env.send(item, beats);
        end
      endcase
      // Good jobs behind
      repeat (2) env.random_traffic_job($urandom_range(0, 7), $urandom_range(1, 3),
                                        $urandom_range(1, 16));
    end
    env.drain();
    env.check_errors();
  end
endtask

// =============================================================================
// Submit, pop and register refusals
// =============================================================================

task automatic test_submit_refuse(nyl_trk_env env);
  nyl_trk_tb_job item;
  nyl_trk_tb_job held[$];
  nyl_trk_job_t job;
  bit [31:0] value;
  init_contexts(env, 0, 3);
  env.reg_write(TrkRegIrqEnable, 32'h2);

  // Range, one field at a time
  for (int kind = 0; kind < 7; kind++) begin
    job = env.random_job(0, 3, 8);
    case (kind)
      0: job.planes = 2'd0;
      1: job.cols = 8'd0;
      2: job.cols = 8'(TrkMaxCols + 1 + $urandom_range(0, 255 - TrkMaxCols - 1));
      3: job.min_err = 8'd0;
      4: job.soft_offset[1] = job.soft_offset[2];
      5: job.soft_offset[2] = 8'sd0;
      default: begin
        job.planes = 2'd2;
        job.soft_offset[1] = 8'sd1;
      end
    endcase
    env.submit(job, env.new_tag(), item);
    if (item != null) fail($sformatf("submit with range case %0d accepted", kind));
    env.wait_cycles(3);
    if (env.ctrl.irq !== 1'b1) fail("irq low with SUBMIT_RANGE set and ERROR enabled");
    env.check_errors();
  end

  // Unnamed bits read zero
  begin
    bit [11:0] addresses[6] = '{TrkRegJobCfg, TrkRegJobLevel, TrkRegJobSoft0, TrkRegJobSoft1,
                                TrkRegCtxWdata0, TrkRegCtxWdata1};
    bit [31:0] masks[6] = '{32'h00FF_13FF, 32'h0000_FFFF, 32'h00FF_FFFF, 32'h00FF_FFFF,
                            32'h7FFF_FFFF, 32'hFFFF_FFFF};
    foreach (addresses[index]) begin
      bit [31:0] pattern;
      pattern = $urandom;
      env.reg_write(addresses[index], pattern);
      env.reg_expect(addresses[index], pattern & masks[index], "staged register");
      env.reg_write(addresses[index], 32'hFFFF_FFFF);
      env.reg_expect(addresses[index], masks[index], "staged register of ones");
    end
    env.reg_write(TrkRegIrqEnable, 32'hFFFF_FFFF);
    env.reg_expect(TrkRegIrqEnable, 32'h3, "IRQ_ENABLE of ones");
    env.reg_write(TrkRegIrqEnable, 32'h2);
  end

  // Offsets of unused levels are ignored
  job = env.random_job(1, 1, 4);
  job.soft_offset = {6{8'sd5}};
  env.submit(job, env.new_tag(), item);
  if (item == null) fail("one-plane job with unused offsets out of order refused");

  // Outstanding tag, then a full queue with every other fault too
  for (int index = 1; index < TrkJobDepth; index++) begin
    env.submit(env.random_job(2, 2, 4), env.new_tag(), item);
    if (item != null) held.push_back(item);
  end
  env.submit(env.random_job(2, 2, 4), int'(env.jobs[0].job.tag), item);
  if (item != null) fail("submit of an outstanding tag accepted");
  env.check_errors();
  job = env.random_job(2, 2, 4);
  job.cols = 8'd0;
  env.submit(job, int'(env.jobs[1].job.tag), item);
  if (item != null) fail("submit with 8 jobs outstanding accepted");
  env.reg_expect(TrkRegQueueStatus, 32'h0003_0008, "QUEUE_STATUS with 8 outstanding");
  env.check_errors();

  // Bad accesses
  env.reg_read(12'h00C, value, 1'b1);
  env.reg_read(12'h002, value, 1'b1);
  env.reg_read(12'h800, value, 1'b1);
  env.reg_write(TrkRegId, 32'h1, 1'b1);
  env.reg_write(TrkRegQueueStatus, 32'h1, 1'b1);
  env.reg_write(TrkRegCplHead1, 32'h1, 1'b1);
  env.reg_write(12'h070, 32'h1, 1'b1);
  env.reg_write(12'h011, 32'h1, 1'b1);
  env.reg_write(TrkRegJobCfg, 32'h1, 1'b1, 4'h7);
  env.reg_write(TrkRegSubmit, 32'h1, 1'b1, 4'hE);
  env.reg_expect(TrkRegAbort, 32'h0, "ABORT read");
  env.reg_expect(TrkRegCtxCmd, 32'h0, "CTX_CMD read");
  env.reg_expect(TrkRegCplPop, 32'h0, "CPL_POP read");
  env.reg_expect(TrkRegSubmit, 32'h0, "SUBMIT read");
  env.check_errors();

  // Frames for the held jobs complete them
  foreach (env.jobs[index]) begin
    nyl_trk_beat_t beats[$];
    env.random_page(env.jobs[index].job, 3, beats);
    env.send(env.jobs[index], beats);
  end
  env.drain();
  env.reg_write(TrkRegIrqEnable, 32'h0);
endtask

task automatic test_pop_empty(nyl_trk_env env);
  init_contexts(env, 0, 1);
  for (int round = 0; round < 3; round++) begin
    env.reg_expect(TrkRegCplHead0, 32'h0, "CPL_HEAD0 empty");
    env.reg_expect(TrkRegCplHead1, 32'h0, "CPL_HEAD1 empty");
    env.reg_expect(TrkRegCplHead2, 32'h0, "CPL_HEAD2 empty");
    env.reg_write(TrkRegCplPop, $urandom, 1'b1);
    void'(env.model.pop());
    env.model.errors[TrkErrBadAccess] = 1'b0;
    env.check_errors();
    env.random_traffic_job(round % 2, 1 + round, 6);
    env.drain();
  end
endtask

// =============================================================================
// Contexts
// =============================================================================

// Every context starts not valid whatever the memory holds
task automatic test_no_context(nyl_trk_env env);
  lookups_on(100, 0, 255);
  env.wait_cycles(300);
  for (int index = 0; index < env.count(24); index++) begin
    env.random_traffic_job($urandom_range(0, 255), $urandom_range(1, 3), $urandom_range(1, 12));
    if ($urandom_range(3) == 0) env.pop_record_any();
  end
  env.drain();
  begin
    nyl_trk_ctx_t first_word;
    bit differ;
    differ = 1'b0;
    for (int ctx = 0; ctx < TrkContexts; ctx += 17) begin
      nyl_trk_ctx_t word;
      bit invalid;
      bit perr;
      env.ctx_read(ctx, word, invalid, perr);
      if (!invalid) fail($sformatf("context %0d valid after reset", ctx));
      if (ctx == 0) first_word = word;
      else if (word != first_word) differ = 1'b1;
    end
    // The table must start from random contents, not from a cleared memory
    if (!differ)
      fail($sformatf("every context read back 0x%016h before any write", first_word));
  end
  init_contexts(env, 5, 6);
  for (int index = 0; index < 6; index++)
    env.random_traffic_job(5 + index % 2, $urandom_range(1, 3), $urandom_range(1, 12));
endtask

// A flipped bit fails lookups and jobs until a write repairs the word
task automatic test_parity(nyl_trk_env env);
  lookups_on(60, 0, 7);
  init_contexts(env, 0, 7);
  for (int round = 0; round < env.count(8); round++) begin
    int ctx;
    nyl_trk_ctx_t word;
    bit invalid;
    bit perr;
    ctx = $urandom_range(0, 7);
    env.corrupt(ctx, (round % 3 == 0) ? TrkCtxWordW : $urandom_range(0, TrkCtxWordW - 1));
    env.ctx_read(ctx, word, invalid, perr);
    if (!perr) fail($sformatf("context %0d read without perr after a flip", ctx));
    if (word !== env.model.words[ctx]) fail($sformatf("context %0d flipped word differs", ctx));
    repeat (2) env.random_traffic_job(ctx, $urandom_range(1, 3), $urandom_range(1, 12));
    env.drain();
    env.ctx_write(ctx, env.random_context());
    env.random_traffic_job(ctx, $urandom_range(1, 3), $urandom_range(4, 12));
    env.drain();
  end
endtask

// Lookups every cycle on the contexts that jobs and writes change
task automatic test_lookup_updates(nyl_trk_env env);
  longint unsigned reads;
  longint unsigned stalls;
  init_contexts(env, 0, 3);
  lookups_on(100, 0, 3);
  env.source.gap_percent = 0;
  reads = 0;
  stalls = lookup_ready_low;
  for (int index = 0; index < env.count(120); index++) begin
    int ctx;
    ctx = $urandom_range(0, 3);
    env.random_traffic_job(ctx, $urandom_range(1, 3), $urandom_range(1, 6), 8);
    if ($urandom_range(2) == 0) begin
      int target;
      bit busy;
      target = $urandom_range(0, 3);
      busy = 1'b0;
      foreach (env.jobs[item]) if (int'(env.jobs[item].job.ctx) == target) busy = 1'b1;
      if (!busy) env.ctx_write(target, env.random_context());
    end
    if ($urandom_range(1) == 0) env.pop_record_any();
  end
  env.drain();
  lkp_drive = 1'b0;
  note($sformatf("lookup_ready low %0d cycles for %0d jobs", lookup_ready_low - stalls,
                 env.records));
  if (lookup_ready_low - stalls > longint'(env.records + env.context_checks + 4))
    fail("lookup_ready low for more cycles than estimator jobs and context reads");
endtask

// =============================================================================
// Reset
// =============================================================================

task automatic test_reset(nyl_trk_env env);
  lookups_on(100, 0, 7);
  init_contexts(env, 0, 7);
  for (int round = 0; round < env.count(4); round++) begin
    nyl_trk_job_t job;
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_frame frame;
    bit [31:0] value;
    bit slverr;
    int tag;
    longint unsigned reset_release;
    bit id_done;

    // Traffic, then reset at a random point
    fork
      begin
        fork
          begin
            for (int index = 0; index < 12; index++)
              env.random_traffic_job($urandom_range(0, 7), $urandom_range(1, 3),
                                     $urandom_range(1, 20));
          end
          begin
            // Take the bus between transfers, so that none is abandoned
            env.wait_cycles($urandom_range(50, 600));
            env.apb.key.get();
          end
        join_any
        disable fork;
      end
    join
    env.apb.recover();
    env.fw = new(1);
    env.forget_state();

    // In odd rounds an ID read is in progress when reset is asserted, in
    // even rounds it starts in the first cycle after rst_n rises
    id_done = 1'b0;
    env.apb.idle_max = 0;
    if (round % 2 == 1) begin
      fork
        begin
          env.apb.read(TrkRegId, value, slverr);
          id_done = 1'b1;
        end
      join_none
      env.wait_cycles($urandom_range(1, 3));
    end
    #0.7;
    env.ctrl.rst_n <= 1'b0;
    note("reset asserted");
    env.wait_cycles($urandom_range(1, 4));
    #0.9;
    env.ctrl.rst_n <= 1'b1;
    reset_release = cycle;
    note("reset released");

    // The table memory keeps its words
    for (int ctx = 0; ctx < TrkContexts; ctx++) begin
      env.word_known[ctx] = landed_known[ctx];
      env.model.words[ctx] = landed_word[ctx];
    end

    // Frame and lookup from the first cycle after reset
    job = env.random_job(0, 1 + round % 3, 3);
    tag = $urandom_range(255);
    job.tag = 8'(tag);
    env.random_page(job, 2, beats);
    frame = new();
    frame.fill(tag, beats);
    frame.no_gaps = 1'b1;
    env.source.push(frame);
    if (round % 2 == 0) begin
      env.apb.read(TrkRegId, value, slverr);
      if (env.apb.setup_cycle > reset_release + 1)
        fail($sformatf("ID read set up in cycle %0d, not the first after reset in cycle %0d",
                       env.apb.setup_cycle, reset_release));
    end else begin
      while (!id_done) @(posedge env.ctrl.clk);
    end

    // Out of reset from the second cycle after rst_n rises, setup there
    if (env.apb.done_cycle != reset_release + 4)
      fail($sformatf("ID read across reset done in cycle %0d, expected %0d", env.apb.done_cycle,
                     reset_release + 4));
    if (value !== TrkIdValue || slverr)
      fail($sformatf("ID read across reset gave 0x%08h, pslverr %0b", value, slverr));
    env.apb.idle_max = 2;
    env.reg_expect(TrkRegErrStatus, 32'h0, "ERR_STATUS after reset");
    env.reg_expect(TrkRegQueueStatus, 32'h0002_0000, "QUEUE_STATUS after reset");
    env.reg_expect(TrkRegIrqEnable, 32'h0, "IRQ_ENABLE after reset");
    env.reg_expect(TrkRegJobCfg, 32'h0, "JOB_CFG after reset");
    env.fw.get();
    env.stage(job);
    env.submit_staged(job, tag, item);
    env.fw.put();
    if (item == null) fail("submit after reset refused");
    else begin
      item.page = nyl_trk_count(item.job, beats);
      item.frame = frame;
      item.has_frame = 1'b1;
      env.model.frame(TrkFrameCounted, item.page);
    end
    env.drain();
    init_contexts(env, 0, 7);
  end
endtask
