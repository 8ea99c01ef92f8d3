// =============================================================================
// nyl_trk_tb.f
// Tracking engine testbench and reference model file list
// =============================================================================
+incdir+../model
+incdir+.
../model/nyl_trk_model_pkg.sv
nyl_trk_tb_if.sv
nyl_trk_tb_pkg.sv
nyl_trk_tb_cover.sv
nyl_trk_tb.sv
