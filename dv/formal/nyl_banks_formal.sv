// =============================================================================
// nyl_banks_formal.sv
// Proof harness for bank ownership and hand-over
// =============================================================================

module nyl_banks_formal
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ingest_banks_claim_valid,
    input logic                       ingest_banks_claim_bank,
    input logic                       ingest_core_tok_valid,
    input logic                       core_ingest_tok_ready,
    input logic                       ingest_core_tok_bank,
    input logic                       core_out_tok_valid,
    input logic                       out_core_tok_ready,
    input logic                       core_out_tok_bank,
    input logic                       out_ingest_release_valid,
    input logic                       out_ingest_release_bank,
    input logic                       ingest_banks_bank,
    input logic                       ingest_banks_rd_en,
    input logic           [ ColW-1:0] ingest_banks_rd_addr,
    input logic                       ingest_banks_wr_en,
    input logic           [ ColW-1:0] ingest_banks_wr_addr,
    input logic           [Lanes-1:0] ingest_banks_wr_mask,
    input nyl_post_lane_t [Lanes-1:0] ingest_banks_wr_data,
    input logic                       core_banks_bank,
    input logic                       core_banks_rd_en,
    input logic           [ ColW-1:0] core_banks_rd_addr,
    input logic                       core_banks_wr_en,
    input logic           [ ColW-1:0] core_banks_wr_addr,
    input logic           [Lanes-1:0] core_banks_wr_mask,
    input nyl_post_lane_t [Lanes-1:0] core_banks_wr_data,
    input logic                       out_banks_bank,
    input logic                       out_banks_rd_en,
    input logic           [ ColW-1:0] out_banks_rd_addr,
    input logic           [ ColW-1:0] column
);

  localparam int unsigned NumBanks = 2;

  // Slicing of the unit, read with --allow-hierarchical-const
  localparam int unsigned Slices = u_banks.Slices;
  localparam int unsigned SliceLanes = u_banks.SliceLanes;

  typedef enum logic [1:0] {
    OwnerNone   = 2'd0,
    OwnerIngest = 2'd1,
    OwnerCore   = 2'd2,
    OwnerOut    = 2'd3
  } owner_e;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ===========================================================================
  // Tracked column, any value held for the whole trace
  // ===========================================================================

  logic [ColW-1:0] column_q;

  always_ff @(posedge clk) begin
    column_q <= column;
  end

  always_comb begin
    if (!first_q) assume (column == column_q && column < ColW'(MaxCols));
  end

  // ===========================================================================
  // Unit with free inputs
  // ===========================================================================

  nyl_post_lane_t [Lanes-1:0] banks_ingest_rd_data;
  nyl_post_lane_t [Lanes-1:0] banks_core_rd_data;
  nyl_post_lane_t [Lanes-1:0] banks_out_rd_data;
  logic                       banks_ingest_rd_perr;
  logic                       banks_core_rd_perr;
  logic                       banks_out_rd_perr;

  nyl_banks #(
      .Lanes        (Lanes),
      .EarlyDecision(1'b1)
  ) u_banks (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingest_banks_claim_valid(ingest_banks_claim_valid),
      .ingest_banks_claim_bank (ingest_banks_claim_bank),
      .ingest_core_tok_valid   (ingest_core_tok_valid),
      .core_ingest_tok_ready   (core_ingest_tok_ready),
      .ingest_core_tok_bank    (ingest_core_tok_bank),
      .core_out_tok_valid      (core_out_tok_valid),
      .out_core_tok_ready      (out_core_tok_ready),
      .core_out_tok_bank       (core_out_tok_bank),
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
  // Neighbour contract
  // ===========================================================================

  // The hand-over events follow the bank cycle, as the checkers of nyl_ingest,
  // nyl_core and nyl_out assert. Accesses stay free, so a user can address a
  // bank it does not own.
  owner_e [NumBanks-1:0] owner_q;
  logic   [NumBanks-1:0] claim_at;
  logic   [NumBanks-1:0] decode_at;
  logic   [NumBanks-1:0] output_at;
  logic   [NumBanks-1:0] release_at;
  logic   [NumBanks-1:0] token_at;
  logic   [NumBanks-1:0] out_token_at;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      claim_at[b]     = ingest_banks_claim_valid && ingest_banks_claim_bank == 1'(b);
      token_at[b]     = ingest_core_tok_valid && ingest_core_tok_bank == 1'(b);
      out_token_at[b] = core_out_tok_valid && core_out_tok_bank == 1'(b);
      decode_at[b]    = token_at[b] && core_ingest_tok_ready;
      output_at[b]    = out_token_at[b] && out_core_tok_ready;
      release_at[b]   = out_ingest_release_valid && out_ingest_release_bank == 1'(b);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (claim_at[b]) assume (owner_q[b] == OwnerNone);
        if (token_at[b]) assume (owner_q[b] == OwnerIngest);
        if (out_token_at[b]) assume (owner_q[b] == OwnerCore);
        if (release_at[b]) assume (owner_q[b] == OwnerOut);
      end
    end
  end

  // Owner from the hand-over events alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '{default: OwnerNone};
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (claim_at[b]) begin
          owner_q[b] <= OwnerIngest;
        end else if (decode_at[b]) begin
          owner_q[b] <= OwnerCore;
        end else if (output_at[b]) begin
          owner_q[b] <= OwnerOut;
        end else if (release_at[b]) begin
          owner_q[b] <= OwnerNone;
        end
      end
    end
  end

  // ===========================================================================
  // Read returns
  // ===========================================================================

  // Bank of each user's last read that its owner let through
  logic ingest_read_valid_q;
  logic core_read_valid_q;
  logic out_read_valid_q;
  logic ingest_read_bank_q;
  logic core_read_bank_q;
  logic out_read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_read_valid_q <= 1'b0;
      core_read_valid_q   <= 1'b0;
      out_read_valid_q    <= 1'b0;
      ingest_read_bank_q  <= 1'b0;
      core_read_bank_q    <= 1'b0;
      out_read_bank_q     <= 1'b0;
    end else begin
      ingest_read_valid_q <= ingest_banks_rd_en && owner_q[ingest_banks_bank] == OwnerIngest;
      core_read_valid_q   <= core_banks_rd_en && owner_q[core_banks_bank] == OwnerCore;
      out_read_valid_q    <= out_banks_rd_en && owner_q[out_banks_bank] == OwnerOut;
      ingest_read_bank_q  <= ingest_banks_bank;
      core_read_bank_q    <= core_banks_bank;
      out_read_bank_q     <= out_banks_bank;
    end
  end

  // ===========================================================================
  // Tracked word
  // ===========================================================================

  // The last word each owner wrote at the tracked column, lane by lane
  nyl_post_lane_t [NumBanks-1:0][Lanes-1:0] word_q;
  logic           [NumBanks-1:0][Lanes-1:0] word_known_q;
  nyl_post_lane_t [Lanes-1:0]               ingest_expect_q;
  nyl_post_lane_t [Lanes-1:0]               core_expect_q;
  nyl_post_lane_t [Lanes-1:0]               out_expect_q;
  logic           [Lanes-1:0]               ingest_known_q;
  logic           [Lanes-1:0]               core_known_q;
  logic           [Lanes-1:0]               out_known_q;
  logic                                     ingest_tracked_q;
  logic                                     core_tracked_q;
  logic                                     out_tracked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_known_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (owner_q[b] == OwnerIngest && ingest_banks_wr_en && ingest_banks_bank == 1'(b) &&
              ingest_banks_wr_addr == column && ingest_banks_wr_mask[lane]) begin
            word_known_q[b][lane] <= 1'b1;
          end else if (owner_q[b] == OwnerCore && core_banks_wr_en && core_banks_bank == 1'(b) &&
                       core_banks_wr_addr == column && core_banks_wr_mask[lane]) begin
            word_known_q[b][lane] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (owner_q[b] == OwnerIngest && ingest_banks_wr_en && ingest_banks_bank == 1'(b) &&
            ingest_banks_wr_addr == column && ingest_banks_wr_mask[lane]) begin
          word_q[b][lane] <= ingest_banks_wr_data[lane];
        end else if (owner_q[b] == OwnerCore && core_banks_wr_en && core_banks_bank == 1'(b) &&
                     core_banks_wr_addr == column && core_banks_wr_mask[lane]) begin
          word_q[b][lane] <= core_banks_wr_data[lane];
        end
      end
    end
  end

  // Expected return of a read of the tracked column, before this cycle's write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_tracked_q <= 1'b0;
      core_tracked_q   <= 1'b0;
      out_tracked_q    <= 1'b0;
    end else begin
      ingest_tracked_q <= ingest_banks_rd_en && owner_q[ingest_banks_bank] == OwnerIngest &&
          ingest_banks_rd_addr == column;
      core_tracked_q   <= core_banks_rd_en && owner_q[core_banks_bank] == OwnerCore &&
          core_banks_rd_addr == column;
      out_tracked_q    <= out_banks_rd_en && owner_q[out_banks_bank] == OwnerOut &&
          out_banks_rd_addr == column;
    end
  end

  always_ff @(posedge clk) begin
    ingest_expect_q <= word_q[ingest_banks_bank];
    ingest_known_q  <= word_known_q[ingest_banks_bank];
    core_expect_q   <= word_q[core_banks_bank];
    core_known_q    <= word_known_q[core_banks_bank];
    out_expect_q    <= word_q[out_banks_bank];
    out_known_q     <= word_known_q[out_banks_bank];
  end

  // A read of the tracked column returns what the owners last wrote there,
  // so no write of another user and no lost write lies between
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always_comb begin
      if (rst_n) begin
        p_ingest_data :
        assert (!(ingest_tracked_q && ingest_known_q[lane]) ||
                banks_ingest_rd_data[lane] == ingest_expect_q[lane]);

        p_core_data :
        assert (!(core_tracked_q && core_known_q[lane]) ||
                banks_core_rd_data[lane] == core_expect_q[lane]);

        p_out_data :
        assert (!(out_tracked_q && out_known_q[lane]) ||
                banks_out_rd_data[lane] == out_expect_q[lane]);
      end
    end
  end

  // Reachability, checked by the cover run: the output reads a written word
  // after two hand-overs
  always_comb begin
    if (rst_n) begin
      c_out_reads_word : cover (out_tracked_q && out_known_q != '0);
    end
  end

  // The stored word matches, which makes the data properties inductive
  for (genvar b = 0; b < NumBanks; b++) begin : g_word
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      nyl_post_lane_t [SliceLanes-1:0] stored;

      assign stored = u_banks.gen_bank[b].gen_slice[s].u_ram.mem[column][0].data;

      for (genvar lane = 0; lane < SliceLanes; lane++) begin : g_lane
        always_comb begin
          if (rst_n) begin
            h_stored :
            assert (!word_known_q[b][s*SliceLanes+lane] ||
                    stored[lane] == word_q[b][s*SliceLanes+lane]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic ingest_write;
    logic core_write;
    logic ingest_read;
    logic core_read;
    logic out_read;

    assign ingest_write = ingest_banks_wr_en && ingest_banks_bank == 1'(b);
    assign core_write   = core_banks_wr_en && core_banks_bank == 1'(b);
    assign ingest_read  = ingest_banks_rd_en && ingest_banks_bank == 1'(b);
    assign core_read    = core_banks_rd_en && core_banks_bank == 1'(b);
    assign out_read     = out_banks_rd_en && out_banks_bank == 1'(b);

    // One owner, and it changes only at the hand-over events
    always_comb begin
      if (rst_n) begin
        p_one_owner :
        assert (2'(u_banks.owner[b].ingest) + 2'(u_banks.owner[b].core) +
                2'(u_banks.owner[b].out) <= 2'd1 &&
                u_banks.owner[b].ingest == (owner_q[b] == OwnerIngest) &&
                u_banks.owner[b].core == (owner_q[b] == OwnerCore) &&
                u_banks.owner[b].out == (owner_q[b] == OwnerOut));
      end
    end

    // Every slice routes by its own copy of the owner
    for (genvar s = 0; s < Slices; s++) begin : g_slice
      logic ram_write;
      logic ram_read;

      assign ram_write = u_banks.ram_wr_en[b][s];
      assign ram_read  = u_banks.ram_rd_en[b][s];

      always_comb begin
        if (rst_n) begin
          p_slice_owner :
          assert (u_banks.slice_owner_q[b][s] == u_banks.owner[b]);

          // Only the owner writes, and every write of the owner lands
          p_write_owner :
          assert (ram_write == ((owner_q[b] == OwnerIngest && ingest_write) ||
                                (owner_q[b] == OwnerCore && core_write)));

          p_write_ingest_port :
          assert (!(ram_write && owner_q[b] == OwnerIngest) ||
                  (u_banks.ram_wr_addr[b][s] == ingest_banks_wr_addr &&
                   u_banks.ram_wr_mask[b][s*SliceLanes+:SliceLanes] ==
                   ingest_banks_wr_mask[s*SliceLanes+:SliceLanes] &&
                   u_banks.ram_wr_lanes[b][s*SliceLanes+:SliceLanes] ==
                   ingest_banks_wr_data[s*SliceLanes+:SliceLanes]));

          p_write_core_port :
          assert (!(ram_write && owner_q[b] == OwnerCore) ||
                  (u_banks.ram_wr_addr[b][s] == core_banks_wr_addr &&
                   u_banks.ram_wr_mask[b][s*SliceLanes+:SliceLanes] ==
                   core_banks_wr_mask[s*SliceLanes+:SliceLanes] &&
                   u_banks.ram_wr_lanes[b][s*SliceLanes+:SliceLanes] ==
                   core_banks_wr_data[s*SliceLanes+:SliceLanes]));

          // Only the owner reads, at its own address
          p_read_owner :
          assert (ram_read == ((owner_q[b] == OwnerIngest && ingest_read) ||
                               (owner_q[b] == OwnerCore && core_read) ||
                               (owner_q[b] == OwnerOut && out_read)));

          p_read_port :
          assert (!ram_read ||
                  u_banks.ram_rd_addr[b][s] == (owner_q[b] == OwnerCore ? core_banks_rd_addr :
                                                owner_q[b] == OwnerOut ? out_banks_rd_addr :
                                                                         ingest_banks_rd_addr));
        end
      end
    end
  end

  // A read let through returns the word of its own bank in the next cycle,
  // also when the bank was handed on in the cycle of the read
  always_comb begin
    if (rst_n) begin
      p_ingest_return :
      assert (!ingest_read_valid_q ||
              (banks_ingest_rd_data == u_banks.ram_rd_lanes[ingest_read_bank_q] &&
               banks_ingest_rd_perr == |u_banks.ram_rd_perr[ingest_read_bank_q]));

      p_core_return :
      assert (!core_read_valid_q ||
              (banks_core_rd_data == u_banks.ram_rd_lanes[core_read_bank_q] &&
               banks_core_rd_perr == |u_banks.ram_rd_perr[core_read_bank_q]));

      p_out_return :
      assert (!out_read_valid_q ||
              (banks_out_rd_data == u_banks.ram_rd_lanes[out_read_bank_q] &&
               banks_out_rd_perr == |u_banks.ram_rd_perr[out_read_bank_q]));
    end
  end

endmodule
