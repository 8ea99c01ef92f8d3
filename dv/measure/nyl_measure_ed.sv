// =============================================================================
// nyl_measure_ed.sv
// Early-decision write cut and frame error rate
// =============================================================================

module nyl_measure_ed;

  timeunit 1ns; timeprecision 1ps;

  import nyl_model_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // Requirement targets
  localparam real WriteCutTarget   = 0.30;
  localparam real ErrorRatioTarget = 1.2;

  // Search for the three-iteration point
  localparam real SearchLow        = 1.0e-4;
  localparam real SearchHigh       = 1.0e-2;
  localparam int  SearchSteps      = 8;
  localparam int  SearchCount      = 64;
  localparam real TargetIterations = 3.0;

  // Codewords per measurement
  localparam int WriteCount     = 200;
  localparam int BudgetCount    = 4000;
  localparam int WaterfallCount = 3000;

  // Fixed seeds, one stream per purpose
  localparam int unsigned SearchSeed    = 101;
  localparam int unsigned WriteSeed     = 202;
  localparam int unsigned BudgetSeed    = 303;
  localparam int unsigned WaterfallSeed = 404;

  // Job fields and operating points, each with a plusarg
  int  llr_magnitude            = 16;
  int  offset                   = 1;
  int  limit                    = 20;
  int  threshold[NumThresholds] = '{56, 80, 112, 127};
  int  budget_limit             = 3;
  real waterfall_rate           = 0.0075;

  // A nonzero rate skips the search
  real fixed_rate = 0.0;

  // Added to every seed, so settings can be tried on frames the figures never use
  int unsigned seed_offset = 0;

  // Set by any figure that misses its target
  bit missed = 1'b0;

  string mode      = "writes";
  string cases_dir = "dv/tests/cases";
  int    count     = 0;

  nyl_code code;
  nyl_encoder encoder;
  nyl_ref_decoder decoder;

  // ===========================================================================
  // Job fields
  // ===========================================================================

  function automatic nyl_job_cfg job(bit ed_enable, int iteration_limit);
    nyl_job_cfg cfg;
    cfg = new();
    cfg.planes = 1;
    cfg.set_hard_llr(llr_magnitude);
    cfg.offset = offset;
    cfg.limit = iteration_limit;
    cfg.stall_window = 0;
    cfg.ed_enable = ed_enable;
    cfg.threshold = threshold;
    return cfg;
  endfunction

  // ===========================================================================
  // Codewords
  // ===========================================================================

  // Payloads of a fixed seed, encoded once for every rate of the search
  function automatic void make_codewords(int total, int unsigned seed, output bit codewords[$][]);
    nyl_random random;
    byte unsigned payload[$];
    bit codeword[];
    random = new(seed);
    codewords.delete();
    for (int index = 0; index < total; index++) begin
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, 1'b0, codeword);
      codewords.push_back(codeword);
    end
  endfunction

  // A fresh page of the same seed at every rate keeps the noise common to all rates
  function automatic real mean_iterations(const ref bit codewords[$][], input real rate,
                                          input int unsigned seed);
    nyl_nand page;
    nyl_job_cfg cfg;
    nyl_result result;
    nyl_beat_t beats[$];
    bit codeword[];
    longint unsigned iterations;
    page = new(seed);
    page.set_raw_ber(rate);
    cfg = job(1'b0, limit);
    iterations = 0;
    foreach (codewords[index]) begin
      codeword = codewords[index];
      page.read(code, codeword, 1, beats);
      result = decoder.decode(code, cfg, beats);
      iterations += longint'(result.iterations);
    end
    return real'(iterations) / real'(codewords.size());
  endfunction

  // ===========================================================================
  // Three-iteration point
  // ===========================================================================

  function automatic real find_three_iteration_rate();
    bit codewords[$][];
    real low;
    real high;
    real middle;
    real mean;
    if (fixed_rate > 0.0) return fixed_rate;
    make_codewords(SearchCount, SearchSeed + seed_offset, codewords);
    low  = SearchLow;
    high = SearchHigh;
    for (int step = 0; step < SearchSteps; step++) begin
      middle = $sqrt(low * high);
      mean   = mean_iterations(codewords, middle, SearchSeed + seed_offset + 1);
      $display("search %0d: raw error rate %.6f gives %.3f iterations", step, middle, mean);
      if (mean < TargetIterations) low = middle;
      else high = middle;
    end
    return $sqrt(low * high);
  endfunction

  // ===========================================================================
  // Write cut
  // ===========================================================================

  function automatic real cut(longint unsigned plain, longint unsigned early);
    return (plain == 0) ? 0.0 : 1.0 - real'(early) / real'(plain);
  endfunction

  function automatic void measure_writes(real rate, int total);
    nyl_random random;
    byte unsigned payload[$];
    nyl_nand page;
    nyl_job_cfg plain_cfg;
    nyl_job_cfg early_cfg;
    nyl_result plain;
    nyl_result early;
    nyl_beat_t beats[$];
    bit codeword[];
    // Index 0 without early decision, 1 with it
    longint unsigned posterior[2];
    longint unsigned sign[2];
    longint unsigned magnitude[2];
    longint unsigned iterations[2];
    int failures[2];
    longint unsigned combined[2];
    real combined_cut;

    random = new(WriteSeed + seed_offset);
    page = new(WriteSeed + seed_offset + 1);
    page.set_raw_ber(rate);
    plain_cfg = job(1'b0, limit);
    early_cfg = job(1'b1, limit);
    for (int index = 0; index < total; index++) begin
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, 1'b0, codeword);
      page.read(code, codeword, 1, beats);
      plain = decoder.decode(code, plain_cfg, beats);
      early = decoder.decode(code, early_cfg, beats);
      posterior[0] += longint'(plain.posterior_writes);
      posterior[1] += longint'(early.posterior_writes);
      sign[0] += longint'(plain.sign_writes);
      sign[1] += longint'(early.sign_writes);
      magnitude[0] += longint'(plain.magnitude_writes);
      magnitude[1] += longint'(early.magnitude_writes);
      iterations[0] += longint'(plain.iterations);
      iterations[1] += longint'(early.iterations);
      failures[0] += int'(plain.status != DecSuccess);
      failures[1] += int'(early.status != DecSuccess);
    end
    for (int build = 0; build < 2; build++)
      combined[build] = posterior[build] + sign[build] + magnitude[build];
    combined_cut = cut(combined[0], combined[1]);

    // Figures
    $display("METRIC ed_codewords %0d", total);
    $display("METRIC ed_plain_iterations %.3f", real'(iterations[0]) / total);
    $display("METRIC ed_early_iterations %.3f", real'(iterations[1]) / total);
    $display("METRIC ed_plain_failures %0d", failures[0]);
    $display("METRIC ed_early_failures %0d", failures[1]);
    $display("METRIC ed_plain_posterior_writes %0d", posterior[0]);
    $display("METRIC ed_early_posterior_writes %0d", posterior[1]);
    $display("METRIC ed_plain_sign_writes %0d", sign[0]);
    $display("METRIC ed_early_sign_writes %0d", sign[1]);
    $display("METRIC ed_plain_magnitude_writes %0d", magnitude[0]);
    $display("METRIC ed_early_magnitude_writes %0d", magnitude[1]);
    $display("METRIC ed_posterior_cut %.4f", cut(posterior[0], posterior[1]));
    $display("METRIC ed_sign_cut %.4f", cut(sign[0], sign[1]));
    $display("METRIC ed_magnitude_cut %.4f", cut(magnitude[0], magnitude[1]));
    $display("METRIC ed_check_message_cut %.4f", cut(sign[0] + magnitude[0], sign[1] + magnitude[1]
             ));
    $display("METRIC ed_combined_cut %.4f", combined_cut);
    if (combined_cut >= WriteCutTarget)
      $display("PASS ed-measure combined write cut %.4f, target at least %.2f", combined_cut,
               WriteCutTarget);
    else begin
      $display("MISS ed-measure combined write cut %.4f, target at least %.2f", combined_cut,
               WriteCutTarget);
      missed = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Frame error rate
  // ===========================================================================

  // A frame fails unless it ends SUCCESS with the payload that was sent
  function automatic void measure_errors(string label, real rate, int iteration_limit, int total,
                                         int unsigned seed);
    nyl_random random;
    byte unsigned payload[$];
    nyl_nand page;
    nyl_job_cfg plain_cfg;
    nyl_job_cfg early_cfg;
    nyl_result plain;
    nyl_result early;
    nyl_beat_t beats[$];
    nyl_beat_t info[$];
    bit codeword[];
    bit plain_failed;
    bit early_failed;
    int failures[2];
    int only_plain;
    int only_early;
    int wrong_pass;
    real ratio;
    real spread;
    string name;

    random = new(seed + seed_offset);
    page = new(seed + seed_offset + 1);
    page.set_raw_ber(rate);
    plain_cfg = job(1'b0, iteration_limit);
    early_cfg = job(1'b1, iteration_limit);
    for (int index = 0; index < total; index++) begin
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, 1'b0, codeword);
      encoder.info_beats(code, codeword, info);
      page.read(code, codeword, 1, beats);
      plain = decoder.decode(code, plain_cfg, beats);
      early = decoder.decode(code, early_cfg, beats);
      plain_failed = plain.status != DecSuccess || plain.payload != info;
      early_failed = early.status != DecSuccess || early.payload != info;
      wrong_pass += int'(plain.pass && plain.payload != info);
      wrong_pass += int'(early.pass && early.payload != info);
      failures[0] += int'(plain_failed);
      failures[1] += int'(early_failed);
      only_plain += int'(plain_failed && !early_failed);
      only_early += int'(early_failed && !plain_failed);
    end

    // Rough 95 % interval. Both decoders see the same frames, so it comes from the frames
    // that only one of them failed, with a floor of one such frame.
    ratio  = (failures[0] == 0) ? 0.0 : real'(failures[1]) / real'(failures[0]);
    spread = (failures[0] == 0) ? 0.0 :
        1.96 * $sqrt(real'((only_plain + only_early > 0) ? only_plain + only_early : 1)) /
        failures[0];

    name = {"fer_", label};
    $display("METRIC %s_raw_error_rate %.6f", name, rate);
    $display("METRIC %s_limit %0d", name, iteration_limit);
    $display("METRIC %s_codewords %0d", name, total);
    $display("METRIC %s_plain_failures %0d", name, failures[0]);
    $display("METRIC %s_early_failures %0d", name, failures[1]);
    $display("METRIC %s_only_plain %0d", name, only_plain);
    $display("METRIC %s_only_early %0d", name, only_early);
    $display("METRIC %s_wrong_pass %0d", name, wrong_pass);
    $display("METRIC %s_plain %.5f", name, real'(failures[0]) / total);
    $display("METRIC %s_early %.5f", name, real'(failures[1]) / total);
    $display("METRIC %s_ratio %.3f", name, ratio);
    $display("METRIC %s_ratio_low %.3f", name, (ratio > spread) ? ratio - spread : 0.0);
    $display("METRIC %s_ratio_high %.3f", name, ratio + spread);
    if (failures[0] == 0) begin
      $display("MISS ed-fer %s: no frame error without early decision, no ratio", label);
      missed = 1'b1;
    end else if (ratio <= ErrorRatioTarget) begin
      $display("PASS ed-fer %s: frame error ratio %.3f, target at most %.1f", label, ratio,
               ErrorRatioTarget);
    end else begin
      $display("MISS ed-fer %s: frame error ratio %.3f, target at most %.1f", label, ratio,
               ErrorRatioTarget);
      missed = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    string thresholds;
    string table_text;
    nyl_job_cfg cfg;
    real rate;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("llr_magnitude=%d", llr_magnitude));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("budget_limit=%d", budget_limit));
    void'($value$plusargs("waterfall_rate=%f", waterfall_rate));
    void'($value$plusargs("rate=%f", fixed_rate));
    void'($value$plusargs("seed_offset=%d", seed_offset));
    if ($value$plusargs("thresholds=%s", thresholds)) begin
      if ($sscanf(thresholds, "%d,%d,%d,%d", threshold[0], threshold[1], threshold[2], threshold[3]
                  ) != NumThresholds)
        $fatal(1, "nyl_measure_ed: thresholds '%s' are not four numbers", thresholds);
    end

    code = new();
    if (!code.load({cases_dir, "/default.code"}, {cases_dir, "/default.ainv"}))
      $fatal(1, "nyl_measure_ed: cannot load the default code from %s", cases_dir);
    encoder = new();
    decoder = new();

    // Job fields in use
    cfg = job(1'b0, limit);
    table_text = "";
    foreach (cfg.llr[index])
      table_text = {table_text, (index == 0) ? "" : ",", $sformatf("%0d", int'(cfg.llr[index]))};
    $display("METRIC llr_table %s", table_text);
    $display("METRIC offset %0d", offset);
    $display("METRIC limit %0d", limit);
    $display("METRIC thresholds %0d,%0d,%0d,%0d", threshold[0], threshold[1], threshold[2],
             threshold[3]);
    rate = find_three_iteration_rate();
    $display("METRIC three_iteration_rate %.6f", rate);

    case (mode)
      "writes": measure_writes(rate, (count > 0) ? count : WriteCount);
      "errors": begin
        measure_errors("budget", rate, budget_limit, (count > 0) ? count : BudgetCount,
                       BudgetSeed);
        measure_errors("waterfall", waterfall_rate, limit, (count > 0) ? count : WaterfallCount,
                       WaterfallSeed);
      end
      default:  $fatal(1, "nyl_measure_ed: unknown mode '%s'", mode);
    endcase
    if (missed) $fatal(1, "nyl_measure_ed: a figure missed its target");
    $finish;
  end

endmodule
