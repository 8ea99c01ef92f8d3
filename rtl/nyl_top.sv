// =============================================================================
// nyl_top.sv
// Nylon-LDPC decoder top level
// =============================================================================

module nyl_top
  import nyl_pkg::*;
#(
  parameter int unsigned Lanes         = DefaultLanes,
  parameter bit          EarlyDecision = 1'b1,
  parameter bit          SoftInput     = 1'b1
) (
  input  logic                  clk,
  input  logic                  rst_n,
  // APB4
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [  ApbAddrW-1:0] paddr,
  input  logic [  ApbDataW-1:0] pwdata,
  input  logic [ApbDataW/8-1:0] pstrb,
  input  logic [           2:0] pprot,
  output logic [  ApbDataW-1:0] prdata,
  output logic                  pready,
  output logic                  pslverr,
  // sense planes in
  input  logic                  s_axis_tvalid,
  output logic                  s_axis_tready,
  input  logic [     Lanes-1:0] s_axis_tdata,
  input  logic                  s_axis_tlast,
  input  logic [      TagW-1:0] s_axis_tid,
  // payload out
  output logic                  m_axis_tvalid,
  input  logic                  m_axis_tready,
  output logic [     Lanes-1:0] m_axis_tdata,
  output logic                  m_axis_tlast,
  output logic [      TagW-1:0] m_axis_tid,
  output logic                  m_axis_tuser,
  output logic                  irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;

  nyl_rst_sync u_rst_sync (
    .clk        (clk),
    .rst_n_async(rst_n),
    .rst_n_sync (rst_sync_n)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================

  // jobs and lookups
  logic                       jobq_ingest_job_valid;
  nyl_job_t                   jobq_ingest_job;
  logic                       ingest_jobq_job_ready;
  logic [TagW-1:0]            ingest_jobq_lookup_tag;
  logic                       jobq_ingest_tag_waiting;
  logic                       jobq_ingest_tag_fenced;
  logic                       ingest_jobq_fence_set_valid;
  logic [TagW-1:0]            ingest_jobq_fence_set_tag;
  logic                       ingest_jobq_fence_clear_valid;
  logic [TagW-1:0]            ingest_jobq_fence_clear_tag;
  logic                       ingest_jobq_unknown_frame;
  logic [QueueDepth-1:0]      jobq_abort;
  nyl_code_hdr_t              jobq_code_hdr          [NumCodes];

  // code tables
  logic                       jobq_ct_wr_valid;
  nyl_ct_addr_t               jobq_ct_wr_addr;
  nyl_ct_entry_t              jobq_ct_wr_data;
  logic                       ct_jobq_clear_busy;
  logic                       ingest_ct_rd_en;
  nyl_ct_addr_t               ingest_ct_rd_addr;
  nyl_ct_entry_t              ct_ingest_rd_data;
  logic                       ct_ingest_rd_perr;
  logic                       core_ct_rd_en;
  nyl_ct_addr_t               core_ct_rd_addr;
  nyl_ct_entry_t              ct_core_rd_data;
  logic                       ct_core_rd_perr;

  // bank ports
  logic                       ingest_banks_claim_valid;
  logic                       ingest_banks_claim_bank;
  logic                       ingest_banks_bank;
  logic                       ingest_banks_rd_en;
  logic [ColW-1:0]            ingest_banks_rd_addr;
  nyl_post_lane_t [Lanes-1:0] banks_ingest_rd_data;
  logic                       banks_ingest_rd_perr;
  logic                       ingest_banks_wr_en;
  logic [ColW-1:0]            ingest_banks_wr_addr;
  logic [Lanes-1:0]           ingest_banks_wr_mask;
  nyl_post_lane_t [Lanes-1:0] ingest_banks_wr_data;
  logic                       core_banks_bank;
  logic                       core_banks_rd_en;
  logic [ColW-1:0]            core_banks_rd_addr;
  nyl_post_lane_t [Lanes-1:0] banks_core_rd_data;
  logic                       banks_core_rd_perr;
  logic                       core_banks_wr_en;
  logic [ColW-1:0]            core_banks_wr_addr;
  logic [Lanes-1:0]           core_banks_wr_mask;
  nyl_post_lane_t [Lanes-1:0] core_banks_wr_data;
  logic                       out_banks_bank;
  logic                       out_banks_rd_en;
  logic [ColW-1:0]            out_banks_rd_addr;
  nyl_post_lane_t [Lanes-1:0] banks_out_rd_data;
  logic                       banks_out_rd_perr;

  // tokens, releases and completions
  logic                       ingest_core_tok_valid;
  nyl_token_t                 ingest_core_tok;
  logic                       core_ingest_tok_ready;
  logic                       core_out_tok_valid;
  nyl_token_t                 core_out_tok;
  logic                       out_core_tok_ready;
  logic                       out_ingest_release_valid;
  logic                       out_ingest_release_bank;
  logic                       out_jobq_cpl_valid;
  nyl_cpl_t                   out_jobq_cpl;
  logic [SlotW-1:0]           out_jobq_cpl_slot;
  logic                       out_jobq_cpl_late_abort;
  logic                       jobq_out_cpl_ready;
  nyl_perf_t                  core_jobq_perf;

  // ===========================================================================
  // Registers and queues
  // ===========================================================================

  nyl_jobq #(
    .Lanes        (Lanes),
    .EarlyDecision(EarlyDecision),
    .SoftInput    (SoftInput)
  ) u_jobq (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .psel                         (psel),
    .penable                      (penable),
    .pwrite                       (pwrite),
    .paddr                        (paddr),
    .pwdata                       (pwdata),
    .pstrb                        (pstrb),
    .pprot                        (pprot),
    .prdata                       (prdata),
    .pready                       (pready),
    .pslverr                      (pslverr),
    .irq                          (irq),
    .jobq_ingest_job_valid        (jobq_ingest_job_valid),
    .jobq_ingest_job              (jobq_ingest_job),
    .ingest_jobq_job_ready        (ingest_jobq_job_ready),
    .ingest_jobq_lookup_tag       (ingest_jobq_lookup_tag),
    .jobq_ingest_tag_waiting      (jobq_ingest_tag_waiting),
    .jobq_ingest_tag_fenced       (jobq_ingest_tag_fenced),
    .ingest_jobq_fence_set_valid  (ingest_jobq_fence_set_valid),
    .ingest_jobq_fence_set_tag    (ingest_jobq_fence_set_tag),
    .ingest_jobq_fence_clear_valid(ingest_jobq_fence_clear_valid),
    .ingest_jobq_fence_clear_tag  (ingest_jobq_fence_clear_tag),
    .ingest_jobq_unknown_frame    (ingest_jobq_unknown_frame),
    .jobq_abort                   (jobq_abort),
    .jobq_code_hdr                (jobq_code_hdr),
    .jobq_ct_wr_valid             (jobq_ct_wr_valid),
    .jobq_ct_wr_addr              (jobq_ct_wr_addr),
    .jobq_ct_wr_data              (jobq_ct_wr_data),
    .ct_jobq_clear_busy           (ct_jobq_clear_busy),
    .out_jobq_cpl_valid           (out_jobq_cpl_valid),
    .out_jobq_cpl                 (out_jobq_cpl),
    .out_jobq_cpl_slot            (out_jobq_cpl_slot),
    .out_jobq_cpl_late_abort      (out_jobq_cpl_late_abort),
    .jobq_out_cpl_ready           (jobq_out_cpl_ready),
    .core_jobq_perf               (core_jobq_perf)
  );

  nyl_code_table u_code_table (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .jobq_ct_wr_valid  (jobq_ct_wr_valid),
    .jobq_ct_wr_addr   (jobq_ct_wr_addr),
    .jobq_ct_wr_data   (jobq_ct_wr_data),
    .core_ct_rd_en     (core_ct_rd_en),
    .core_ct_rd_addr   (core_ct_rd_addr),
    .ct_core_rd_data   (ct_core_rd_data),
    .ct_core_rd_perr   (ct_core_rd_perr),
    .ingest_ct_rd_en   (ingest_ct_rd_en),
    .ingest_ct_rd_addr (ingest_ct_rd_addr),
    .ct_ingest_rd_data (ct_ingest_rd_data),
    .ct_ingest_rd_perr (ct_ingest_rd_perr),
    .ct_jobq_clear_busy(ct_jobq_clear_busy)
  );

  // ===========================================================================
  // Input and banks
  // ===========================================================================

  nyl_ingest #(
    .Lanes    (Lanes),
    .SoftInput(SoftInput)
  ) u_ingest (
    .clk                          (clk),
    .rst_n                        (rst_sync_n),
    .s_axis_tvalid                (s_axis_tvalid),
    .s_axis_tready                (s_axis_tready),
    .s_axis_tdata                 (s_axis_tdata),
    .s_axis_tlast                 (s_axis_tlast),
    .s_axis_tid                   (s_axis_tid),
    .jobq_ingest_job_valid        (jobq_ingest_job_valid),
    .jobq_ingest_job              (jobq_ingest_job),
    .ingest_jobq_job_ready        (ingest_jobq_job_ready),
    .ingest_jobq_lookup_tag       (ingest_jobq_lookup_tag),
    .jobq_ingest_tag_waiting      (jobq_ingest_tag_waiting),
    .jobq_ingest_tag_fenced       (jobq_ingest_tag_fenced),
    .ingest_jobq_fence_set_valid  (ingest_jobq_fence_set_valid),
    .ingest_jobq_fence_set_tag    (ingest_jobq_fence_set_tag),
    .ingest_jobq_fence_clear_valid(ingest_jobq_fence_clear_valid),
    .ingest_jobq_fence_clear_tag  (ingest_jobq_fence_clear_tag),
    .ingest_jobq_unknown_frame    (ingest_jobq_unknown_frame),
    .jobq_abort                   (jobq_abort),
    .jobq_code_hdr                (jobq_code_hdr),
    .ingest_ct_rd_en              (ingest_ct_rd_en),
    .ingest_ct_rd_addr            (ingest_ct_rd_addr),
    .ct_ingest_rd_data            (ct_ingest_rd_data),
    .ct_ingest_rd_perr            (ct_ingest_rd_perr),
    .ingest_banks_claim_valid     (ingest_banks_claim_valid),
    .ingest_banks_claim_bank      (ingest_banks_claim_bank),
    .ingest_banks_bank            (ingest_banks_bank),
    .ingest_banks_rd_en           (ingest_banks_rd_en),
    .ingest_banks_rd_addr         (ingest_banks_rd_addr),
    .banks_ingest_rd_data         (banks_ingest_rd_data),
    .banks_ingest_rd_perr         (banks_ingest_rd_perr),
    .ingest_banks_wr_en           (ingest_banks_wr_en),
    .ingest_banks_wr_addr         (ingest_banks_wr_addr),
    .ingest_banks_wr_mask         (ingest_banks_wr_mask),
    .ingest_banks_wr_data         (ingest_banks_wr_data),
    .out_ingest_release_valid     (out_ingest_release_valid),
    .out_ingest_release_bank      (out_ingest_release_bank),
    .ingest_core_tok_valid        (ingest_core_tok_valid),
    .ingest_core_tok              (ingest_core_tok),
    .core_ingest_tok_ready        (core_ingest_tok_ready)
  );

  nyl_banks #(
    .Lanes        (Lanes),
    .EarlyDecision(EarlyDecision)
  ) u_banks (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .ingest_banks_claim_valid(ingest_banks_claim_valid),
    .ingest_banks_claim_bank (ingest_banks_claim_bank),
    .ingest_core_tok_valid   (ingest_core_tok_valid),
    .core_ingest_tok_ready   (core_ingest_tok_ready),
    .ingest_core_tok_bank    (ingest_core_tok.bank),
    .core_out_tok_valid      (core_out_tok_valid),
    .out_core_tok_ready      (out_core_tok_ready),
    .core_out_tok_bank       (core_out_tok.bank),
    .out_ingest_release_valid(out_ingest_release_valid),
    .out_ingest_release_bank (out_ingest_release_bank),
    .ingest_banks_bank       (ingest_banks_bank),
    .ingest_banks_rd_en      (ingest_banks_rd_en),
    .ingest_banks_rd_addr    (ingest_banks_rd_addr),
    .banks_ingest_rd_data    (banks_ingest_rd_data),
    .banks_ingest_rd_perr    (banks_ingest_rd_perr),
    .ingest_banks_wr_en      (ingest_banks_wr_en),
    .ingest_banks_wr_addr    (ingest_banks_wr_addr),
    .ingest_banks_wr_mask    (ingest_banks_wr_mask),
    .ingest_banks_wr_data    (ingest_banks_wr_data),
    .core_banks_bank         (core_banks_bank),
    .core_banks_rd_en        (core_banks_rd_en),
    .core_banks_rd_addr      (core_banks_rd_addr),
    .banks_core_rd_data      (banks_core_rd_data),
    .banks_core_rd_perr      (banks_core_rd_perr),
    .core_banks_wr_en        (core_banks_wr_en),
    .core_banks_wr_addr      (core_banks_wr_addr),
    .core_banks_wr_mask      (core_banks_wr_mask),
    .core_banks_wr_data      (core_banks_wr_data),
    .out_banks_bank          (out_banks_bank),
    .out_banks_rd_en         (out_banks_rd_en),
    .out_banks_rd_addr       (out_banks_rd_addr),
    .banks_out_rd_data       (banks_out_rd_data),
    .banks_out_rd_perr       (banks_out_rd_perr)
  );

  // ===========================================================================
  // Decoder core
  // ===========================================================================

  nyl_core #(
    .Lanes        (Lanes),
    .EarlyDecision(EarlyDecision)
  ) u_core (
    .clk                  (clk),
    .rst_n                (rst_sync_n),
    .ingest_core_tok_valid(ingest_core_tok_valid),
    .ingest_core_tok      (ingest_core_tok),
    .core_ingest_tok_ready(core_ingest_tok_ready),
    .core_out_tok_valid   (core_out_tok_valid),
    .core_out_tok         (core_out_tok),
    .out_core_tok_ready   (out_core_tok_ready),
    .jobq_abort           (jobq_abort),
    .jobq_code_hdr        (jobq_code_hdr),
    .core_ct_rd_en        (core_ct_rd_en),
    .core_ct_rd_addr      (core_ct_rd_addr),
    .ct_core_rd_data      (ct_core_rd_data),
    .ct_core_rd_perr      (ct_core_rd_perr),
    .core_banks_bank      (core_banks_bank),
    .core_banks_rd_en     (core_banks_rd_en),
    .core_banks_rd_addr   (core_banks_rd_addr),
    .banks_core_rd_data   (banks_core_rd_data),
    .banks_core_rd_perr   (banks_core_rd_perr),
    .core_banks_wr_en     (core_banks_wr_en),
    .core_banks_wr_addr   (core_banks_wr_addr),
    .core_banks_wr_mask   (core_banks_wr_mask),
    .core_banks_wr_data   (core_banks_wr_data),
    .core_jobq_perf       (core_jobq_perf)
  );

  // ===========================================================================
  // Output
  // ===========================================================================

  nyl_out #(
    .Lanes(Lanes)
  ) u_out (
    .clk                     (clk),
    .rst_n                   (rst_sync_n),
    .core_out_tok_valid      (core_out_tok_valid),
    .core_out_tok            (core_out_tok),
    .out_core_tok_ready      (out_core_tok_ready),
    .out_banks_bank          (out_banks_bank),
    .out_banks_rd_en         (out_banks_rd_en),
    .out_banks_rd_addr       (out_banks_rd_addr),
    .banks_out_rd_data       (banks_out_rd_data),
    .banks_out_rd_perr       (banks_out_rd_perr),
    .out_ingest_release_valid(out_ingest_release_valid),
    .out_ingest_release_bank (out_ingest_release_bank),
    .m_axis_tvalid           (m_axis_tvalid),
    .m_axis_tready           (m_axis_tready),
    .m_axis_tdata            (m_axis_tdata),
    .m_axis_tlast            (m_axis_tlast),
    .m_axis_tid              (m_axis_tid),
    .m_axis_tuser            (m_axis_tuser),
    .out_jobq_cpl_valid      (out_jobq_cpl_valid),
    .out_jobq_cpl            (out_jobq_cpl),
    .out_jobq_cpl_slot       (out_jobq_cpl_slot),
    .out_jobq_cpl_late_abort (out_jobq_cpl_late_abort),
    .jobq_out_cpl_ready      (jobq_out_cpl_ready),
    .jobq_abort              (jobq_abort),
    .jobq_code_hdr           (jobq_code_hdr)
  );

endmodule
