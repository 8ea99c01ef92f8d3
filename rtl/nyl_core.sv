// =============================================================================
// nyl_core.sv
// Decoder core around scheduler, check update and termination
// =============================================================================

module nyl_core
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            ingest_core_tok_valid,
    input  nyl_token_t                      ingest_core_tok,
    output logic                            core_ingest_tok_ready,
    output logic                            core_out_tok_valid,
    output nyl_token_t                      core_out_tok,
    input  logic                            out_core_tok_ready,
    input  logic           [QueueDepth-1:0] jobq_abort,
    input  nyl_code_hdr_t                   jobq_code_hdr        [NumCodes],
    output logic                            core_ct_rd_en,
    output nyl_ct_addr_t                    core_ct_rd_addr,
    input  nyl_ct_entry_t                   ct_core_rd_data,
    input  logic                            ct_core_rd_perr,
    output logic                            core_banks_bank,
    output logic                            core_banks_rd_en,
    output logic           [      ColW-1:0] core_banks_rd_addr,
    input  nyl_post_lane_t [     Lanes-1:0] banks_core_rd_data,
    input  logic                            banks_core_rd_perr,
    output logic                            core_banks_wr_en,
    output logic           [      ColW-1:0] core_banks_wr_addr,
    output logic           [     Lanes-1:0] core_banks_wr_mask,
    output nyl_post_lane_t [     Lanes-1:0] core_banks_wr_data,
    output nyl_perf_t                       core_jobq_perf
);

  // ===========================================================================
  // Core signals
  // ===========================================================================

  logic                         sched_cnu_op_valid_s0;
  nyl_op_t                      sched_cnu_op_s0;
  nyl_job_desc_t                sched_cnu_job;
  logic                         sched_cnu_flush;
  logic                         cnu_sched_pop;
  logic                         cnu_sched_layer_popped;
  logic                         cnu_sched_retire_valid;
  logic          [    ColW-1:0] cnu_sched_retire_column;
  logic                         cnu_sched_quiet;
  logic                         cnu_term_check_valid;
  nyl_layer_id_t                cnu_term_check_id;
  logic          [   Lanes-1:0] cnu_term_check_bits;
  logic                         cnu_term_flip_valid;
  logic          [    SeqW-1:0] cnu_term_flip_seq;
  logic                         cnu_term_flip;
  logic                         cnu_term_perr_valid;
  nyl_mem_e                     cnu_term_perr_mem;
  logic                         sched_term_start;
  nyl_token_t                   sched_term_token;
  logic          [    RowW-1:0] sched_term_rows;
  logic                         sched_term_perr_valid;
  logic                         sched_term_abort;
  logic                         term_verdict_valid;
  nyl_verdict_t                 term_verdict;
  logic          [   IterW-1:0] term_sched_iterations;
  logic          [  UnsatW-1:0] term_sched_unsat;
  nyl_mem_e                     term_sched_mem;
  logic                         sched_core_bank;
  logic                         sched_core_busy;
  logic                         sched_core_stall;
  logic                         cnu_core_useful;
  logic          [LaneCntW-1:0] cnu_core_post_lanes;
  logic          [LaneCntW-1:0] cnu_core_sign_lanes;
  logic          [LaneCntW-1:0] cnu_core_mag_lanes;

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  nyl_sched #(
      .Lanes(Lanes)
  ) u_sched (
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

  // ===========================================================================
  // Check node unit
  // ===========================================================================

  nyl_cnu #(
      .Lanes        (Lanes),
      .EarlyDecision(EarlyDecision)
  ) u_cnu (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_cnu_op_valid_s0  (sched_cnu_op_valid_s0),
      .sched_cnu_op_s0        (sched_cnu_op_s0),
      .sched_cnu_job          (sched_cnu_job),
      .sched_cnu_flush        (sched_cnu_flush),
      .banks_core_rd_data     (banks_core_rd_data),
      .banks_core_rd_perr     (banks_core_rd_perr),
      .core_banks_wr_en       (core_banks_wr_en),
      .core_banks_wr_addr     (core_banks_wr_addr),
      .core_banks_wr_mask     (core_banks_wr_mask),
      .core_banks_wr_data     (core_banks_wr_data),
      .cnu_sched_pop          (cnu_sched_pop),
      .cnu_sched_layer_popped (cnu_sched_layer_popped),
      .cnu_sched_retire_valid (cnu_sched_retire_valid),
      .cnu_sched_retire_column(cnu_sched_retire_column),
      .cnu_sched_quiet        (cnu_sched_quiet),
      .cnu_term_check_valid   (cnu_term_check_valid),
      .cnu_term_check_id      (cnu_term_check_id),
      .cnu_term_check_bits    (cnu_term_check_bits),
      .cnu_term_flip_valid    (cnu_term_flip_valid),
      .cnu_term_flip_seq      (cnu_term_flip_seq),
      .cnu_term_flip          (cnu_term_flip),
      .cnu_term_perr_valid    (cnu_term_perr_valid),
      .cnu_term_perr_mem      (cnu_term_perr_mem),
      .term_verdict_valid     (term_verdict_valid),
      .term_verdict           (term_verdict),
      .cnu_core_useful        (cnu_core_useful),
      .cnu_core_post_lanes    (cnu_core_post_lanes),
      .cnu_core_sign_lanes    (cnu_core_sign_lanes),
      .cnu_core_mag_lanes     (cnu_core_mag_lanes)
  );

  // ===========================================================================
  // Termination
  // ===========================================================================

  nyl_term #(
      .Lanes(Lanes)
  ) u_term (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_term_start     (sched_term_start),
      .sched_term_token     (sched_term_token),
      .sched_term_rows      (sched_term_rows),
      .sched_term_perr_valid(sched_term_perr_valid),
      .sched_term_abort     (sched_term_abort),
      .cnu_term_check_valid (cnu_term_check_valid),
      .cnu_term_check_id    (cnu_term_check_id),
      .cnu_term_check_bits  (cnu_term_check_bits),
      .cnu_term_flip_valid  (cnu_term_flip_valid),
      .cnu_term_flip_seq    (cnu_term_flip_seq),
      .cnu_term_flip        (cnu_term_flip),
      .cnu_term_perr_valid  (cnu_term_perr_valid),
      .cnu_term_perr_mem    (cnu_term_perr_mem),
      .term_verdict_valid   (term_verdict_valid),
      .term_verdict         (term_verdict),
      .term_sched_iterations(term_sched_iterations),
      .term_sched_unsat     (term_sched_unsat),
      .term_sched_mem       (term_sched_mem)
  );

  // ===========================================================================
  // Bank read and counters
  // ===========================================================================

  assign core_banks_bank    = sched_core_bank;
  assign core_banks_rd_en   = sched_cnu_op_valid_s0 && !sched_cnu_op_s0.void_op;
  assign core_banks_rd_addr = sched_cnu_op_s0.column;

  always_comb begin
    core_jobq_perf            = '0;
    core_jobq_perf.busy       = sched_core_busy;
    core_jobq_perf.useful     = cnu_core_useful;
    core_jobq_perf.stall      = sched_core_stall;
    core_jobq_perf.post_lanes = cnu_core_post_lanes;
    core_jobq_perf.sign_lanes = cnu_core_sign_lanes;
    core_jobq_perf.mag_lanes  = cnu_core_mag_lanes;
  end

endmodule
