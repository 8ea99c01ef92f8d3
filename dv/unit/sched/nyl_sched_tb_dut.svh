// =============================================================================
// nyl_sched_tb_dut.svh
// Scheduler instance on the shared port signals
// =============================================================================

nyl_sched u_sched (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ingest_core_tok_valid  (ingest_core_tok_valid),
    .ingest_core_tok        (ingest_core_tok),
    .core_ingest_tok_ready  (core_ingest_tok_ready),
    .core_out_tok_valid     (core_out_tok_valid),
    .core_out_tok           (core_out_tok),
    .out_core_tok_ready     (out_core_tok_ready),
    .jobq_abort             (jobq_abort),
    .jobq_code_hdr          (jobq_code_hdr),
    .core_ct_rd_en          (core_ct_rd_en),
    .core_ct_rd_addr        (core_ct_rd_addr),
    .ct_core_rd_data        (ct_core_rd_data),
    .ct_core_rd_perr        (ct_core_rd_perr),
    .sched_cnu_op_valid_s0  (sched_cnu_op_valid_s0),
    .sched_cnu_op_s0        (sched_cnu_op_s0),
    .sched_cnu_job          (sched_cnu_job),
    .sched_cnu_flush        (sched_cnu_flush),
    .cnu_sched_pop          (cnu_sched_pop),
    .cnu_sched_layer_popped (cnu_sched_layer_popped),
    .cnu_sched_retire_valid (cnu_sched_retire_valid),
    .cnu_sched_retire_column(cnu_sched_retire_column),
    .cnu_sched_quiet        (cnu_sched_quiet),
    .sched_term_start       (sched_term_start),
    .sched_term_token       (sched_term_token),
    .sched_term_rows        (sched_term_rows),
    .sched_term_perr_valid  (sched_term_perr_valid),
    .sched_term_abort       (sched_term_abort),
    .term_verdict_valid     (term_verdict_valid),
    .term_verdict           (term_verdict),
    .term_sched_iterations  (term_sched_iterations),
    .term_sched_unsat       (term_sched_unsat),
    .term_sched_mem         (term_sched_mem),
    .sched_core_bank        (sched_core_bank),
    .sched_core_busy        (sched_core_busy),
    .sched_core_stall       (sched_core_stall)
);
