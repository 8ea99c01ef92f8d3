// =============================================================================
// nyl_trk_checkers.f
// Tracking engine checker list, bound into the design
// =============================================================================
nyl_ram_1r1w_checker.sv
nyl_trk_regs_checker.sv
nyl_trk_queue_checker.sv
nyl_trk_hist_count_checker.sv
nyl_trk_hist_checker.sv
nyl_trk_est_checker.sv
nyl_trk_ctx_checker.sv
