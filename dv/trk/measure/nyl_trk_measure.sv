// =============================================================================
// nyl_trk_measure.sv
// Tracking targets of the reference model
// =============================================================================

module nyl_trk_measure;

  import nyl_trk_pkg::*;
  import nyl_trk_model_pkg::*;

  // ===========================================================================
  // Conditions
  // ===========================================================================

  localparam real ContextSigma = 16.0;
  localparam real ErrorRate = 1.0e-3;
  localparam real SigmaLow = 0.8;
  localparam real SigmaHigh = 1.25;
  localparam real SoftSpacing = 0.4;
  localparam int  Cols = 128;
  localparam int  Gain = 1;
  localparam int  MaxStep = 128;
  localparam int  MinErr = 4;
  localparam int  Contexts = 200;
  localparam int  HardPages = 12;
  localparam int  SoftPages = 4;
  localparam int  SkewContexts = 50;
  localparam int  SkewPages = 12;

  // Targets
  localparam real Tolerance = 0.1;
  localparam real WithinTarget = 0.95;
  localparam real RatioTarget = 1.1;

  nyl_trk_engine_model engine;
  nyl_trk_page_model page_model;
  nyl_trk_random random;
  int targets = 0;
  int misses = 0;
  int unsigned next_tag = 0;
  int statuses[nyl_trk_status_e];

  // ===========================================================================
  // One context
  // ===========================================================================

  function automatic nyl_trk_job_t make_job(int ctx, int planes, nyl_trk_dac_t read_offset);
    nyl_trk_job_t job;
    job = '0;
    job.ctx = TrkCtxW'(ctx);
    job.planes = TrkPlanesW'(planes);
    job.cols = TrkColW'(Cols);
    job.update = 1'b1;
    job.read_offset = read_offset;
    job.min_err = TrkMinErrW'(MinErr);
    for (int level = 0; level < TrkLevels; level++)
      if (level != TrkHardLevel)
        job.soft_offset[(level < TrkHardLevel) ? level : level - 1] =
            TrkDacW'(int'($floor(real'(level - int'(TrkHardLevel)) * SoftSpacing * ContextSigma + 0.5)));
    return job;
  endfunction

  function automatic nyl_trk_ctx_t make_context(int offset);
    nyl_trk_ctx_t word;
    word = '0;
    word.lower = -8'sd128;
    word.upper = 8'sd127;
    word.offset = TrkOffsetW'(offset);
    word.gain = TrkGainW'(Gain);
    word.sigma = TrkSigmaW'(int'(ContextSigma * 16.0));
    word.max_step = TrkStepW'(MaxStep);
    return word;
  endfunction

  function automatic real read_level(int ctx);
    nyl_trk_dac_t offset;
    bit error;
    engine.lookup(ctx, offset, error);
    if (error) $fatal(1, "nyl_trk_measure: lookup of context %0d failed", ctx);
    return real'(offset);
  endfunction

  // Reads pages at the looked-up level and gives the level after each page
  function automatic void track(int ctx, int planes, int pages, ref real levels[$]);
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_page_t page;
    nyl_trk_cpl_t cpl;
    nyl_trk_submit_e submitted;

    levels.delete();
    for (int index = 0; index < pages; index++) begin
      job = make_job(ctx, planes, TrkDacW'(int'(read_level(ctx))));
      page_model.read(job, beats);
      page = nyl_trk_count(job, beats);
      submitted = engine.submit(job, TrkTagW'(next_tag));
      if (submitted != TrkSubmitAccepted)
        $fatal(1, "nyl_trk_measure: submit refused, %s, job %p", submitted.name(), job);
      next_tag++;
      engine.frame(TrkFrameCounted, page);
      if (!engine.complete(cpl) || !engine.pop()) $fatal(1, "nyl_trk_measure: no completion");
      if (!(cpl.status inside {TrkUpdated, TrkOneSided, TrkClean}))
        $fatal(1, "nyl_trk_measure: status %s", cpl.status.name());
      if (statuses.exists(cpl.status)) statuses[cpl.status]++;
      else statuses[cpl.status] = 1;
      levels.push_back(read_level(ctx));
    end
  endfunction

  // Page model of a new context: sigma and drift drawn, optimum at the drift
  function automatic void draw_page_model(real ones_fraction);
    real sigma;
    real drift;
    real mu0;
    real mu1;
    sigma = ContextSigma * (SigmaLow + (SigmaHigh - SigmaLow) * random.uniform());
    drift = sigma * (2.0 * random.uniform() - 1.0);
    nyl_trk_page_model::place(sigma, drift, ErrorRate, mu0, mu1);
    page_model.set(mu0, mu1, sigma);
    page_model.ones_fraction = ones_fraction;
  endfunction

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic void report(string name, real value, string relation, real target,
                                 bit percent);
    bit met;
    met = (relation == ">=") ? value >= target : value <= target;
    targets++;
    if (!met) misses++;
    if (percent)
      $display("%-57s %7.2f %%   target %s %6.2f %%   %s", name, value, relation, target,
               met ? "met" : "MISSED");
    else
      $display("%-57s %7.4f     target %s %6.4f     %s", name, value, relation, target,
               met ? "met" : "MISSED");
  endfunction

  function automatic void report_statuses(string name);
    string line;
    line = "";
    foreach (statuses[status]) line = {line, $sformatf(" %s %0d", status.name(), statuses[status])};
    $display("%-57s statuses:%s", name, line);
    statuses.delete();
  endfunction

  // ===========================================================================
  // Drifted contexts
  // ===========================================================================

  // Contexts start at the level in use (offset 0) with the distributions
  // drifted away from it. The error rate ratio of a context is the expected
  // Q-function error rate at its read level over that at the optimum, with
  // equal numbers of zeros and ones, and the figure is its mean over contexts.
  task automatic drifted(string name, int planes, int pages, int unsigned seed);
    real levels[$];
    real deviation;
    real worst;
    real ratio_sum;
    int near;
    random = new(seed);
    page_model = new(random);
    engine = new();
    near = 0;
    ratio_sum = 0.0;
    worst = 0.0;
    for (int trial = 0; trial < Contexts; trial++) begin
      draw_page_model(0.5);
      engine.context_write(trial % TrkContexts, make_context(0));
      track(trial % TrkContexts, planes, pages, levels);
      deviation = (levels[$] - page_model.optimum()) / page_model.sigma;
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > worst) worst = deviation;
      if (deviation <= Tolerance) near++;
      ratio_sum += page_model.error_rate(levels[$]) / page_model.error_rate(page_model.optimum());
    end
    report($sformatf("%s: within 0.1 sigma after %0d pages", name, pages),
           100.0 * real'(near) / real'(Contexts), ">=", 100.0 * WithinTarget, 1'b1);
    report($sformatf("%s: error rate ratio after %0d pages", name, pages),
           ratio_sum / real'(Contexts), "<=", RatioTarget, 1'b0);
    $display("%-57s worst deviation %.3f sigma", name, worst);
    report_statuses(name);
  endtask

  // ===========================================================================
  // Skewed pages
  // ===========================================================================

  // Contexts start at the optimum, and the read level must stay within the
  // tolerance after every page
  task automatic skewed(string name, real ones_fraction, int planes, int unsigned seed);
    real levels[$];
    real deviation;
    real worst;
    int held;
    random = new(seed);
    page_model = new(random);
    engine = new();
    held = 0;
    worst = 0.0;
    for (int trial = 0; trial < SkewContexts; trial++) begin
      bit kept;
      draw_page_model(ones_fraction);
      engine.context_write(trial, make_context(int'($floor(16.0 * page_model.optimum() + 0.5))));
      track(trial, planes, SkewPages, levels);
      kept = 1'b1;
      foreach (levels[index]) begin
        deviation = (levels[index] - page_model.optimum()) / page_model.sigma;
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > worst) worst = deviation;
        if (deviation > Tolerance) kept = 1'b0;
      end
      if (kept) held++;
    end
    report($sformatf("%s: within 0.1 sigma on all %0d pages", name, SkewPages),
           100.0 * real'(held) / real'(SkewContexts), ">=", 100.0, 1'b1);
    $display("%-57s worst deviation %.3f sigma", name, worst);
    report_statuses(name);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    $display("Read-threshold tracking targets, reference model alone");
    $display("context sigma %.0f DAC steps, page sigma %.2f to %.2f of it, raw error rate %.0e",
             ContextSigma, SigmaLow, SigmaHigh, ErrorRate);
    $display("%0d columns, gain shift %0d, maximum step %0d/16, minimum error count %0d", Cols,
             Gain, MaxStep, MinErr);
    $display("page sigma and drift uniform, drift in [-1, 1] page sigma, %0d contexts, seeds fixed",
             Contexts);
    $display("read level: the lookup result, the level the next page is read at");
    $display("within 0.1 sigma: |read level - (mu0 + mu1) / 2| <= 0.1 page sigma");
    $display("error rate ratio: mean over contexts of rate(read level) / rate((mu0 + mu1) / 2),");
    $display("  rate(t) = (Q((mu0 - t) / sigma) + Q((t - mu1) / sigma)) / 2, page sigma and means");
    $display("skewed pages: %0d contexts each, offset starts at the optimum", SkewContexts);

    drifted("hard read", 1, HardPages, 32'd101);
    drifted("three planes", 3, SoftPages, 32'd102);
    skewed("all ones, one plane", 1.0, 1, 32'd201);
    skewed("all zeros, one plane", 0.0, 1, 32'd202);
    skewed("90% ones, one plane", 0.9, 1, 32'd203);
    skewed("all ones, three planes", 1.0, 3, 32'd204);
    skewed("all zeros, three planes", 0.0, 3, 32'd205);
    skewed("90% ones, three planes", 0.9, 3, 32'd206);

    $display("summary: %0d of %0d targets met, %0d missed", targets - misses, targets, misses);
    if (misses != 0) $fatal(1, "trk-measure: %0d of %0d targets missed", misses, targets);
    $display("trk-measure: all %0d targets met", targets);
    $finish;
  end

endmodule
