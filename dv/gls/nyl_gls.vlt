// =============================================================================
// nyl_gls.vlt
// Lint waivers for the netlist and cell models
// =============================================================================

`verilator_config

// Timing is not simulated, so the cells' specify blocks are dropped
lint_off -rule SPECIFYIGN -file "*/stdcell/*"

// The netlist is generated, so its style warnings are waived
lint_off -file "*/1_2_yosys.v"
