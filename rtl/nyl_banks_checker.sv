// =============================================================================
// nyl_banks_checker.sv
// Bank ownership and state transition assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_banks_checker #(
    parameter int unsigned Slices = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ingest_banks_claim_valid,
    input logic                        ingest_banks_claim_bank,
    input logic                        ingest_core_tok_valid,
    input logic                        core_ingest_tok_ready,
    input logic                        ingest_core_tok_bank,
    input logic                        core_out_tok_valid,
    input logic                        core_out_tok_bank,
    input logic                        out_ingest_release_valid,
    input logic                        out_ingest_release_bank,
    input logic                        ingest_banks_bank,
    input logic                        ingest_banks_rd_en,
    input logic                        ingest_banks_wr_en,
    input logic                        core_banks_bank,
    input logic                        core_banks_rd_en,
    input logic                        core_banks_wr_en,
    input logic                        out_banks_bank,
    input logic                        out_banks_rd_en,
    input logic [1:0]                  bank_loading,
    input logic [1:0]                  bank_ready,
    input logic [1:0]                  bank_decoding,
    input logic [1:0]                  bank_output,
    input logic [1:0][       2:0]      owner,
    input logic [1:0][Slices-1:0][2:0] slice_owner_q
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

  // ===========================================================================
  // Slice copies of the owner
  // ===========================================================================

  for (genvar b = 0; b < 2; b++) begin : gen_owner
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      a_slice_owner :
      assert property (@(posedge clk) disable iff (!rst_n) slice_owner_q[b][s] == owner[b]);
    end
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

  // ===========================================================================
  // Owner from hand-over events
  // ===========================================================================

  // The owner is followed from the hand-over events alone and compared with
  // the routing of nyl_banks, and lane 0 of every word is kept as its owners
  // last wrote it. The unit's routing, write data and the core's token ready
  // are read by upward names, so this section needs no new ports. The proof in
  // dv/formal covers every lane of a one-lane build and the frozen bit.
  typedef enum logic [1:0] {
    TrackNone   = 2'd0,
    TrackIngest = 2'd1,
    TrackCore   = 2'd2,
    TrackOut    = 2'd3
  } track_owner_e;

  track_owner_e [1:0] track_owner_q;
  logic [1:0] track_output_at;
  logic [1:0] track_ingest_write;
  logic [1:0] track_core_write;
  logic [1:0] track_ingest_read;
  logic [1:0] track_core_read;
  logic [1:0] track_out_read;
  nyl_pkg::nyl_post_t track_word_q[2][nyl_pkg::MaxCols];
  logic [nyl_pkg::MaxCols-1:0] track_known_q[2];
  logic track_ingest_read_q;
  logic track_core_read_q;
  logic track_out_read_q;
  nyl_pkg::nyl_post_t track_ingest_expect_q;
  nyl_pkg::nyl_post_t track_core_expect_q;
  nyl_pkg::nyl_post_t track_out_expect_q;
  int unsigned ingest_write_column;
  int unsigned core_write_column;
  int unsigned ingest_read_column;
  int unsigned core_read_column;
  int unsigned out_read_column;

  assign ingest_write_column = int'(nyl_banks.ingest_banks_wr_addr);
  assign core_write_column   = int'(nyl_banks.core_banks_wr_addr);
  assign ingest_read_column  = int'(nyl_banks.ingest_banks_rd_addr);
  assign core_read_column    = int'(nyl_banks.core_banks_rd_addr);
  assign out_read_column     = int'(nyl_banks.out_banks_rd_addr);

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      track_output_at[b] = out_token_at[b] && nyl_banks.out_core_tok_ready;
      track_ingest_write[b] = ingest_banks_wr_en && ingest_banks_bank == 1'(b);
      track_core_write[b] = core_banks_wr_en && core_banks_bank == 1'(b);
      track_ingest_read[b] = ingest_banks_rd_en && ingest_banks_bank == 1'(b);
      track_core_read[b] = core_banks_rd_en && core_banks_bank == 1'(b);
      track_out_read[b] = out_banks_rd_en && out_banks_bank == 1'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_owner_q <= '{default: TrackNone};
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (claim_at[b]) begin
          track_owner_q[b] <= TrackIngest;
        end else if (token_at[b] && core_ingest_tok_ready) begin
          track_owner_q[b] <= TrackCore;
        end else if (track_output_at[b]) begin
          track_owner_q[b] <= TrackOut;
        end else if (release_at[b]) begin
          track_owner_q[b] <= TrackNone;
        end
      end
    end
  end

  // Lane 0 of every word, as its owners wrote it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_known_q[0] <= '0;
      track_known_q[1] <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (track_owner_q[b] == TrackIngest && track_ingest_write[b] &&
            nyl_banks.ingest_banks_wr_mask[0] && ingest_write_column < nyl_pkg::MaxCols) begin
          track_known_q[b][ingest_write_column] <= 1'b1;
        end
        if (track_owner_q[b] == TrackCore && track_core_write[b] &&
            nyl_banks.core_banks_wr_mask[0] && core_write_column < nyl_pkg::MaxCols) begin
          track_known_q[b][core_write_column] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (track_owner_q[b] == TrackIngest && track_ingest_write[b] &&
          nyl_banks.ingest_banks_wr_mask[0] && ingest_write_column < nyl_pkg::MaxCols) begin
        track_word_q[b][ingest_write_column] <= nyl_banks.ingest_banks_wr_data[0].post;
      end
      if (track_owner_q[b] == TrackCore && track_core_write[b] &&
          nyl_banks.core_banks_wr_mask[0] && core_write_column < nyl_pkg::MaxCols) begin
        track_word_q[b][core_write_column] <= nyl_banks.core_banks_wr_data[0].post;
      end
    end
  end

  // Reads of a known word, with the value before this cycle's write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_ingest_read_q <= 1'b0;
      track_core_read_q   <= 1'b0;
      track_out_read_q    <= 1'b0;
    end else begin
      track_ingest_read_q <= ingest_banks_rd_en &&
          track_owner_q[ingest_banks_bank] == TrackIngest &&
          ingest_read_column < nyl_pkg::MaxCols &&
          track_known_q[ingest_banks_bank][ingest_read_column];
      track_core_read_q <= core_banks_rd_en && track_owner_q[core_banks_bank] == TrackCore &&
          core_read_column < nyl_pkg::MaxCols &&
          track_known_q[core_banks_bank][core_read_column];
      track_out_read_q <= out_banks_rd_en && track_owner_q[out_banks_bank] == TrackOut &&
          out_read_column < nyl_pkg::MaxCols && track_known_q[out_banks_bank][out_read_column];
    end
  end

  always_ff @(posedge clk) begin
    if (ingest_read_column < nyl_pkg::MaxCols) begin
      track_ingest_expect_q <= track_word_q[ingest_banks_bank][ingest_read_column];
    end
    if (core_read_column < nyl_pkg::MaxCols) begin
      track_core_expect_q <= track_word_q[core_banks_bank][core_read_column];
    end
    if (out_read_column < nyl_pkg::MaxCols) begin
      track_out_expect_q <= track_word_q[out_banks_bank][out_read_column];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : gen_track
    a_track_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      (2'(nyl_banks.owner[b].ingest) + 2'(nyl_banks.owner[b].core) +
       2'(nyl_banks.owner[b].out)) <= 2'd1 &&
      nyl_banks.owner[b].ingest == (track_owner_q[b] == TrackIngest) &&
      nyl_banks.owner[b].core == (track_owner_q[b] == TrackCore) &&
      nyl_banks.owner[b].out == (track_owner_q[b] == TrackOut));

    // Every slice follows the tracked owner
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      a_track_write_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        nyl_banks.ram_wr_en[b][s] ==
          ((track_owner_q[b] == TrackIngest && track_ingest_write[b]) ||
           (track_owner_q[b] == TrackCore && track_core_write[b])));

      a_track_write_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        nyl_banks.ram_wr_en[b][s] |->
        (track_owner_q[b] == TrackCore ?
         nyl_banks.ram_wr_addr[b][s] == nyl_banks.core_banks_wr_addr &&
         nyl_banks.ram_wr_mask[b] == nyl_banks.core_banks_wr_mask :
         nyl_banks.ram_wr_addr[b][s] == nyl_banks.ingest_banks_wr_addr &&
         nyl_banks.ram_wr_mask[b] == nyl_banks.ingest_banks_wr_mask));

      a_track_read_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        nyl_banks.ram_rd_en[b][s] |->
        nyl_banks.ram_rd_addr[b][s] ==
          (track_owner_q[b] == TrackCore ? nyl_banks.core_banks_rd_addr :
           track_owner_q[b] == TrackOut ? nyl_banks.out_banks_rd_addr :
           nyl_banks.ingest_banks_rd_addr));

      a_track_read_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
        nyl_banks.ram_rd_en[b][s] ==
          ((track_owner_q[b] == TrackIngest && track_ingest_read[b]) ||
           (track_owner_q[b] == TrackCore && track_core_read[b]) ||
           (track_owner_q[b] == TrackOut && track_out_read[b])));
    end
  end

  // A read of a known word returns it unless its parity flags a fault
  a_track_ingest_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_ingest_read_q |->
    nyl_banks.banks_ingest_rd_perr || nyl_banks.banks_ingest_rd_data[0].post == track_ingest_expect_q);

  a_track_core_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_core_read_q |->
    nyl_banks.banks_core_rd_perr || nyl_banks.banks_core_rd_data[0].post == track_core_expect_q);

  a_track_out_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_out_read_q |->
    nyl_banks.banks_out_rd_perr || nyl_banks.banks_out_rd_data[0].post == track_out_expect_q);

endmodule

bind nyl_banks nyl_banks_checker #(
    .Slices(Slices)
) u_nyl_banks_checker (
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
    .bank_output             (bank_output),
    .owner                   (owner),
    .slice_owner_q           (slice_owner_q)
);
