// =============================================================================
// nyl_measure_soft.sv
// Soft-read frame error rate of the reference model
// =============================================================================

module nyl_measure_soft;

  timeunit 1ns; timeprecision 1ps;

  import nyl_model_pkg::*;

  // ===========================================================================
  // Settings, each with a plusarg
  // ===========================================================================

  string code_name = "default";
  string cases_dir = "dv/tests/cases";
  real   snr_db    = 7.0;
  real   step      = 0.4;
  real   scale     = 2.0;
  int    planes    = 3;
  int    offset    = 1;
  int    limit     = 20;
  int    count     = 2000;
  int unsigned seed = 1;

  nyl_code code;
  nyl_encoder encoder;
  nyl_ref_decoder decoder;

  // ===========================================================================
  // Run
  // ===========================================================================

  // A frame fails unless it ends SUCCESS with the payload that was sent
  initial begin
    nyl_random random;
    nyl_nand page;
    nyl_job_cfg cfg;
    nyl_result result;
    byte unsigned payload[$];
    bit codeword[];
    nyl_beat_t beats[$];
    nyl_beat_t info[$];
    string table_text;
    int failures;
    int wrong_pass;
    int undecided;
    longint unsigned iterations;

    void'($value$plusargs("code=%s", code_name));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("step=%f", step));
    void'($value$plusargs("scale=%f", scale));
    void'($value$plusargs("planes=%d", planes));
    void'($value$plusargs("offset=%d", offset));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("seed=%d", seed));

    code = new();
    if (!code.load({cases_dir, "/", code_name, ".code"}, {cases_dir, "/", code_name, ".ainv"}))
      $fatal(1, "nyl_measure_soft: cannot load code %s from %s", code_name, cases_dir);
    encoder = new();
    decoder = new();
    random  = new(seed);
    page    = new(seed ^ 32'h5EED_0002);
    page.set_snr(snr_db, step);

    // Job fields
    cfg = new();
    cfg.planes = planes;
    cfg.offset = offset;
    cfg.limit = limit;
    cfg.stall_window = 0;
    cfg.ed_enable = 1'b0;
    page.llr_table(planes, scale, cfg.llr);
    table_text = "";
    foreach (cfg.llr[index])
      table_text = {table_text, (index == 0) ? "" : ",", $sformatf("%0d", int'(cfg.llr[index]))};

    // Frames
    for (int index = 0; index < count; index++) begin
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, 1'b0, codeword);
      encoder.info_beats(code, codeword, info);
      page.read(code, codeword, planes, beats);
      result = decoder.decode(code, cfg, beats);
      failures += int'(result.status != DecSuccess || result.payload != info);
      wrong_pass += int'(result.pass && result.payload != info);
      undecided += int'(result.status == DecLimit);
      iterations += longint'(result.iterations);
    end

    $display("METRIC code %s", code_name);
    $display("METRIC snr_db %.4f", snr_db);
    $display("METRIC raw_error_rate %.6f", page.raw_ber());
    $display("METRIC llr_table %s", table_text);
    $display("METRIC codewords %0d", count);
    $display("METRIC failures %0d", failures);
    $display("METRIC limit_reached %0d", undecided);
    $display("METRIC wrong_pass %0d", wrong_pass);
    $display("METRIC mean_iterations %.3f", real'(iterations) / real'(count));
    $display("METRIC fer %.6f", real'(failures) / real'(count));
    $finish;
  end

endmodule
