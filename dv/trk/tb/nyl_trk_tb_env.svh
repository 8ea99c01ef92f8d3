// =============================================================================
// nyl_trk_tb_env.svh
// Firmware side, scoreboard and stimulus of the tracking engine
// =============================================================================

// =============================================================================
// Job seen by the testbench
// =============================================================================

class nyl_trk_tb_job;
  nyl_trk_job_t job;
  nyl_trk_frame frame;
  nyl_trk_page_t page;
  bit has_frame;
  // Outstanding in an abort cycle, so ABORTED or its own status
  bit abort_window;
  longint unsigned abort_cycle;
  longint unsigned submit_cycle;
  longint unsigned push_cycle;
  longint unsigned write_cycle;
  nyl_trk_ctx_t write_word;
endclass

// =============================================================================
// Environment
// =============================================================================

class nyl_trk_env;

  virtual nyl_trk_ctrl_if ctrl;
  virtual nyl_trk_lkp_if lkp;
  nyl_trk_apb_bfm apb;
  nyl_trk_axis_source source;
  nyl_trk_engine_model model;
  nyl_trk_page_model pages;
  nyl_trk_random random;
  semaphore fw;

  string test_name;
  int seed;
  int count_override;

  // Accepted jobs whose records are not yet popped, oldest first
  nyl_trk_tb_job jobs[$];
  // The model's word equals the table memory's
  bit word_known[TrkContexts];
  int next_tag;
  longint unsigned last_push_cycle;

  // Results
  int records;
  int status_count[8];
  int planes_count[4];
  int context_checks;
  int context_writes;
  int max_latency;

  function new(virtual nyl_trk_ctrl_if ctrl_handle, virtual nyl_trk_apb_if apb_handle,
               virtual nyl_trk_axis_if in_handle, virtual nyl_trk_lkp_if lkp_handle);
    ctrl = ctrl_handle;
    lkp = lkp_handle;
    apb = new(apb_handle, ctrl_handle);
    source = new(in_handle);
    model = new();
    fw = new(1);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("COUNT=%d", count_override)) count_override = 0;
    void'($urandom(seed));
    random = new(seed ^ 32'h7A3C_0001);
    pages = new(random);
    next_tag = $urandom_range(255);
  endfunction

  function int count(int default_count);
    return (count_override > 0) ? count_override : default_count;
  endfunction

  task start();
    apb.idle();
    fork
      source.run();
    join_none
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge ctrl.clk);
  endtask

  task wait_until(longint unsigned target);
    while (cycle < target) @(posedge ctrl.clk);
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================

  task reg_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0,
                 bit [3:0] strb = 4'hF, longint unsigned at = 0);
    bit slverr;
    apb.write(addr, data, slverr, strb, at);
    if (slverr !== expect_error)
      fail($sformatf("APB write of 0x%08h to 0x%03h: pslverr %0b, expected %0b", data, addr,
                     slverr, expect_error));
    if (expect_error && addr != TrkRegSubmit && addr != TrkRegCplPop && addr != TrkRegCtxCmd)
      model.errors[TrkErrBadAccess] = 1'b1;
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 1'b0);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr !== expect_error)
      fail($sformatf("APB read of 0x%03h: pslverr %0b, expected %0b", addr, slverr,
                     expect_error));
    if (expect_error) model.errors[TrkErrBadAccess] = 1'b1;
  endtask

  task reg_expect(bit [11:0] addr, bit [31:0] expected, string name);
    bit [31:0] value;
    reg_read(addr, value);
    if (value !== expected)
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  // ===========================================================================
  // Job stimulus
  // ===========================================================================

  function int new_tag();
    bit used;
    do begin
      next_tag = (next_tag + 1 + $urandom_range(3)) % 256;
      used = 1'b0;
      foreach (jobs[index]) if (int'(jobs[index].job.tag) == next_tag) used = 1'b1;
    end while (used);
    return next_tag;
  endfunction

  // Level offsets strictly ascending around the hard level
  function nyl_trk_job_t random_job(int ctx, int planes, int cols);
    nyl_trk_job_t job;
    int spacing;
    int below;
    int above;
    job = '0;
    job.ctx = 8'(ctx);
    job.planes = 2'(planes);
    job.cols = 8'(cols);
    job.update = $urandom_range(99) < 85;
    job.min_err = 8'($urandom_range(1, 8));
    spacing = $urandom_range(1, 6);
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
    job.read_offset = 8'($urandom_range(0, 40) - 20);
    return job;
  endfunction

  // Word with limits around the offset
  function nyl_trk_ctx_t random_context();
    nyl_trk_ctx_t word;
    int lower;
    int upper;
    int offset;
    lower = $urandom_range(0, 100) - 110;
    upper = $urandom_range(0, 100) + 10;
    offset = $urandom_range(0, (upper - lower) * 16) + lower * 16;
    word = '0;
    word.lower = 8'(lower);
    word.upper = 8'(upper);
    word.offset = 12'(offset);
    word.gain = 3'($urandom);
    word.sigma = 10'($urandom_range(8, 160));
    word.max_step = 8'($urandom_range(1, 255));
    word.pages = ($urandom_range(9) == 0) ? 14'h3FFE + 14'($urandom_range(1)) : 14'($urandom);
    return word;
  endfunction

  // Page drawn around the context's optimum, drift and spread in DAC steps
  function void draw_page(nyl_trk_job_t job, real optimum, real spread, real error_rate,
                          output nyl_trk_beat_t beats[$]);
    real zero_mean;
    real one_mean;
    nyl_trk_page_model::place(spread, optimum, error_rate, zero_mean, one_mean);
    pages.set(zero_mean, one_mean, spread);
    // Mostly balanced pages, some skewed toward zeros or ones
    if (random.uniform() < 0.8) pages.ones_fraction = 0.35 + 0.3 * random.uniform();
    else pages.ones_fraction = 0.05 + 0.9 * random.uniform();
    pages.read(job, beats);
  endfunction

  // Random page for a job on its context, drift of up to drift_max steps
  function void random_page(nyl_trk_job_t job, int drift_max, output nyl_trk_beat_t beats[$]);
    real optimum;
    real spread;
    real rate;
    optimum = real'(int'(job.read_offset)) + (random.uniform() * 2.0 - 1.0) * real'(drift_max);
    spread = 0.5 + 5.0 * random.uniform();
    rate = $pow(10.0, -4.0 + 2.5 * random.uniform());
    draw_page(job, optimum, spread, rate, beats);
  endfunction

  // Staged context, planes, columns and update enable
  task stage_cfg(nyl_trk_job_t job);
    reg_write(TrkRegJobCfg, {8'h0, job.cols, 3'h0, job.update, 2'h0, job.planes, job.ctx});
  endtask

  // Submit the staged fields, expecting what the model expects
  task stage(nyl_trk_job_t job);
    bit burst;
    burst = $urandom_range(1) == 0;
    if (burst) apb.burst_begin();
    stage_cfg(job);
    reg_write(TrkRegJobLevel, {16'h0, job.min_err, job.read_offset});
    reg_write(TrkRegJobSoft0, {8'h0, job.soft_offset[2], job.soft_offset[1], job.soft_offset[0]});
    reg_write(TrkRegJobSoft1, {8'h0, job.soft_offset[5], job.soft_offset[4], job.soft_offset[3]});
    if (burst) apb.burst_end();
  endtask

  task submit_staged(nyl_trk_job_t job, int tag, output nyl_trk_tb_job item,
                     input longint unsigned at = 0);
    nyl_trk_submit_e result;
    bit slverr;
    item = null;
    sync_model();
    job.tag = 8'(tag);
    result = model.submit(job, 8'(tag));
    apb.write(TrkRegSubmit, 32'(tag), slverr, 4'hF, at);
    if (slverr !== (result != TrkSubmitAccepted))
      fail($sformatf("submit of tag %0d: pslverr %0b, model expects %s", tag, slverr,
                     result.name()));
    if (result == TrkSubmitAccepted) begin
      item = new();
      item.job = job;
      item.submit_cycle = apb.access_cycle;
      jobs.push_back(item);
    end
  endtask

  task submit(nyl_trk_job_t job, int tag, output nyl_trk_tb_job item);
    fw.get();
    stage(job);
    submit_staged(job, tag, item);
    fw.put();
  endtask

  // Frame of a job, counted by the model in frame order
  function nyl_trk_frame frame_for(nyl_trk_tb_job item, const ref nyl_trk_beat_t beats[$],
                                   input int tid = -1);
    nyl_trk_frame frame;
    frame = new();
    frame.fill((tid < 0) ? int'(item.job.tag) : tid, beats);
    if (tid < 0 || tid == int'(item.job.tag)) begin
      item.page = nyl_trk_count(item.job, beats);
      item.frame = frame;
      item.has_frame = 1'b1;
      model.frame(item.page.input_error ? TrkFrameWrongLength : TrkFrameCounted, item.page);
      planes_count[item.job.planes]++;
    end
    return frame;
  endfunction

  task send(nyl_trk_tb_job item, const ref nyl_trk_beat_t beats[$]);
    source.push(frame_for(item, beats));
  endtask

  // Random job and page submitted and sent
  task random_traffic_job(int ctx, int planes, int cols, int drift_max = 6);
    nyl_trk_job_t job;
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    job = random_job(ctx, planes, cols);
    if (word_known[ctx] && $urandom_range(3) != 0)
      job.read_offset = nyl_trk_round_offset(model.words[ctx].offset);
    random_page(job, drift_max, beats);
    wait_room();
    submit(job, new_tag(), item);
    if (item != null) send(item, beats);
  endtask

  // Room for a submit that cannot be refused: fewer than 8 outstanding
  task wait_room();
    bit [31:0] status;
    forever begin
      if (jobs.size() < TrkJobDepth) return;
      reg_read(TrkRegQueueStatus, status);
      if (status[3:0] < TrkJobDepth) return;
      pop_record_any();
    end
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Complete model jobs whose records the engine has pushed, so that the
  // model's outstanding jobs are the engine's at a submit. A job in an abort
  // window is left for the record to decide.
  task sync_model();
    bit [31:0] status;
    nyl_trk_cpl_t unused;
    int model_records;
    if (model.jobs.size() < TrkJobDepth) return;
    reg_read(TrkRegQueueStatus, status);
    while (model.jobs.size() > int'(status[3:0])) begin
      model_records = model.records.size();
      if (jobs[model_records].abort_window) break;
      if (!model.complete(unused)) begin
        fail("model cannot complete a job the engine completed");
        break;
      end
    end
  endtask

  function void describe(string prefix, nyl_trk_cpl_t cpl);
    int estimate;
    int offset;
    estimate = int'(nyl_trk_offset_t'(cpl.estimate));
    offset = int'(nyl_trk_offset_t'(cpl.offset));
    note($sformatf("%s tag %0d ctx %0d %s e10 %0d e01 %0d estimate %0d offset %0d", prefix,
                   cpl.tag, cpl.ctx, StatusNames[cpl.status], cpl.e10, cpl.e01, estimate,
                   offset));
  endfunction

  function void describe_job(nyl_trk_tb_job item, nyl_trk_ctx_t word, bit known);
    string levels;
    levels = "";
    for (int level = 0; level < TrkLevels; level++)
    if (nyl_trk_level_used(int'(item.job.planes), level))
      levels = {levels, $sformatf(" [%0d: t %0d e10 %0d e01 %0d]", level,
                                  nyl_trk_level_offset(item.job, level), item.page.e10[level],
                                  item.page.e01[level])};
    note($sformatf("  job planes %0d cols %0d update %0b read_offset %0d min_err %0d n0 %0d n1 %0d%s",
                   item.job.planes, item.job.cols, item.job.update, int'(item.job.read_offset),
                   item.job.min_err, item.page.n0, item.page.n1, levels));
    if (known) note($sformatf("  context before the job: offset %0d gain %0d sigma %0d max_step %0d lower %0d upper %0d pages %0d",
                   int'(nyl_trk_offset_t'(word.offset)), word.gain, word.sigma, word.max_step,
                   int'(nyl_trk_dac_t'(word.lower)), int'(nyl_trk_dac_t'(word.upper)), word.pages));
  endfunction

  // Pop the head and compare it with the model. Returns 0 when empty.
  task pop_record(output bit popped, output nyl_trk_cpl_t got, input longint unsigned at = 0);
    bit [31:0] head[3];
    nyl_trk_ctx_t word;
    bit known;
    nyl_trk_cpl_t expected;
    nyl_trk_tb_job item;
    bit burst;
    bit expect_write;
    nyl_trk_ctx_t expect_word;
    fw.get();
    popped = 1'b0;
    got = '0;
    burst = at == 0 && $urandom_range(1) == 0;
    if (burst) apb.burst_begin();
    reg_read(TrkRegCplHead0, head[0]);
    if (!head[0][31]) begin
      if (burst) apb.burst_end();
      if (head[0] != 0) fail($sformatf("CPL_HEAD0 reads 0x%08h with the queue empty", head[0]));
      fw.put();
      return;
    end
    reg_read(TrkRegCplHead1, head[1]);
    reg_read(TrkRegCplHead2, head[2]);
    if (at != 0 && apb.done_cycle + 3 > at) fail($sformatf("pop at cycle %0d placed too late", at));
    reg_write(TrkRegCplPop, $urandom, 1'b0, 4'hF, at);
    if (burst) apb.burst_end();
    popped = 1'b1;
    progress();
    if (head[0][30:19] != 0 || head[2][15:12] != 0 || head[2][31:28] != 0)
      fail($sformatf("record with reserved bits set: 0x%08h 0x%08h 0x%08h", head[0], head[1],
                     head[2]));
    got.tag = head[0][7:0];
    got.ctx = head[0][15:8];
    got.status = nyl_trk_status_e'(head[0][18:16]);
    got.e10 = head[1][15:0];
    got.e01 = head[1][31:16];
    got.estimate = head[2][11:0];
    got.offset = head[2][27:16];

    if (jobs.size() == 0) begin
      describe("unexpected", got);
      fail("record with no job outstanding");
      fw.put();
      return;
    end
    item = jobs.pop_front();

    // An abort decides between ABORTED and the job's own status
    if (model.records.size() == 0 && item.abort_window && got.status == TrkAborted) begin
      model.jobs[0].aborted = 1'b1;
      model.jobs[0].page.aborted = 1'b1;
    end
    known = model.records.size() == 0;
    word = model.words[item.job.ctx];
    if (model.records.size() == 0 && !model.complete(expected))
      fail($sformatf("model cannot complete tag %0d", item.job.tag));
    void'(model.head(expected));
    expect_write = model.record_writes.size() != 0 && model.record_writes[0];
    expect_word = (model.record_words.size() != 0) ? model.record_words[0] : '0;
    void'(model.pop());
`ifdef NYL_NETLIST
    if (expected.status inside {TrkUpdated, TrkOneSided}) offset_taken(expected.ctx, expected.offset);
    if (item.abort_window) fail("an abort outcome cannot be judged on a netlist");
`else
    find_push(item);
    if (item.abort_window) check_abort_outcome(item, got);
    check_write(item, expect_write, expect_word);
`endif

    records++;
    status_count[got.status]++;
    if (got !== expected) begin
      describe("got     ", got);
      describe("expected", expected);
      describe_job(item, word, known);
      fail($sformatf("record of tag %0d differs from the model", item.job.tag));
    end
    fw.put();
  endtask

  // Head record without popping it, waiting until there is one
  task peek_record(output nyl_trk_cpl_t got);
    bit [31:0] head[3];
    fw.get();
    do reg_read(TrkRegCplHead0, head[0]); while (!head[0][31]);
    reg_read(TrkRegCplHead1, head[1]);
    reg_read(TrkRegCplHead2, head[2]);
    got = '0;
    got.tag = head[0][7:0];
    got.ctx = head[0][15:8];
    got.status = nyl_trk_status_e'(head[0][18:16]);
    got.e10 = head[1][15:0];
    got.e01 = head[1][31:16];
    got.estimate = head[2][11:0];
    got.offset = head[2][27:16];
    fw.put();
  endtask

  task pop_record_any();
    bit popped;
    nyl_trk_cpl_t got;
    pop_record(popped, got);
  endtask

  // Records are pushed in job order and the estimator writes a job's context
  // between the push before it and its own, which ties each write to its job
  function void find_push(nyl_trk_tb_job item);
    item.push_cycle = 0;
    item.write_cycle = 0;
    foreach (push_log[index])
    if (push_log[index].tag == item.job.tag && push_log[index].cycle > last_push_cycle &&
        item.push_cycle == 0)
      item.push_cycle = push_log[index].cycle;
    if (item.push_cycle == 0) begin
      fail($sformatf("record of tag %0d popped without a push seen", item.job.tag));
      return;
    end
    foreach (est_write_log[index])
    if (est_write_log[index].ctx == item.job.ctx && est_write_log[index].cycle > last_push_cycle &&
        est_write_log[index].cycle <= item.push_cycle && item.write_cycle == 0) begin
      item.write_cycle = est_write_log[index].cycle;
      item.write_word  = est_write_log[index].word;
    end
    last_push_cycle = item.push_cycle;
  endfunction

  // The estimator's context write of a job against the model's, and its
  // landing in the table in the same cycle
  function void check_write(nyl_trk_tb_job item, bit expect_write, nyl_trk_ctx_t expect_word);
    bit landed;
    if (item.push_cycle == 0) return;
    if (expect_write && item.write_cycle == 0) begin
      fail($sformatf("tag %0d wrote no context, the model writes context %0d", item.job.tag,
                     item.job.ctx));
      return;
    end
    if (!expect_write && item.write_cycle != 0) begin
      fail($sformatf("tag %0d wrote context %0d in cycle %0d, the model writes nothing",
                     item.job.tag, item.job.ctx, item.write_cycle));
      return;
    end
    if (!expect_write) return;
    context_writes++;
    if (item.write_word !== expect_word)
      fail($sformatf("tag %0d wrote context %0d as 0x%016h, the model writes 0x%016h",
                     item.job.tag, item.job.ctx, item.write_word, expect_word));
    landed = 1'b0;
    foreach (table_write_log[index])
    if (table_write_log[index].cycle == item.write_cycle &&
        table_write_log[index].ctx == int'(item.job.ctx) &&
        table_write_log[index].word == item.write_word)
      landed = 1'b1;
    if (!landed)
      fail($sformatf("context write of tag %0d in cycle %0d did not land in that cycle",
                     item.job.tag, item.write_cycle));
  endfunction

  // An abort spares a job only when its context write was issued before or
  // in the abort cycle, or its record was pushed by then
  function void check_abort_outcome(nyl_trk_tb_job item, nyl_trk_cpl_t got);
    bit pushed;
    bit written;
    pushed = item.push_cycle != 0 && item.push_cycle <= item.abort_cycle;
    written = item.write_cycle != 0 && item.write_cycle <= item.abort_cycle;
    if (got.status == TrkAborted && (pushed || written))
      fail($sformatf("tag %0d ABORTED although its %s came in cycle %0d, abort in cycle %0d",
                     item.job.tag, pushed ? "record push" : "context write",
                     pushed ? item.push_cycle : item.write_cycle, item.abort_cycle));
    if (got.status != TrkAborted && !pushed && !written)
      fail($sformatf("tag %0d ends %s with the abort in cycle %0d, write in cycle %0d, push in cycle %0d",
                     item.job.tag, StatusNames[got.status], item.abort_cycle, item.write_cycle,
                     item.push_cycle));
  endfunction

  // Pop every record of the outstanding jobs
  task drain(int max_cycles = 20000);
    longint unsigned start;
    bit popped;
    nyl_trk_cpl_t got;
    start = cycle;
    while (jobs.size() != 0) begin
      pop_record(popped, got);
      if (!popped) wait_cycles($urandom_range(1, 8));
      if (cycle - start > max_cycles) begin
        fail($sformatf("%0d jobs still outstanding after %0d cycles", jobs.size(), max_cycles));
        foreach (jobs[index]) note($sformatf("  tag %0d ctx %0d frame %0b", jobs[index].job.tag,
                                             jobs[index].job.ctx, jobs[index].has_frame));
        return;
      end
    end
  endtask

  // Abort with every unpopped job in the window
  task abort(longint unsigned at = 0);
    bit slverr;
    fw.get();
    apb.write(TrkRegAbort, $urandom, slverr, 4'hF, at);
    if (slverr) fail("ABORT completed with pslverr");
    mark_aborted(apb.access_cycle);
    fw.put();
  endtask

  function void mark_aborted(longint unsigned abort_cycle);
    foreach (jobs[index]) begin
      if (jobs[index].abort_window) continue;
      jobs[index].abort_window = 1'b1;
      jobs[index].abort_cycle = abort_cycle;
    end
    // Jobs without a frame are aborted for sure
    foreach (model.jobs[index]) begin
      if (!model.jobs[index].taken) begin
        model.jobs[index].aborted = 1'b1;
        model.jobs[index].taken = 1'b1;
        model.jobs[index].page.aborted = 1'b1;
      end
    end
  endfunction

  // ===========================================================================
  // Contexts
  // ===========================================================================

  // Refusal: 0 never, 1 always, 2 either, when busy cannot be known ahead
  task ctx_command(int ctx, bit write, nyl_trk_ctx_t word = '0, int refusal = 0,
                   longint unsigned at = 0, output bit refused);
    bit slverr;
    if (write) begin
      reg_write(TrkRegCtxWdata0, 32'(word[TrkCtxLowW-1:0]));
      reg_write(TrkRegCtxWdata1, 32'(word[TrkCtxWordW-1:TrkCtxLowW]));
    end
    apb.write(TrkRegCtxCmd, {23'h0, write, 8'(ctx)}, slverr, 4'hF, at);
    if (refusal != 2 && slverr !== 1'(refusal))
      fail($sformatf("CTX_CMD of context %0d: pslverr %0b, expected %0b", ctx, slverr, refusal));
    if (slverr) begin
      model.errors[TrkErrCtxBusy] = 1'b1;
      ctx_busy_refusals++;
    end
    refused = slverr;
  endtask

  // Poll until busy clears. A read is done at most 4 cycles after its access.
  task ctx_wait(bit read_command, int ctx, longint unsigned max_cycles = 20000);
    bit [31:0] status;
    longint unsigned access;
    access = apb.access_cycle;
    forever begin
      reg_read(TrkRegCtxStatus, status);
      if (!status[0]) break;
      if (read_command && apb.setup_cycle >= access + 4)
        fail($sformatf("context read still busy in cycle %0d, command in cycle %0d",
                       apb.setup_cycle, access));
      if (cycle - access > max_cycles) begin
        fail($sformatf("context %0d command still busy after %0d cycles", ctx, max_cycles));
        break;
      end
    end
    if (status[15:8] != 8'(ctx))
      fail($sformatf("CTX_STATUS names context %0d, expected %0d", status[15:8], ctx));
  endtask

  task ctx_write(int ctx, nyl_trk_ctx_t word);
    bit refused;
    fw.get();
    ctx_command(ctx, 1'b1, word, 0, 0, refused);
    ctx_wait(1'b0, ctx);
    model.context_write(ctx, word);
`ifdef NYL_NETLIST
    offset_taken(ctx, word.offset);
`endif
    word_known[ctx] = 1'b1;
    fw.put();
  endtask

  task ctx_read(int ctx, output nyl_trk_ctx_t word, output bit invalid, output bit perr);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit refused;
    fw.get();
    ctx_command(ctx, 1'b0, '0, 0, 0, refused);
    ctx_wait(1'b1, ctx);
    apb.burst_begin();
    reg_read(TrkRegCtxRdata0, low);
    reg_read(TrkRegCtxRdata1, high);
    reg_read(TrkRegCtxStatus, status);
    apb.burst_end();
    if (low[31]) fail("CTX_RDATA0 bit 31 set");
    word = {high, low[TrkCtxLowW-1:0]};
    invalid = status[1];
    perr = status[2];
    progress();
    fw.put();
  endtask

  // Word, valid flag and parity against the model
  task check_context(int ctx);
    nyl_trk_ctx_t word;
    bit invalid;
    bit perr;
    ctx_read(ctx, word, invalid, perr);
    context_checks++;
    if (invalid !== !model.valid[ctx])
      fail($sformatf("context %0d: invalid %0b, expected %0b", ctx, invalid, !model.valid[ctx]));
    if (word_known[ctx] && perr !== model.perr[ctx])
      fail($sformatf("context %0d: perr %0b, expected %0b", ctx, perr, model.perr[ctx]));
    if (word_known[ctx] && word !== model.words[ctx])
      fail($sformatf("context %0d: word 0x%016h, expected 0x%016h (offset %0d, expected %0d)",
                     ctx, word, model.words[ctx], int'(nyl_trk_offset_t'(word.offset)),
                     int'(nyl_trk_offset_t'(model.words[ctx].offset))));
  endtask

  task check_all_contexts();
    for (int ctx = 0; ctx < TrkContexts; ctx++) check_context(ctx);
  endtask

  // Flip one bit of a stored word
  task corrupt(int ctx, int bit_index);
    fault_t request;
`ifdef NYL_NETLIST
    fail("a netlist has no fault hook");
`endif
    request.ctx = ctx;
    request.bit_index = bit_index;
    fault_requests.push_back(request);
    @(negedge ctrl.clk);
    #0.1;
    model.context_corrupt(ctx);
    if (bit_index < TrkCtxWordW) model.words[ctx][bit_index] = !model.words[ctx][bit_index];
  endtask

  // ===========================================================================
  // Errors and end of test
  // ===========================================================================

  task check_errors();
    bit [31:0] value;
    reg_read(TrkRegErrStatus, value);
    if (value !== 32'(model.errors))
      fail($sformatf("ERR_STATUS %s, expected %s", err_names(value), err_names(model.errors)));
    reg_write(TrkRegErrStatus, value);
    model.clear_errors(value[TrkNumErr-1:0]);
  endtask

  task check_queues_empty();
    bit [31:0] value;
    reg_read(TrkRegQueueStatus, value);
    if (value !== 32'h0002_0000)
      fail($sformatf("QUEUE_STATUS 0x%08h at the end, expected both queues empty", value));
  endtask

  // Reset and forget what the engine forgets
  task reset_pulse(int cycles);
    #0.7;
    ctrl.rst_n <= 1'b0;
    repeat (cycles) @(posedge ctrl.clk);
    #0.9;
    ctrl.rst_n <= 1'b1;
  endtask

  function void forget_state();
    source.flush();
    jobs.delete();
    model.reset();
    last_push_cycle = cycle;
  endfunction

  task begin_test();
    note($sformatf("test %s seed %0d", test_name, seed));
    apb.idle_max = $urandom_range(0, 3);
  endtask

  task end_test();
    lkp_drive = 1'b0;
    drain();
    wait_cycles(8);
    check_queues_empty();
    if (source.idle() && source.vif.tready !== 1'b0)
      fail("s_axis_tready high with no job outstanding");
    check_errors();
    check_all_contexts();
    note($sformatf("%0d records, %0d context checks, %0d lookups (%0d with error, %0d stalled)",
                   records, context_checks, lookup_count, lookup_errors, lookup_stalls));
    note($sformatf("%0d estimator context writes compared with the model", context_writes));
    for (int status = 0; status < 8; status++)
    if (status_count[status] != 0) note($sformatf("  %-12s %0d", StatusNames[status],
                                                  status_count[status]));
    for (int planes = 1; planes <= 3; planes++)
    if (planes_count[planes] != 0) note($sformatf("  %0d-plane frames %0d", planes,
                                                  planes_count[planes]));
  endtask

endclass
