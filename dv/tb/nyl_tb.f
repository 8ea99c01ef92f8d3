// =============================================================================
// nyl_tb.f
// Testbench and reference model file list
// =============================================================================
+incdir+../model
+incdir+.
../model/nyl_model_pkg.sv
nyl_tb_if.sv
nyl_tb_pkg.sv
nyl_tb_cover.sv
nyl_tb.sv
