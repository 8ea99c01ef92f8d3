// =============================================================================
// nyl_trk_tb.vlt
// Lint waivers for tracking engine testbench and model sources
// =============================================================================

`verilator_config

// Testbench and model code is not synthesized, so its style warnings are waived
lint_off -file "*dv/trk/tb/*"
lint_off -file "*dv/trk/model/*"
