// =============================================================================
// nyl_cover.vlt
// Coverage scope of the instrumented builds
// =============================================================================

`verilator_config

// Line and branch points of the testbench, model and checkers are not counted
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/*_checker.sv"
