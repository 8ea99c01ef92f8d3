// =============================================================================
// nyl_cnu_tb.vlt
// Lint waivers for the check node testbench
// =============================================================================

`verilator_config

// Testbench code is not synthesized, so its style warnings are waived
lint_off -file "*/dv/unit/cnu/*"
