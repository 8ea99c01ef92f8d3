// =============================================================================
// nyl_trk_tb_tests_spec.svh
// Statuses, measurement pages and table port meets
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================

// Status that the model gives a page on its context as the context stands.
// No job on that context may be outstanding.
function automatic nyl_trk_status_e predicted_status(nyl_trk_env env, nyl_trk_job_t job,
                                                     const ref nyl_trk_beat_t beats[$]);
  nyl_trk_page_t page;
  nyl_trk_cpl_t  cpl;
  nyl_trk_ctx_t  word;
  bit            write;
  page = nyl_trk_count(job, beats);
  env.model.estimator.run(page, env.model.context_read(int'(job.ctx)), cpl, word, write);
  return cpl.status;
endfunction

// Pages are drawn until the model gives the wanted status
function automatic bit status_page(nyl_trk_env env, int ctx, int planes, int cols,
                                   nyl_trk_status_e wanted, output nyl_trk_job_t job,
                                   output nyl_trk_beat_t beats[$]);
  for (int attempt = 0; attempt < 300; attempt++) begin
    real sign;
    int  direction;
    real optimum;
    real spread;
    real rate;
    int  outer;
    job = env.random_job(ctx, planes, cols);
    job.update = wanted != TrkNoUpdate;
    if (env.word_known[ctx]) job.read_offset = nyl_trk_round_offset(env.model.words[ctx].offset);
    direction = (env.random.uniform() < 0.5) ? -1 : 1;
    sign = real'(direction);
    optimum = real'(int'(job.read_offset));
    case (wanted)
      // Levels close together, far inside the gap between the distributions
      TrkClean: begin
        for (int level = 0; level < TrkSoftLevels; level++)
          job.soft_offset[level] = nyl_trk_dac_t'((level < TrkHardLevel) ? level - 3 : level - 2);
        spread = 1.5 + env.random.uniform();
        rate = 1.0e-9;
      end
      // Optimum beyond the outer level on one side
      TrkOneSided: begin
        outer = 0;
        for (int level = 0; level < TrkLevels; level++)
          if (nyl_trk_level_used(planes, level) &&
              nyl_trk_level_offset(job, level) * direction > outer)
            outer = nyl_trk_level_offset(job, level) * direction;
        optimum += sign * (real'(outer) + 2.0 + 6.0 * env.random.uniform());
        spread = 1.0 + env.random.uniform();
        rate = 1.0e-3;
      end
      default: begin
        optimum += sign * (1.0 + 3.0 * env.random.uniform());
        spread = 1.5 + 2.0 * env.random.uniform();
        rate = 1.5e-2;
      end
    endcase
    env.draw_page(job, optimum, spread, rate, beats);
    if (predicted_status(env, job, beats) == wanted) return 1'b1;
  end
  return 1'b0;
endfunction

// Submit, send and pop one job, with its status checked besides its record
task automatic status_job(nyl_trk_env env, nyl_trk_job_t job, nyl_trk_beat_t beats[$],
                          nyl_trk_status_e wanted, output nyl_trk_cpl_t got);
  nyl_trk_tb_job item;
  bit popped;
  got = '0;
  env.submit(job, env.new_tag(), item);
  if (item == null) begin
    fail($sformatf("job for status %s refused", StatusNames[wanted]));
    return;
  end
  env.send(item, beats);
  forever begin
    env.pop_record(popped, got);
    if (popped) break;
    env.wait_cycles(4);
  end
  if (got.status != wanted)
    fail($sformatf("tag %0d ends %s, expected %s", item.job.tag, StatusNames[got.status],
                   StatusNames[wanted]));
endtask

// The same job and page again on the same word, with a frame without gaps.
// Returns once the first beat is taken, with the TLAST cycle that follows.
task automatic replay_job(nyl_trk_env env, nyl_trk_job_t job, const ref nyl_trk_beat_t beats[$],
                          input nyl_trk_ctx_t word, output nyl_trk_tb_job item,
                          output longint unsigned reference);
  nyl_trk_frame frame;
  reference = 0;
  env.ctx_write(int'(job.ctx), word);
  env.submit(job, env.new_tag(), item);
  if (item == null) begin
    fail("replayed job refused");
    return;
  end
  frame = env.frame_for(item, beats);
  frame.no_gaps = 1'b1;
  env.source.push(frame);
  while (frame.accepted == 0) @(posedge env.ctrl.clk);
  reference = frame.first_cycle + frame.beats.size() - 1;
endtask

// Record popped and its push, read grant and context write cycles
task automatic replay_record(nyl_trk_env env, nyl_trk_tb_job item, longint unsigned reference,
                             output longint unsigned grant, output nyl_trk_cpl_t got);
  bit popped;
  forever begin
    env.pop_record(popped, got);
    if (popped) break;
    env.wait_cycles(4);
  end
  grant = 0;
  foreach (grant_cycles[index])
  if (grant_cycles[index] > reference && grant_cycles[index] <= item.push_cycle && grant == 0)
    grant = grant_cycles[index];
endtask

function automatic longint unsigned first_at_or_after(const ref longint unsigned cycles[$],
                                                      input longint unsigned from);
  foreach (cycles[index]) if (cycles[index] >= from) return cycles[index];
  return 0;
endfunction

function automatic longint unsigned landing_cycle(int ctx, nyl_trk_ctx_t word,
                                                  longint unsigned from);
  foreach (table_write_log[index])
  if (table_write_log[index].ctx == ctx && table_write_log[index].word == word &&
      table_write_log[index].cycle >= from)
    return table_write_log[index].cycle;
  return 0;
endfunction

// Word with wide limits, so that an update is never clipped
function automatic nyl_trk_ctx_t open_context(nyl_trk_env env);
  nyl_trk_ctx_t word;
  word = env.random_context();
  word.lower = -8'sd120;
  word.upper = 8'sd120;
  word.offset = 12'($urandom_range(0, 320) - 160);
  word.max_step = 8'd255;
  word.gain = 3'($urandom_range(0, 2));
  return word;
endfunction

// =============================================================================
// Every status on demand
// =============================================================================

// Each page is drawn so that the model gives the wanted status, and the
// record must carry that status as well as equal the model's. The abort
// cut-off is placed from the measured write cycle of the same job.
task automatic test_statuses(nyl_trk_env env);
  nyl_trk_status_e computed[4] = '{TrkUpdated, TrkClean, TrkOneSided, TrkNoUpdate};
  int seen[8];
  lookups_on(40, 0, 7);
  foreach (seen[index]) seen[index] = 0;

  // Statuses from the estimate
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    env.ctx_write(planes, open_context(env));
    foreach (computed[index]) begin
      nyl_trk_job_t job;
      nyl_trk_beat_t beats[$];
      nyl_trk_cpl_t got;
      if (!status_page(env, planes, planes, $urandom_range(4, 24), computed[index], job, beats))
      begin
        fail($sformatf("no %0d-plane page drawn with status %s", planes,
                       StatusNames[computed[index]]));
        continue;
      end
      status_job(env, job, beats, computed[index], got);
      seen[got.status]++;
    end
  end

  // Context never written, since reset cleared every valid flag
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_cpl_t got;
    int ctx;
    ctx = 200 + planes;
    if (env.model.valid[ctx]) fail($sformatf("context %0d valid before any write", ctx));
    job = env.random_job(ctx, planes, $urandom_range(1, 16));
    env.random_page(job, 4, beats);
    status_job(env, job, beats, TrkNoContext, got);
    seen[got.status]++;
  end

  // Parity fault injected in the word, then repaired by a write
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_cpl_t got;
    int ctx;
    ctx = 10 + planes;
    env.ctx_write(ctx, open_context(env));
    env.corrupt(ctx, $urandom_range(0, TrkCtxWordW));
    job = env.random_job(ctx, planes, $urandom_range(1, 16));
    env.random_page(job, 4, beats);
    status_job(env, job, beats, TrkParityError, got);
    seen[got.status]++;
    env.check_context(ctx);
    env.ctx_write(ctx, open_context(env));
  end

  // Frames one beat short and one beat long
  for (int kind = 0; kind < 2; kind++) begin
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_cpl_t got;
    job = env.random_job(1, 1 + kind, $urandom_range(2, 16));
    env.random_page(job, 4, beats);
    if (kind == 0) void'(beats.pop_back());
    else beats.push_back(beats[0]);
    status_job(env, job, beats, TrkInputError, got);
    seen[got.status]++;
  end

  // Aborted before its frame
  begin
    nyl_trk_tb_job item;
    nyl_trk_cpl_t got;
    bit popped;
    env.submit(env.random_job(1, 2, 8), env.new_tag(), item);
    env.abort();
    do env.pop_record(popped, got); while (!popped);
    if (got.status != TrkAborted)
      fail($sformatf("job aborted before its frame ends %s", StatusNames[got.status]));
    seen[got.status]++;
  end

  // Abort in the cycle of the context write and in the cycle before
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_ctx_t word;
    nyl_trk_tb_job item;
    nyl_trk_cpl_t got;
    longint unsigned reference;
    longint unsigned grant;
    longint unsigned write_offset;
    word = open_context(env);
    env.ctx_write(5, word);
    if (!status_page(env, 5, planes, 16, TrkUpdated, job, beats)) begin
      fail($sformatf("no %0d-plane page drawn with status UPDATED", planes));
      continue;
    end
    replay_job(env, job, beats, word, item, reference);
    replay_record(env, item, reference, grant, got);
    write_offset = item.write_cycle - reference;
    if (got.status != TrkUpdated || item.write_cycle == 0) begin
      fail($sformatf("replayed %0d-plane job ends %s", planes, StatusNames[got.status]));
      continue;
    end
    for (int shift = 0; shift >= -1; shift--) begin
      longint unsigned abort_cycle;
      replay_job(env, job, beats, word, item, reference);
      env.abort(reference + write_offset + longint'(shift));
      abort_cycle = env.apb.access_cycle;
      replay_record(env, item, reference, grant, got);
      seen[got.status]++;
      if (shift == 0 && (got.status != TrkUpdated || item.write_cycle != abort_cycle))
        fail($sformatf("abort in the write cycle %0d: tag %0d ends %s, write in cycle %0d",
                       abort_cycle, item.job.tag, StatusNames[got.status], item.write_cycle));
      if (shift == -1 && got.status != TrkAborted)
        fail($sformatf("abort in the cycle before the write: tag %0d ends %s", item.job.tag,
                       StatusNames[got.status]));
      env.check_context(5);
    end
  end

  for (int status = 0; status < 8; status++) begin
    note($sformatf("status %-12s %0d records", StatusNames[status], seen[status]));
    if (seen[status] == 0) fail($sformatf("no record with status %s", StatusNames[status]));
  end
endtask

// =============================================================================
// Pages of the tracking measurement
// =============================================================================

// Conditions of make trk-measure (verification specification, section 2.2)
localparam real MeasureSigma     = 16.0;
localparam real MeasureRate      = 1.0e-3;
localparam real MeasureSigmaLow  = 0.8;
localparam real MeasureSigmaHigh = 1.25;
localparam real MeasureSpacing   = 0.4;
localparam int  MeasureCols      = 128;
localparam int  MeasureGain      = 1;
localparam int  MeasureMaxStep   = 128;
localparam int  MeasureMinErr    = 4;
localparam int  MeasureRuns      = 8;

// Runs of the measurement in its order: planes, pages, seed, ones fraction,
// and whether the context starts at the optimum
function automatic void measure_run(int run, output int planes, output int pages,
                                    output int unsigned seed, output real ones,
                                    output bit skewed);
  case (run)
    0: begin planes = 1; pages = 12; seed = 101; ones = 0.5; skewed = 1'b0; end
    1: begin planes = 3; pages = 4;  seed = 102; ones = 0.5; skewed = 1'b0; end
    2: begin planes = 1; pages = 12; seed = 201; ones = 1.0; skewed = 1'b1; end
    3: begin planes = 1; pages = 12; seed = 202; ones = 0.0; skewed = 1'b1; end
    4: begin planes = 1; pages = 12; seed = 203; ones = 0.9; skewed = 1'b1; end
    5: begin planes = 3; pages = 12; seed = 204; ones = 1.0; skewed = 1'b1; end
    6: begin planes = 3; pages = 12; seed = 205; ones = 0.0; skewed = 1'b1; end
    default: begin planes = 3; pages = 12; seed = 206; ones = 0.9; skewed = 1'b1; end
  endcase
endfunction

function automatic nyl_trk_job_t measure_job(int ctx, int planes, nyl_trk_dac_t read_offset);
  nyl_trk_job_t job;
  job = '0;
  job.ctx = TrkCtxW'(ctx);
  job.planes = TrkPlanesW'(planes);
  job.cols = TrkColW'(MeasureCols);
  job.update = 1'b1;
  job.read_offset = read_offset;
  job.min_err = TrkMinErrW'(MeasureMinErr);
  for (int level = 0; level < TrkLevels; level++)
    if (level != TrkHardLevel)
      job.soft_offset[(level < TrkHardLevel) ? level : level - 1] = TrkDacW'(int'($floor(
          real'(level - int'(TrkHardLevel)) * MeasureSpacing * MeasureSigma + 0.5)));
  return job;
endfunction

function automatic nyl_trk_ctx_t measure_context(int offset);
  nyl_trk_ctx_t word;
  word = '0;
  word.lower = -8'sd128;
  word.upper = 8'sd127;
  word.offset = TrkOffsetW'(offset);
  word.gain = TrkGainW'(MeasureGain);
  word.sigma = TrkSigmaW'(int'(MeasureSigma * 16.0));
  word.max_step = TrkStepW'(MeasureMaxStep);
  return word;
endfunction

// Every run of the measurement is replayed on a model of its own with the
// measurement's seeds, so its pages are the measurement's. The sampled
// contexts of each run also go through the engine, each page read at the
// level that the context's lookup gives.
task automatic test_measure_pages(nyl_trk_env env);
  int first;
  int sampled_pages;
  first = env.seed % 4;
  env.source.gap_percent = 0;
  sampled_pages = 0;
  for (int run = 0; run < MeasureRuns; run++) begin
    nyl_trk_engine_model shadow;
    nyl_trk_page_model page_model;
    nyl_trk_random random;
    int planes;
    int pages;
    int unsigned seed;
    real ones;
    bit skewed;
    int samples;
    measure_run(run, planes, pages, seed, ones, skewed);
    samples = skewed ? env.count(1) : env.count(2);
    random = new(seed);
    page_model = new(random);
    shadow = new();
    for (int trial = 0; trial < first + samples; trial++) begin
      real sigma;
      real drift;
      real zero_mean;
      real one_mean;
      int ctx;
      bit sampled;
      nyl_trk_ctx_t word;
      sigma = MeasureSigma * (MeasureSigmaLow + (MeasureSigmaHigh - MeasureSigmaLow) *
                              random.uniform());
      drift = sigma * (2.0 * random.uniform() - 1.0);
      nyl_trk_page_model::place(sigma, drift, MeasureRate, zero_mean, one_mean);
      page_model.set(zero_mean, one_mean, sigma);
      page_model.ones_fraction = ones;
      ctx = skewed ? trial : trial % TrkContexts;
      word = measure_context(skewed ? int'($floor(16.0 * page_model.optimum() + 0.5)) : 0);
      shadow.context_write(ctx, word);
      sampled = trial >= first;
      if (sampled) begin
        env.ctx_write(ctx, word);
        lookups_on(100, ctx, ctx);
      end

      for (int page = 0; page < pages; page++) begin
        nyl_trk_job_t job;
        nyl_trk_beat_t beats[$];
        nyl_trk_cpl_t expected;
        nyl_trk_cpl_t got;
        nyl_trk_dac_t level;
        nyl_trk_dac_t engine_level;
        bit error;
        shadow.lookup(ctx, level, error);
        if (error) fail($sformatf("measurement lookup of context %0d failed", ctx));
        job = measure_job(ctx, planes, level);
        page_model.read(job, beats);
        job.tag = 8'(page);
        if (shadow.submit(job, job.tag) != TrkSubmitAccepted)
          fail("measurement job refused by the model");
        shadow.frame(TrkFrameCounted, nyl_trk_count(job, beats));
        if (!shadow.complete(expected) || !shadow.pop()) fail("measurement job not completed");
        if (!sampled) continue;

        env.model.lookup(ctx, engine_level, error);
        if (engine_level !== level)
          fail($sformatf("context %0d looks up %0d in the engine's model, %0d in the replay", ctx,
                         engine_level, level));
        status_job(env, job, beats, nyl_trk_status_e'(expected.status), got);
        expected.tag = got.tag;
        if (got !== expected)
          fail($sformatf("run %0d context %0d page %0d differs from the measurement's record",
                         run, ctx, page));
        env.check_context(ctx);
        sampled_pages++;
      end
    end
    note($sformatf("measurement run %0d (%0d planes, seed %0d): contexts %0d to %0d sampled",
                   run, planes, seed, first, first + samples - 1));
  end
  note($sformatf("%0d measurement pages through the engine", sampled_pages));
endtask

// =============================================================================
// APB write to another context at the estimator's write
// =============================================================================

// The landing of an APB write to context 4 is swept over the cycle in which
// the estimator writes context 1. A write lands a fixed number of cycles
// after its command, one cycle later when it meets the estimator's write.
// Lookups of context 4 in every cycle meet each landing.
task automatic test_write_meet(nyl_trk_env env);
  nyl_trk_job_t job;
  nyl_trk_beat_t beats[$];
  nyl_trk_ctx_t word;
  nyl_trk_ctx_t written;
  nyl_trk_tb_job item;
  nyl_trk_cpl_t got;
  longint unsigned reference;
  longint unsigned grant;
  longint unsigned land;
  longint unsigned write_offset;
  int latency;
  int meets;
  int lookup_meets;
  bit refused;

  env.source.gap_percent = 0;
  env.ctx_write(4, open_context(env));
  lookups_on(100, 4, 4);
  lookup_logging = 1'b1;

  // Landing latency with the estimator idle
  begin
    longint unsigned access;
    written = open_context(env);
    env.fw.get();
    env.ctx_command(4, 1'b1, written, 0, 0, refused);
    access = env.apb.access_cycle;
    env.ctx_wait(1'b0, 4);
    env.fw.put();
    env.model.context_write(4, written);
    land = landing_cycle(4, written, access);
    latency = int'(land - access);
    if (land == 0) fail("APB context write never landed");
  end
  note($sformatf("APB context write lands %0d cycles after its access cycle", latency));

  meets = 0;
  lookup_meets = 0;
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    word = open_context(env);
    env.ctx_write(1, word);
    if (!status_page(env, 1, planes, 16, TrkUpdated, job, beats)) begin
      fail($sformatf("no %0d-plane page drawn with status UPDATED", planes));
      continue;
    end
    replay_job(env, job, beats, word, item, reference);
    replay_record(env, item, reference, grant, got);
    write_offset = item.write_cycle - reference;

    for (int shift = -3; shift <= 3; shift++) begin
      longint unsigned access;
      longint unsigned expected;
      written = open_context(env);
      replay_job(env, job, beats, word, item, reference);
      env.fw.get();
      env.reg_write(TrkRegCtxWdata0, 32'(written[TrkCtxLowW-1:0]));
      env.reg_write(TrkRegCtxWdata1, 32'(written[TrkCtxWordW-1:TrkCtxLowW]));
      env.apb.write(TrkRegCtxCmd, {23'h0, 1'b1, 8'd4}, refused, 4'hF,
                    reference + write_offset + longint'(shift) - longint'(latency));
      access = env.apb.access_cycle;
      if (refused) fail("context write refused with no command in progress");
      env.ctx_wait(1'b0, 4);
      env.fw.put();
      env.model.context_write(4, written);
      replay_record(env, item, reference, grant, got);

      land = landing_cycle(4, written, access);
      expected = access + longint'(latency);
      if (item.write_cycle == expected) begin
        expected++;
        meets++;
      end
      if (land != expected)
        fail($sformatf("APB write of cycle %0d landed in cycle %0d, expected %0d (estimator write in cycle %0d)",
                       access, land, expected, item.write_cycle));
      foreach (accept_log[index])
      if (accept_log[index].cycle == land && accept_log[index].ctx == 4) lookup_meets++;
      accept_log.delete();
    end
  end
  lookup_logging = 1'b0;
  note($sformatf("%0d APB writes met an estimator write, %0d lookups met a landing", meets,
                 lookup_meets));
  if (meets == 0) fail("no APB write met an estimator write");
  if (lookup_meets == 0) fail("no lookup was accepted in the cycle of an APB write landing");
endtask

// =============================================================================
// APB read command around the estimator's read and write
// =============================================================================

// A read command of the job's context is swept from before the estimator's
// grant to after its write, with lookups of that context in every cycle. The
// read returns the word as of its table read, the cycle before its done, and
// is done within 4 cycles of its access cycle. When the estimator takes the
// port first the read comes one cycle later, and no lookup is accepted in
// either cycle.
task automatic test_read_meet(nyl_trk_env env);
  int read_latency;
  int meets;
  int cases;
  int new_words;
  env.source.gap_percent = 0;
  lookups_on(100, 2, 2);
  lookup_logging = 1'b1;

  // Read latency with the estimator idle
  begin
    longint unsigned access;
    longint unsigned command;
    bit refused;
    env.ctx_write(2, open_context(env));
    env.fw.get();
    env.ctx_command(2, 1'b0, '0, 0, 0, refused);
    access = env.apb.access_cycle;
    env.ctx_wait(1'b1, 2);
    env.fw.put();
    command = first_at_or_after(command_cycles, access);
    read_latency = 0;
    foreach (done_cycles[index]) if (done_cycles[index] > command && read_latency == 0)
      read_latency = int'(done_cycles[index] - command);
    note($sformatf("APB context read done %0d cycles after its command", read_latency));
  end

  meets = 0;
  cases = 0;
  new_words = 0;
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_ctx_t word;
    nyl_trk_tb_job item;
    nyl_trk_cpl_t got;
    longint unsigned reference;
    longint unsigned grant;
    longint unsigned grant_offset;
    longint unsigned write_offset;
    word = open_context(env);
    env.ctx_write(2, word);
    if (!status_page(env, 2, planes, 16, TrkUpdated, job, beats)) begin
      fail($sformatf("no %0d-plane page drawn with status UPDATED", planes));
      continue;
    end
    replay_job(env, job, beats, word, item, reference);
    replay_record(env, item, reference, grant, got);
    grant_offset = grant - reference;
    write_offset = item.write_cycle - reference;

    for (longint shift = longint'(grant_offset) - 4; shift <= longint'(write_offset) + 2;
         shift++) begin
      longint unsigned access;
      longint unsigned command;
      longint unsigned done;
      bit [31:0] status;
      bit [31:0] low;
      bit [31:0] high;
      nyl_trk_ctx_t read_word;
      nyl_trk_ctx_t expected;
      bit refused;
      replay_job(env, job, beats, word, item, reference);
      env.fw.get();
      env.apb.write(TrkRegCtxCmd, {23'h0, 1'b0, 8'd2}, refused, 4'hF,
                    longint'(reference) + shift);
      access = env.apb.access_cycle;
      if (refused) fail("context read refused with no command in progress");

      // Busy clear in a read set up 4 cycles after the access cycle
      env.apb.read(TrkRegCtxStatus, status, refused, access + 5);
      if (refused || env.apb.setup_cycle != access + 4)
        fail($sformatf("CTX_STATUS read set up in cycle %0d, pslverr %0b", env.apb.setup_cycle,
                       refused));
      if (status[0]) fail($sformatf("context read of cycle %0d busy 4 cycles later", access));
      env.reg_read(TrkRegCtxRdata0, low);
      env.reg_read(TrkRegCtxRdata1, high);
      env.reg_read(TrkRegCtxStatus, status);
      env.fw.put();
      read_word = {high, low[TrkCtxLowW-1:0]};
      replay_record(env, item, reference, grant, got);
      cases++;

      command = first_at_or_after(command_cycles, access);
      done = first_at_or_after(done_cycles, command + 1);
      expected = (item.write_cycle != 0 && item.write_cycle <= done - 1) ?
          item.write_word : word;
      if (expected == item.write_word) new_words++;
      if (read_word !== expected || status[2:1] != 2'b00 || status[15:8] != 8'd2)
        fail($sformatf("context read with access in cycle %0d, done in %0d, estimator write in %0d: word 0x%016h status 0x%08h, expected 0x%016h",
                       access, done, item.write_cycle, read_word, status, expected));
      if (int'(done - command) == read_latency + 1) begin
        meets++;
        if (grant != done - 2)
          fail($sformatf("context read done in cycle %0d was delayed with the estimator's grant in cycle %0d",
                         done, grant));
        foreach (accept_log[index])
        if (accept_log[index].cycle == grant || accept_log[index].cycle == done - 1)
          fail($sformatf("lookup accepted in cycle %0d, a cycle of a table read",
                         accept_log[index].cycle));
      end else if (int'(done - command) != read_latency) begin
        fail($sformatf("context read done %0d cycles after its command, expected %0d or %0d",
                       done - command, read_latency, read_latency + 1));
      end
      accept_log.delete();
    end
  end
  lookup_logging = 1'b0;
  note($sformatf("%0d context reads, %0d met the estimator's read, %0d returned the job's word",
                 cases, meets, new_words));
  if (meets == 0) fail("no APB context read met the estimator's read");
  if (new_words == 0 || new_words == cases) fail("the reads did not straddle the estimator's write");
endtask

// =============================================================================
// Abort sweep of one- and two-plane jobs
// =============================================================================

// As abort_sweep, whose job has three planes, with the shorter estimator jobs
// of one and two planes. Only the contexts of the case are read after each
// case.
task automatic test_abort_planes(nyl_trk_env env);
  init_contexts(env, 1, 3);
  init_contexts(env, 15, 15);
  env.source.gap_percent = 0;
  for (int planes = 1; planes <= 2; planes++) begin
    for (int variant = 0; variant < 2; variant++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int late_runs;
        int offset;
        late_runs = 0;
        for (offset = (variant == 0) ? -6 : 0; offset < env.count(150) && late_runs < 3;
             offset++) begin
          bit late;
          abort_case(env, variant, kind == 0, offset, late, planes, 1'b0);
          late_runs = late ? late_runs + 1 : 0;
        end
        note($sformatf("abort sweep %0d planes variant %0d update %0b: offsets up to %0d",
                       planes, variant, kind == 0, offset - 1));
        if (late_runs < 3)
          fail("abort sweep ended before the job's record came ahead of the abort");
      end
    end
  end
  env.check_errors();
endtask

// =============================================================================
// Random backpressure
// =============================================================================

// Random jobs in phases, each with its own pop rate, stream gaps and APB
// idle cycles, and pauses of the firmware that let the completion queue fill
// so that the estimator waits and s_axis_tready holds frames back
task automatic test_backpressure(nyl_trk_env env);
  longint unsigned held_before;
  int full_seen;
  lookups_on(50, 0, 15);
  init_contexts(env, 0, 15);
  held_before = tready_held_cycles;
  full_seen = 0;
  for (int phase = 0; phase < env.count(16); phase++) begin
    int pop_percent;
    int pause_percent;
    pop_percent = $urandom_range(0, 100);
    pause_percent = $urandom_range(0, 30);
    env.source.gap_percent = $urandom_range(0, 50);
    env.apb.idle_max = $urandom_range(0, 6);
    for (int index = 0; index < $urandom_range(8, 24); index++) begin
      bit [31:0] status;
      int cols;
      cols = ($urandom_range(7) == 0) ? $urandom_range(1, TrkMaxCols) : $urandom_range(1, 24);
      env.random_traffic_job($urandom_range(0, 15), $urandom_range(1, 3), cols,
                             $urandom_range(0, 12));
      if ($urandom_range(99) < pause_percent) env.wait_cycles($urandom_range(20, 400));
      if ($urandom_range(99) < pop_percent) env.pop_record_any();
      env.reg_read(TrkRegQueueStatus, status);
      if (status[11:8] == 4'(TrkCplDepth) && status[3:0] != 0) full_seen++;
    end
  end
  env.apb.idle_max = 2;
  note($sformatf("completion queue seen full %0d times, %0d beats held by s_axis_tready",
                 full_seen, tready_held_cycles - held_before));
  if (full_seen == 0) fail("the completion queue was never seen full with jobs outstanding");
  if (tready_held_cycles == held_before) fail("s_axis_tready never held a beat back");
endtask

// =============================================================================
// Submit during a discarded frame, refused aborts
// =============================================================================

// An abort in the middle of a frame is followed by a submit while the rest
// of that frame is still being discarded. The new job is not aborted and
// takes the next frame. A frame sent after its job was aborted waits with
// s_axis_tready low, because no job is offered, and is discarded for its tag
// once the next job is offered. An ABORT write with a strobe clear is refused
// and aborts nothing.
task automatic test_abort_resubmit(nyl_trk_env env);
  init_contexts(env, 0, 3);
  lookups_on(30, 0, 3);
  env.source.gap_percent = 0;
  for (int round = 0; round < env.count(6); round++) begin
    nyl_trk_tb_job kept;
    nyl_trk_tb_job first;
    nyl_trk_tb_job second;
    nyl_trk_beat_t beats[$];
    nyl_trk_frame frame;
    longint unsigned tlast;
    bit [3:0] strobes;

    // Refused abort while a job is outstanding
    drifted_job(env, round % 4, 1 + round % 3, $urandom_range(4, 24), 2.0, 1'b1, kept, beats);
    env.send(kept, beats);
    do strobes = 4'($urandom); while (strobes == 4'hF);
    env.reg_write(TrkRegAbort, $urandom, 1'b1, strobes);
    env.drain();
    env.check_errors();

    // Abort in mid-frame, then a submit before its TLAST
    drifted_job(env, round % 4, 1 + round % 3, 40, 2.0, 1'b1, first, beats);
    frame = env.frame_for(first, beats);
    frame.no_gaps = 1'b1;
    env.source.push(frame);
    while (frame.accepted == 0) @(posedge env.ctrl.clk);
    tlast = frame.first_cycle + frame.beats.size() - 1;
    env.abort(frame.first_cycle + 4 + $urandom_range(0, 8));
    beats.delete();
    drifted_job(env, (round + 1) % 4, 1 + (round + 1) % 3, $urandom_range(2, 12), 2.0, 1'b1,
                second, beats);
    if (second.submit_cycle >= tlast)
      fail($sformatf("submit in cycle %0d came after the discarded frame's TLAST in cycle %0d",
                     second.submit_cycle, tlast));
    env.send(second, beats);
    env.drain();

    // Frame of a job aborted before it, then the next job
    drifted_job(env, round % 4, 1 + round % 3, $urandom_range(2, 12), 2.0, 1'b1, first, beats);
    env.abort();
    frame = new();
    frame.fill(int'(first.job.tag), beats);
    frame.no_gaps = 1'b1;
    env.source.push(frame);
    env.wait_cycles($urandom_range(4, 40));
    if (frame.accepted != 0) fail("frame of an aborted job taken with no job offered");
    beats.delete();
    drifted_job(env, (round + 2) % 4, 1 + (round + 2) % 3, $urandom_range(2, 12), 2.0, 1'b1,
                second, beats);
    env.model.errors[TrkErrUnknownFrame] = 1'b1;
    env.send(second, beats);
    env.drain();
    env.check_errors();
    if (env.status_count[TrkAborted] != 2 * (round + 1))
      fail($sformatf("%0d ABORTED records after %0d aborts", env.status_count[TrkAborted],
                     2 * (round + 1)));
  end
endtask

// =============================================================================
// Staged word rewritten under a held write, refused strobes
// =============================================================================

// A context write is held while the estimator owns its context, and the
// staged word is rewritten meanwhile. The word taken with the command must
// land. CTX_CMD and CPL_POP writes with a strobe clear are refused and
// change nothing.
task automatic test_wdata_held(nyl_trk_env env);
  env.source.gap_percent = 0;
  lookups_on(50, 1, 1);
  for (int planes = 1; planes <= TrkMaxPlanes; planes++) begin
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_ctx_t word;
    nyl_trk_ctx_t taken;
    nyl_trk_ctx_t staged;
    nyl_trk_tb_job item;
    nyl_trk_cpl_t got;
    longint unsigned reference;
    longint unsigned grant;
    longint unsigned grant_offset;
    longint unsigned rewrite_cycle;
    longint unsigned land;
    bit refused;
    word = open_context(env);
    env.ctx_write(1, word);
    if (!status_page(env, 1, planes, 16, TrkUpdated, job, beats)) begin
      fail($sformatf("no %0d-plane page drawn with status UPDATED", planes));
      continue;
    end
    replay_job(env, job, beats, word, item, reference);
    replay_record(env, item, reference, grant, got);
    grant_offset = grant - reference;

    taken = open_context(env);
    staged = open_context(env);
    if (planes == 1) staged[TrkCtxWordW-1:TrkCtxLowW] = taken[TrkCtxWordW-1:TrkCtxLowW];
    if (planes == 2) staged[TrkCtxLowW-1:0] = taken[TrkCtxLowW-1:0];
    replay_job(env, job, beats, word, item, reference);
    env.fw.get();
    env.reg_write(TrkRegCtxWdata0, 32'(taken[TrkCtxLowW-1:0]));
    env.reg_write(TrkRegCtxWdata1, 32'(taken[TrkCtxWordW-1:TrkCtxLowW]));
    env.apb.write(TrkRegCtxCmd, {23'h0, 1'b1, 8'd1}, refused, 4'hF,
                  reference + grant_offset + 1);
    if (refused) fail("context write refused with no command in progress");
    // A one-plane job holds its context too briefly for two rewrites
    env.apb.idle_max = 0;
    if (planes != 2) env.reg_write(TrkRegCtxWdata0, 32'(staged[TrkCtxLowW-1:0]));
    if (planes != 1) env.reg_write(TrkRegCtxWdata1, 32'(staged[TrkCtxWordW-1:TrkCtxLowW]));
    rewrite_cycle = env.apb.access_cycle;
    env.apb.idle_max = 2;
    env.ctx_wait(1'b0, 1);
    env.fw.put();
    replay_record(env, item, reference, grant, got);
    env.model.context_write(1, taken);

    land = landing_cycle(1, taken, reference);
    if (land == 0) fail("held context write never landed the word taken with its command");
    else if (land < rewrite_cycle)
      fail($sformatf("held write landed in cycle %0d, before the staged word was rewritten in cycle %0d",
                     land, rewrite_cycle));
    else if (land < item.push_cycle)
      fail($sformatf("write to a held context landed in cycle %0d, before the push in cycle %0d",
                     land, item.push_cycle));
    if (landing_cycle(1, staged, reference) != 0)
      fail("the rewritten staged word landed");
    env.check_context(1);
  end

  // Partial strobes
  begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    nyl_trk_cpl_t head_before;
    nyl_trk_cpl_t head_after;
    bit [31:0] status;
    longint unsigned access;
    env.reg_read(TrkRegCtxStatus, status);
    env.reg_write(TrkRegCtxCmd, {23'h0, 1'b1, 8'd7}, 1'b1, 4'h3);
    access = env.apb.access_cycle;
    env.model.errors[TrkErrBadAccess] = 1'b1;
    env.wait_cycles(8);
    env.reg_expect(TrkRegCtxStatus, status, "CTX_STATUS after a refused CTX_CMD");
    foreach (table_write_log[index])
    if (table_write_log[index].cycle >= access)
      fail($sformatf("table written in cycle %0d after a refused CTX_CMD",
                     table_write_log[index].cycle));
    drifted_job(env, 1, 2, 6, 2.0, 1'b1, item, beats);
    env.send(item, beats);
    env.peek_record(head_before);
    env.reg_write(TrkRegCplPop, $urandom, 1'b1, 4'h1);
    env.model.errors[TrkErrBadAccess] = 1'b1;
    env.peek_record(head_after);
    if (head_after !== head_before) fail("a CPL_POP with a strobe clear removed the head");
    env.drain();
    env.check_errors();
  end
endtask

// =============================================================================
// Page slots and the held page
// =============================================================================

// Cycles from a page take to its release, by plane count
localparam int ReleaseCycles[4] = '{0, 2, 6, 14};

// Jobs of one run in submit order and the frames sent for them
class nyl_trk_slot_run;
  int fillers;
  int planes[$];
  int cols[$];
  // Beats sent, 0 for the whole frame
  int lengths[$];
  nyl_trk_tb_job items[$];
  nyl_trk_frame frames[$];
  // A cycle with no page in the unit and no frame in progress
  longint unsigned start;
  longint unsigned abort_cycle;
  // Frames started before the first pop
  int taken;

  function void add(int job_planes, int job_cols, int length = 0);
    planes.push_back(job_planes);
    cols.push_back(job_cols);
    lengths.push_back(length);
  endfunction
endclass

class nyl_trk_slot_stats;
  string name;
  int runs;
  int frames;
  int two_waiting;
  int boundaries;
  int held_boundaries;
  int one_beat_boundaries;
  int ends_one_behind;
  int ends_two_behind;
  int releases;
  int pushed_first;
  int cut_pages;
  int worst_lost;
  int aborts;
  int abort_hits;
  int abort_held;
  int abort_held_second;
  int abort_alone;
  int stale_frames;
  // Release of a page whose frame was cut short judged
  bit judge_cut;

  function new(string group_name);
    name = group_name;
  endfunction
endclass

// Pages ended and not taken by the estimator after cycle at, counted from a
// cycle in which none waits
function automatic int pages_waiting(longint unsigned start, longint unsigned at);
  int waiting;
  waiting = 0;
  foreach (tlast_cycles[index])
  if (tlast_cycles[index] >= start && tlast_cycles[index] <= at) waiting++;
  foreach (page_take_cycles[index])
  if (page_take_cycles[index] >= start && page_take_cycles[index] <= at) waiting--;
  return waiting;
endfunction

// Slot 0 held after cycle at, from the last take to the first release after it
function automatic bit page_held(longint unsigned at);
  longint unsigned take;
  take = 0;
  foreach (page_take_cycles[index])
  if (page_take_cycles[index] <= at) take = page_take_cycles[index];
  if (take == 0) return 1'b0;
  foreach (page_release_cycles[index])
  if (page_release_cycles[index] > take && page_release_cycles[index] <= at) return 1'b0;
  return 1'b1;
endfunction

// TLAST cycle of a waiting page after cycle at, position 0 the oldest, or 0
function automatic longint unsigned waiting_end(longint unsigned start, longint unsigned at,
                                                int position);
  int taken;
  int ended;
  taken = 0;
  foreach (page_take_cycles[index])
  if (page_take_cycles[index] >= start && page_take_cycles[index] <= at) taken++;
  ended = 0;
  foreach (tlast_cycles[index])
  if (tlast_cycles[index] >= start && tlast_cycles[index] <= at) begin
    if (ended == taken + position) return tlast_cycles[index];
    ended++;
  end
  return 0;
endfunction

// A page sits in slot 1 after cycle at. Pages move into the slots in the
// cycle their counts are complete, 2 cycles after TLAST, and the oldest
// waiting page is in slot 0 unless the estimator holds it.
function automatic bit second_slot_full(longint unsigned start, longint unsigned at);
  longint unsigned ended;
  ended = waiting_end(start, at, page_held(at) ? 0 : 1);
  return ended != 0 && ended + 2 <= at;
endfunction

// Input ready rule between frames from the pages after the deciding cycle.
// For a shorter job with one page waiting the estimator must also be ready,
// which is not judged here.
function automatic bit slot_ready(bit long_job, int waiting, bit held);
  case (waiting)
    0:       return 1'b1;
    1:       return long_job || !held;
    2:       return long_job && !held;
    default: return 1'b0;
  endcase
endfunction

function automatic nyl_trk_slot_run slot_long_run(int fillers, int jobs);
  nyl_trk_slot_run run;
  run = new();
  run.fillers = fillers;
  for (int index = 0; index < jobs; index++)
    run.add($urandom_range(1, TrkMaxPlanes), ($urandom_range(1) == 0) ? LongFrameCols :
            $urandom_range(LongFrameCols + 1, 24));
  return run;
endfunction

// Fillers first, then every job submitted before the first frame, so that
// each frame finds its job offered
task automatic slot_start(nyl_trk_env env, nyl_trk_slot_run run, int sent);
  nyl_trk_beat_t pages[$][$];
  if (run.fillers != 0) fill_completions(env, 15, run.fillers);
  run.start = cycle;
  foreach (run.planes[index]) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    drifted_job(env, $urandom_range(0, 7), run.planes[index], run.cols[index],
                env.random.uniform() * 6.0 - 3.0, $urandom_range(7) != 0, item, beats);
    if (item == null) begin
      fail($sformatf("%s: job %0d refused", env.test_name, index));
      return;
    end
    if (run.lengths[index] != 0) beats = beats[0:run.lengths[index]-1];
    run.items.push_back(item);
    pages.push_back(beats);
  end
  for (int index = 0; index < sent; index++) begin
    nyl_trk_frame frame;
    nyl_trk_beat_t beats[$];
    beats = pages[index];
    frame = env.frame_for(run.items[index], beats);
    frame.no_gaps = 1'b1;
    env.source.push(frame);
    run.frames.push_back(frame);
  end
endtask

// Until no beat has been taken for 100 cycles
task automatic slot_settle(nyl_trk_env env, nyl_trk_slot_run run);
  longint unsigned beats;
  do begin
    beats = env.source.beats_accepted;
    env.wait_cycles(100);
  end while (env.source.beats_accepted != beats);
  run.taken = 0;
  foreach (run.frames[index]) if (run.frames[index].accepted != 0) run.taken++;
endtask

// The firmware pops late and then one record at a time with pauses, so the
// completion queue fills again behind the first pops
task automatic slot_release(nyl_trk_env env);
  env.wait_cycles($urandom_range(0, 200));
  repeat ($urandom_range(2, 6)) begin
    env.pop_record_any();
    env.wait_cycles($urandom_range(0, 80));
  end
  env.drain();
endtask

// Each page of a run without an abort is released 2, 6 or 14 cycles after
// its take, or in the cycle before its record push when that comes first. The
// page of a frame cut short is judged only where the stats ask for it.
function automatic void slot_check_releases(string label, nyl_trk_slot_run run,
                                            nyl_trk_slot_stats stats);
  longint unsigned takes[$];
  foreach (page_take_cycles[index])
  if (page_take_cycles[index] >= run.start && takes.size() < run.frames.size())
    takes.push_back(page_take_cycles[index]);
  if (takes.size() != run.frames.size()) begin
    fail($sformatf("%s: %0d page takes for %0d frames", label, takes.size(),
                   run.frames.size()));
    return;
  end
  foreach (takes[page]) begin
    nyl_trk_tb_job item;
    longint unsigned expected;
    longint unsigned push;
    longint unsigned released;
    item = run.items[page];
    expected = takes[page] + longint'(ReleaseCycles[item.job.planes]);
    push = 0;
    foreach (push_log[index])
    if (push == 0 && push_log[index].tag == item.job.tag && push_log[index].cycle > takes[page])
      push = push_log[index].cycle;
    if (item.page.input_error) begin
      stats.cut_pages++;
      if (!stats.judge_cut) continue;
    end
    if (push != 0 && push - 1 < expected) begin
      stats.pushed_first++;
      expected = push - 1;
    end
    released = 0;
    foreach (page_release_cycles[index])
    if (released == 0 && page_release_cycles[index] > takes[page])
      released = page_release_cycles[index];
    stats.releases++;
    if (released != expected)
      fail($sformatf("%s: page of tag %0d (%0d planes%s) taken in cycle %0d, released in cycle %0d, expected %0d, record pushed in cycle %0d",
                     label, item.job.tag, item.job.planes,
                     item.page.input_error ? ", cut short" : "", takes[page], released, expected,
                     push));
  end
endfunction

// Each frame is taken under the ready rule as decided in the cycle before
// its first beat. A frame of at least 16 columns after a TLAST beat is taken
// in the next cycle exactly when the rule allows it then, and never after a
// one-beat frame, whose own take cycle is the deciding one.
function automatic void slot_judge(string label, nyl_trk_slot_run run,
                                   nyl_trk_slot_stats stats, bit room);
  stats.runs++;
  if (run.abort_cycle == 0) slot_check_releases(label, run, stats);
  foreach (run.frames[index]) begin
    nyl_trk_frame frame;
    nyl_trk_frame previous;
    longint unsigned decided;
    longint unsigned complete;
    bit long_job;
    bit held;
    int waiting;
    int lost;

    frame = run.frames[index];
    if (frame.accepted == 0) continue;
    if (run.abort_cycle != 0 && frame.first_cycle >= run.abort_cycle) continue;
    long_job = run.items[index].job.cols >= LongFrameCols;

    // Take
    decided = frame.first_cycle - 1;
    waiting = pages_waiting(run.start, decided);
    held = page_held(decided);
    stats.frames++;
    if (long_job && waiting == 2) stats.two_waiting++;
    if (!slot_ready(long_job, waiting, held))
      fail($sformatf("%s: frame of tag %0d (%0d columns) taken in cycle %0d with %0d pages waiting%s",
                     label, run.items[index].job.tag, run.items[index].job.cols,
                     frame.first_cycle, waiting, held ? " and one held" : ""));
    if (run.abort_cycle == 0 && frame.last_cycle - frame.first_cycle + 1 != frame.beats.size())
      fail($sformatf("%s: frame of tag %0d took %0d cycles for %0d beats", label,
                     run.items[index].job.tag, frame.last_cycle - frame.first_cycle + 1,
                     frame.beats.size()));

    // Counts complete while slot 0 is held
    complete = frame.last_cycle + 2;
    if (frame.done && (run.abort_cycle == 0 || complete < run.abort_cycle) && page_held(complete))
    begin
      waiting = pages_waiting(run.start, complete);
      if (waiting == 1) stats.ends_one_behind++;
      if (waiting == 2) stats.ends_two_behind++;
    end

    // Boundary after the frame before
    if (index == 0 || !long_job) continue;
    previous = run.frames[index-1];
    if (!previous.done) continue;
    if (run.abort_cycle != 0 && previous.last_cycle + 1 >= run.abort_cycle) continue;
    lost = int'(frame.first_cycle - previous.last_cycle) - 1;
    if (previous.beats.size() == 1) begin
      stats.one_beat_boundaries++;
      if (lost == 0)
        fail($sformatf("%s: frame of tag %0d taken in the cycle after the one-beat frame of tag %0d",
                       label, run.items[index].job.tag, run.items[index-1].job.tag));
      continue;
    end
    waiting = pages_waiting(run.start, previous.last_cycle);
    held = page_held(previous.last_cycle);
    stats.boundaries++;
    if (waiting == 2 && held) stats.held_boundaries++;
    if (slot_ready(1'b1, waiting, held) && lost != 0)
      fail($sformatf("%s: frame of tag %0d lost %0d cycles after the TLAST of tag %0d in cycle %0d with %0d pages waiting%s",
                     label, run.items[index].job.tag, lost, run.items[index-1].job.tag,
                     previous.last_cycle, waiting, held ? " and one held" : " and none held"));
    if (room && run.items[index-1].job.cols >= LongFrameCols) begin
      if (lost > stats.worst_lost) stats.worst_lost = lost;
      if (lost > MaxBoundaryLoss)
        fail($sformatf("%s: %0d cycles lost between frames of tags %0d and %0d with room for every record, limit %0d",
                       label, lost, run.items[index-1].job.tag, run.items[index].job.tag,
                       MaxBoundaryLoss));
    end
  end
endfunction

// Eight records wait, so no record can be pushed and the frames stop once
// two pages wait behind a held one or three wait. The first three frames of
// jobs of at least 16 columns are always taken, and no more than four frames
// in all.
task automatic slot_stalled(nyl_trk_env env, string label, nyl_trk_slot_run run,
                            nyl_trk_slot_stats stats);
  slot_start(env, run, run.planes.size());
  slot_settle(env, run);
  if (run.fillers == TrkCplDepth) begin
    bit first_long;
    first_long = 1'b1;
    for (int index = 0; index < 3; index++)
      if (run.cols[index] < LongFrameCols) first_long = 1'b0;
    if (run.taken > 4 || (first_long && run.taken < 3))
      fail($sformatf("%s: %0d frames taken with the completion queue full", label, run.taken));
  end
  slot_release(env);
  slot_judge(label, run, stats, 1'b0);
endtask

// An abort placed from the first beat of the first frame, with the frames
// of all jobs or of those that the stall lets in sent. Two new jobs follow
// before any record is popped. A frame left unstarted belongs to a job that
// was taken without it, so it is dropped from the source rather than left to
// be discarded for its tag, which abort_resubmit covers.
task automatic slot_abort_case(nyl_trk_env env, nyl_trk_slot_run run, int sent, int offset,
                               nyl_trk_slot_stats stats);
  longint unsigned decided;
  bit counting;
  bit held;
  slot_start(env, run, sent);
  while (run.frames[0].accepted == 0) @(posedge env.ctrl.clk);
  run.abort_cycle = run.frames[0].first_cycle + longint'(offset);
  env.abort(run.abort_cycle);
  if (env.apb.access_cycle != run.abort_cycle)
    fail($sformatf("abort in cycle %0d, placed for cycle %0d", env.apb.access_cycle,
                   run.abort_cycle));

  // Frame in progress finishes, unstarted frames are dropped
  env.wait_cycles(4);
  while (!env.source.idle() && env.source.frames[0].accepted != 0) @(posedge env.ctrl.clk);
  if (!env.source.idle()) begin
    stats.stale_frames += env.source.frames.size();
    env.source.flush();
  end

  // Jobs behind the aborted pages
  for (int index = run.planes.size(); index < TrkJobDepth && index < run.planes.size() + 2;
       index++) begin
    nyl_trk_tb_job item;
    nyl_trk_beat_t beats[$];
    drifted_job(env, $urandom_range(0, 7), $urandom_range(1, TrkMaxPlanes),
                ($urandom_range(1) == 0) ? $urandom_range(1, 8) : $urandom_range(16, 24),
                env.random.uniform() * 6.0 - 3.0, 1'b1, item, beats);
    if (item == null) fail("job after the abort refused");
    else env.send(item, beats);
  end
  slot_release(env);

  // State of the unit in the abort cycle
  decided = run.abort_cycle - 1;
  counting = 1'b0;
  foreach (run.frames[index])
  if (run.frames[index].accepted != 0 && run.frames[index].first_cycle <= run.abort_cycle &&
      (!run.frames[index].done || run.frames[index].last_cycle >= run.abort_cycle))
    counting = 1'b1;
  held = page_held(decided);
  stats.aborts++;
  if (counting && pages_waiting(run.start, decided) >= 2) stats.abort_hits++;
  if (held) stats.abort_held++;
  if (held && second_slot_full(run.start, decided)) stats.abort_held_second++;
  if (held && run.fillers == 0 && run.planes.size() == 1) stats.abort_alone++;
  slot_judge("abort", run, stats, 1'b0);
  for (int ctx = 0; ctx < 8; ctx++) env.check_context(ctx);
  env.check_errors();
endtask

function automatic void slot_report(nyl_trk_slot_stats stats);
  note($sformatf("%s: %0d runs, %0d frames, %0d taken with two pages waiting, %0d boundaries judged, %0d with two waiting behind a held page, %0d after a one-beat frame, worst %0d cycles lost with room",
                 stats.name, stats.runs, stats.frames, stats.two_waiting, stats.boundaries,
                 stats.held_boundaries, stats.one_beat_boundaries, stats.worst_lost));
  note($sformatf("%s: %0d pages complete behind a held page alone, %0d with another waiting, %0d releases checked, %0d before the record push, %0d pages of frames cut short%s",
                 stats.name, stats.ends_one_behind, stats.ends_two_behind, stats.releases,
                 stats.pushed_first, stats.cut_pages, stats.judge_cut ? "" : " not judged"));
  if (stats.aborts != 0)
    note($sformatf("%s: %0d aborts, %0d with two pages waiting and a frame counted, %0d with a page held, %0d of them with slot 1 full, %0d with the held job alone, %0d unstarted frames dropped",
                   stats.name, stats.aborts, stats.abort_hits, stats.abort_held,
                   stats.abort_held_second, stats.abort_alone, stats.stale_frames));
endfunction

// Frames of jobs of at least 16 columns sent back to back while pages wait
// for the estimator and it holds slot 0: into a full completion queue,
// behind three-plane short frames, with frames that end on their first beat
// or early, behind a timed pop, and around aborts. Every record is compared
// with the model.
task automatic test_page_slots(nyl_trk_env env);
  nyl_trk_slot_stats stalled;
  nyl_trk_slot_stats behind;
  nyl_trk_slot_stats framing;
  nyl_trk_slot_stats timed;
  nyl_trk_slot_stats aborted;
  nyl_trk_slot_stats held;
  nyl_trk_slot_stats groups[$];
  int ends_one_behind;
  int ends_two_behind;
  int held_boundaries;
  int lead;

  init_contexts(env, 0, 7);
  init_contexts(env, 15, 15);
  lookups_on(30, 0, 7);
  env.source.gap_percent = 0;
  stalled = new("full completion queue");
  behind = new("behind three-plane short frames");
  framing = new("one-beat and early TLAST frames");
  timed = new("timed pop");
  aborted = new("abort around the last take");
  held = new("abort while a page is held");

  // Long frames into a full completion queue, or one that fills behind the
  // first frames
  for (int round = 0; round < env.count(6); round++) begin
    nyl_trk_slot_run run;
    run = slot_long_run((round < 4) ? TrkCplDepth : TrkCplDepth - 1 - round % 2,
                        $urandom_range(5, TrkJobDepth));
    slot_stalled(env, "stalled", run, stalled);
  end

  // Short three-plane frames ahead, with room for every record or into a
  // completion queue that fills behind them
  for (int round = 0; round < env.count(8); round++) begin
    nyl_trk_slot_run run;
    int shorts;
    shorts = $urandom_range(1, 3);
    run = new();
    run.fillers = (round % 2 == 0) ? 0 : TrkCplDepth - shorts - 1;
    for (int index = 0; index < shorts; index++) run.add(TrkMaxPlanes, $urandom_range(1, 3));
    run.add(1, LongFrameCols);
    while (run.planes.size() < TrkJobDepth)
      run.add($urandom_range(1, TrkMaxPlanes), ($urandom_range(1) == 0) ? LongFrameCols :
              $urandom_range(LongFrameCols + 1, 24));
    slot_start(env, run, run.planes.size());
    slot_settle(env, run);
    slot_release(env);
    slot_judge("behind", run, behind, run.fillers == 0);
  end

  // A one-beat or early TLAST frame as the third or fourth, of a job of at
  // least 16 columns or of a shorter job
  for (int round = 0; round < env.count(8); round++) begin
    nyl_trk_slot_run run;
    int place;
    int cols;
    int planes;
    place = 2 + (round / 4) % 2;
    run = slot_long_run(TrkCplDepth, place);
    cols = (round % 4 < 2) ? $urandom_range(LongFrameCols, 24) : $urandom_range(1, 15);
    planes = $urandom_range(1, TrkMaxPlanes);
    run.add(planes, cols, (round % 2 == 0) ? 1 : $urandom_range(2, cols * (1 + planes) - 1));
    while (run.planes.size() < 6)
      run.add($urandom_range(1, TrkMaxPlanes), $urandom_range(LongFrameCols, 24));
    slot_stalled(env, "framing", run, framing);
  end

  // With the completion queue full, one pop lets the estimator finish a
  // one-plane page and take the three-plane page behind it. The pop is
  // placed so that this take falls within the 14 cycles before the TLAST
  // beat of the fourth frame, so the fifth frame meets two pages waiting
  // behind the held one. The pop's lead is measured in each round for the
  // next.
  lead = 16;
  for (int round = 0; round < env.count(8); round++) begin
    nyl_trk_slot_run run;
    longint unsigned tlast;
    longint unsigned at;
    bit popped;
    nyl_trk_cpl_t got;
    run = new();
    run.fillers = TrkCplDepth;
    run.add(1, LongFrameCols);
    run.add(TrkMaxPlanes, $urandom_range(LongFrameCols, 24));
    repeat (4) run.add($urandom_range(1, TrkMaxPlanes), $urandom_range(LongFrameCols, 24));
    slot_start(env, run, run.planes.size());
    while (run.frames[2].accepted == 0) @(posedge env.ctrl.clk);
    tlast = run.frames[2].first_cycle + longint'(run.frames[2].beats.size() +
                                                 run.frames[3].beats.size()) - 1;
    at = tlast - longint'(lead + (round * 5) % 12);
    env.pop_record(popped, got, at);
    if (!popped) fail("timed pop found the completion queue empty");
    slot_settle(env, run);
    foreach (page_take_cycles[index])
    if (page_take_cycles[index] > at) begin
      lead = int'(page_take_cycles[index] - at);
      break;
    end
    slot_release(env);
    slot_judge("timed pop", run, timed, 1'b0);
  end

  // Abort sweeps around the take of the last frame that the stall lets in,
  // placed from a run without an abort
  for (int sweep = 0; sweep < env.count(4); sweep++) begin
    nyl_trk_slot_run probe;
    int offsets[$];
    int last;
    longint unsigned first;
    longint unsigned tlast_before;
    longint unsigned last_first;
    longint unsigned last_tlast;

    probe = slot_long_run((sweep % 2 == 0) ? TrkCplDepth : TrkCplDepth - 1, 6);
    slot_stalled(env, "abort probe", probe, stalled);
    last = probe.taken - 1;
    if (last < 1 || !probe.frames[last].done) begin
      fail($sformatf("abort probe: %0d frames taken", probe.taken));
      continue;
    end
    first = probe.frames[0].first_cycle;
    tlast_before = probe.frames[last-1].last_cycle - first;
    last_first = probe.frames[last].first_cycle - first;
    last_tlast = probe.frames[last].last_cycle - first;
    for (int shift = -3; shift <= 1; shift++) offsets.push_back(int'(tlast_before) + shift);
    for (int shift = 0; shift <= 3; shift++)
      if (last_first + shift > tlast_before + 1) offsets.push_back(int'(last_first) + shift);
    offsets.push_back(int'((last_first + last_tlast) / 2));
    for (int shift = -2; shift <= 4; shift++) offsets.push_back(int'(last_tlast) + shift);

    foreach (offsets[index]) begin
      nyl_trk_slot_run run;
      run = new();
      run.fillers = probe.fillers;
      foreach (probe.planes[job]) run.add(probe.planes[job], probe.cols[job]);
      slot_abort_case(env, run, (index % 2 == 0) ? probe.taken : run.planes.size(),
                      offsets[index], aborted);
    end
  end

  // Abort in every few cycles from the first frame to well past the last
  // release of the pages ahead: a three-plane job alone, held for 14 cycles
  // with nothing behind it, or two three-plane frames of one column ahead of
  // two frames of at least 16 columns, so that slot 1 fills behind each
  // held page
  for (int sweep = 0; sweep < env.count(4); sweep++) begin
    bit alone;
    int span;
    int cols[$];
    int planes[$];
    alone = sweep % 2 == 0;
    cols.delete();
    planes.delete();
    if (alone) begin
      cols.push_back($urandom_range(1, 3));
      planes.push_back(TrkMaxPlanes);
      span = 4 * cols[0] + 20;
    end else begin
      cols = '{1, 1, $urandom_range(LongFrameCols, 20), $urandom_range(LongFrameCols, 20)};
      planes = '{TrkMaxPlanes, TrkMaxPlanes, $urandom_range(1, TrkMaxPlanes),
                 $urandom_range(1, TrkMaxPlanes)};
      span = 110;
    end
    for (int offset = 4; offset <= span; offset += alone ? 1 : $urandom_range(1, 4)) begin
      nyl_trk_slot_run run;
      run = new();
      run.fillers = 0;
      foreach (cols[job]) run.add(planes[job], cols[job]);
      slot_abort_case(env, run, run.planes.size(), offset, held);
    end
  end

  groups = '{stalled, behind, framing, timed, aborted, held};
  ends_one_behind = 0;
  ends_two_behind = 0;
  held_boundaries = 0;
  foreach (groups[index]) begin
    slot_report(groups[index]);
    ends_one_behind += groups[index].ends_one_behind;
    ends_two_behind += groups[index].ends_two_behind;
    held_boundaries += groups[index].held_boundaries;
  end
  for (int index = 0; index < 4; index++)
    if (groups[index].two_waiting == 0)
      fail($sformatf("%s: no frame was taken with two pages waiting", groups[index].name));
  if (ends_one_behind == 0) fail("no page completed while a page was held and none waited");
  if (ends_two_behind == 0) fail("no page completed while a page was held and another waited");
  if (held_boundaries == 0)
    fail("no frame of at least 16 columns met two pages waiting behind a held page");
  if (aborted.abort_hits == 0)
    fail("no abort came with two pages waiting and a frame being counted");
  if (held.abort_held_second == 0) fail("no abort came while a page was held and slot 1 full");
  if (held.abort_alone == 0) fail("no abort came while the only job's page was held");
  env.check_errors();
endtask

// Frames cut short, with room for every record, into a full completion
// queue, or into one that fills behind them. A page that ends before its
// last issue is released in the cycle before its record push, and otherwise
// 2, 6 or 14 cycles after its take.
task automatic test_cut_release(nyl_trk_env env);
  nyl_trk_slot_stats cut;
  init_contexts(env, 0, 7);
  init_contexts(env, 15, 15);
  lookups_on(30, 0, 7);
  env.source.gap_percent = 0;
  cut = new("frames cut short");
  cut.judge_cut = 1'b1;
  for (int round = 0; round < env.count(8); round++) begin
    nyl_trk_slot_run run;
    run = new();
    run.fillers = (round % 3 == 0) ? 0 : (round % 3 == 1) ? TrkCplDepth : TrkCplDepth - 2;
    for (int index = 0; index < 6; index++) begin
      int planes;
      int cols;
      planes = $urandom_range(1, TrkMaxPlanes);
      cols = $urandom_range(1, 24);
      run.add(planes, cols, (index % 2 == round % 2) ? $urandom_range(1, cols * (1 + planes) - 1) :
              0);
    end
    slot_start(env, run, run.planes.size());
    slot_settle(env, run);
    slot_release(env);
    slot_judge("cut short", run, cut, 1'b0);
  end
  slot_report(cut);
  if (cut.cut_pages == 0 || cut.pushed_first == 0)
    fail($sformatf("%0d pages of frames cut short and %0d released before the record push",
                   cut.cut_pages, cut.pushed_first));
  env.check_errors();
endtask
