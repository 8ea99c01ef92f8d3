// =============================================================================
// test_trk_model.sv
// Self-check of the tracking engine reference model
// =============================================================================

module test_trk_model;

  import nyl_trk_pkg::*;
  import nyl_trk_model_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL %s", message);
    end
  endfunction

  initial begin
    check(nyl_trk_round_offset(12'sd8) == 8'sd1, "round half up");
    if (errors != 0) $fatal(1, "test_trk_model: %0d of %0d checks failed", errors, checks);
    $display("test_trk_model: %0d checks passed", checks);
    $finish;
  end

endmodule
