// =============================================================================
// nyl_tb.vlt
// Lint waivers for testbench and model sources
// =============================================================================

`verilator_config

// Testbench and model code is not synthesized, so its style warnings are waived
lint_off -file "*dv/tb/*"
lint_off -file "*dv/model/*"
