// =============================================================================
// nyl_banks_checker.sv
// Bank ownership and state transition assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_banks_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       ingest_banks_claim_valid,
    input logic       ingest_banks_claim_bank,
    input logic       ingest_core_tok_valid,
    input logic       core_ingest_tok_ready,
    input logic       ingest_core_tok_bank,
    input logic       core_out_tok_valid,
    input logic       core_out_tok_bank,
    input logic       out_ingest_release_valid,
    input logic       out_ingest_release_bank,
    input logic       ingest_banks_bank,
    input logic       ingest_banks_rd_en,
    input logic       ingest_banks_wr_en,
    input logic       core_banks_bank,
    input logic       core_banks_rd_en,
    input logic       core_banks_wr_en,
    input logic       out_banks_bank,
    input logic       out_banks_rd_en,
    input logic [1:0] bank_loading,
    input logic [1:0] bank_ready,
    input logic [1:0] bank_decoding,
    input logic [1:0] bank_output
);

  logic [1:0] bank_free;
  logic [1:0] ingest_access;
  logic [1:0] core_access;
  logic [1:0] out_access;
  logic [1:0] claim_at;
  logic [1:0] token_at;
  logic [1:0] out_token_at;
  logic [1:0] release_at;

  // Per-bank events
  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      bank_free[b] = !(bank_loading[b] || bank_ready[b] || bank_decoding[b] || bank_output[b]);
      ingest_access[b] = (ingest_banks_rd_en || ingest_banks_wr_en) && (ingest_banks_bank == 1'(b));
      core_access[b] = (core_banks_rd_en || core_banks_wr_en) && (core_banks_bank == 1'(b));
      out_access[b] = out_banks_rd_en && (out_banks_bank == 1'(b));
      claim_at[b] = ingest_banks_claim_valid && (ingest_banks_claim_bank == 1'(b));
      token_at[b] = ingest_core_tok_valid && (ingest_core_tok_bank == 1'(b));
      out_token_at[b] = core_out_tok_valid && (core_out_tok_bank == 1'(b));
      release_at[b] = out_ingest_release_valid && (out_ingest_release_bank == 1'(b));
    end
  end

  // ===========================================================================
  // Ownership
  // ===========================================================================

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    a_state_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        {bank_free[b], bank_loading[b], bank_ready[b], bank_decoding[b], bank_output[b]}
    ));

    a_ingest_owns :
    assert property (@(posedge clk) disable iff (!rst_n) ingest_access[b] |-> bank_loading[b]);

    a_core_owns :
    assert property (@(posedge clk) disable iff (!rst_n) core_access[b] |-> bank_decoding[b]);

    a_out_owns :
    assert property (@(posedge clk) disable iff (!rst_n) out_access[b] |-> bank_output[b]);

    // =========================================================================
    // Events against states
    // =========================================================================

    a_claim_free :
    assert property (@(posedge clk) disable iff (!rst_n) claim_at[b] |-> bank_free[b]);

    a_token_loaded :
    assert property (@(posedge clk) disable iff (!rst_n)
      token_at[b] |-> bank_loading[b] || bank_ready[b]);

    a_ready_offered :
    assert property (@(posedge clk) disable iff (!rst_n) bank_ready[b] |-> token_at[b]);

    a_token_decoded :
    assert property (@(posedge clk) disable iff (!rst_n) out_token_at[b] |-> bank_decoding[b]);

    a_release_output :
    assert property (@(posedge clk) disable iff (!rst_n) release_at[b] |-> bank_output[b]);

    // =========================================================================
    // Transitions
    // =========================================================================

    a_from_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_free[b] |=> bank_free[b] || bank_loading[b]);

    a_from_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_loading[b] |=> bank_loading[b] || bank_ready[b] || bank_decoding[b]);

    a_from_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_ready[b] |=> bank_ready[b] || bank_decoding[b]);

    a_from_decoding :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_decoding[b] |=> bank_decoding[b] || bank_output[b]);

    a_from_output :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_output[b] |=> bank_output[b] || bank_free[b]);
  end

  // Both banks are LOADING only while the initial syndrome of the older one is
  // computed and the newer one is written, so writes go to the newer claim
  logic newest_claim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_claim_q <= 1'b0;
    end else if (ingest_banks_claim_valid) begin
      newest_claim_q <= ingest_banks_claim_bank;
    end
  end

  a_one_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    &bank_loading && ingest_banks_wr_en |-> ingest_banks_bank == newest_claim_q);

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_both_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    bank_decoding[0] && (bank_loading[1] || bank_ready[1]));

  c_token_passthrough :
  cover property (@(posedge clk) disable iff (!rst_n)
    ingest_core_tok_valid && core_ingest_tok_ready && (bank_loading != '0));

endmodule

bind nyl_banks nyl_banks_checker u_nyl_banks_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ingest_banks_claim_valid(ingest_banks_claim_valid),
    .ingest_banks_claim_bank (ingest_banks_claim_bank),
    .ingest_core_tok_valid   (ingest_core_tok_valid),
    .core_ingest_tok_ready   (core_ingest_tok_ready),
    .ingest_core_tok_bank    (ingest_core_tok_bank),
    .core_out_tok_valid      (core_out_tok_valid),
    .core_out_tok_bank       (core_out_tok_bank),
    .out_ingest_release_valid(out_ingest_release_valid),
    .out_ingest_release_bank (out_ingest_release_bank),
    .ingest_banks_bank       (ingest_banks_bank),
    .ingest_banks_rd_en      (ingest_banks_rd_en),
    .ingest_banks_wr_en      (ingest_banks_wr_en),
    .core_banks_bank         (core_banks_bank),
    .core_banks_rd_en        (core_banks_rd_en),
    .core_banks_wr_en        (core_banks_wr_en),
    .out_banks_bank          (out_banks_bank),
    .out_banks_rd_en         (out_banks_rd_en),
    .bank_loading            (bank_loading),
    .bank_ready              (bank_ready),
    .bank_decoding           (bank_decoding),
    .bank_output             (bank_output)
);
