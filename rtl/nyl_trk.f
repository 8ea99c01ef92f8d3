// =============================================================================
// nyl_trk.f
// Tracking engine file list
// =============================================================================
nyl_trk_pkg.sv
nyl_rst_sync.sv
nyl_ram_parity.sv
nyl_ram_1r1w.sv
nyl_trk_tables.sv
nyl_trk_queue.sv
nyl_trk_regs.sv
nyl_trk_hist_pop.sv
nyl_trk_hist_count.sv
nyl_trk_hist.sv
nyl_trk_est_pkg.sv
nyl_trk_est_log.sv
nyl_trk_est_side.sv
nyl_trk_est_div.sv
nyl_trk_est_fit.sv
nyl_trk_est.sv
nyl_trk_ctx.sv
nyl_trk_top.sv
