// =============================================================================
// nyl_trk_cover.vlt
// Coverage scope of the tracking engine test builds
// =============================================================================

`verilator_config

// Line and branch points of the testbench, model, macro models and checkers
// are not counted
coverage_off -file "*dv/trk/tb/*"
coverage_off -file "*dv/trk/model/*"
coverage_off -file "*dv/macros/*"
coverage_off -file "*rtl/*_checker.sv"
