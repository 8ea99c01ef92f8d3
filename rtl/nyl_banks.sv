// =============================================================================
// nyl_banks.sv
// Posterior banks with ownership states and port routing
// =============================================================================

module nyl_banks
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ingest_banks_claim_valid,
    input  logic                       ingest_banks_claim_bank,
    input  logic                       ingest_core_tok_valid,
    input  logic                       core_ingest_tok_ready,
    input  logic                       ingest_core_tok_bank,
    input  logic                       core_out_tok_valid,
    input  logic                       out_core_tok_ready,
    input  logic                       core_out_tok_bank,
    input  logic                       out_ingest_release_valid,
    input  logic                       out_ingest_release_bank,
    input  logic                       ingest_banks_bank,
    input  logic                       ingest_banks_rd_en,
    input  logic           [ ColW-1:0] ingest_banks_rd_addr,
    output nyl_post_lane_t [Lanes-1:0] banks_ingest_rd_data,
    output logic                       banks_ingest_rd_perr,
    input  logic                       ingest_banks_wr_en,
    input  logic           [ ColW-1:0] ingest_banks_wr_addr,
    input  logic           [Lanes-1:0] ingest_banks_wr_mask,
    input  nyl_post_lane_t [Lanes-1:0] ingest_banks_wr_data,
    input  logic                       core_banks_bank,
    input  logic                       core_banks_rd_en,
    input  logic           [ ColW-1:0] core_banks_rd_addr,
    output nyl_post_lane_t [Lanes-1:0] banks_core_rd_data,
    output logic                       banks_core_rd_perr,
    input  logic                       core_banks_wr_en,
    input  logic           [ ColW-1:0] core_banks_wr_addr,
    input  logic           [Lanes-1:0] core_banks_wr_mask,
    input  nyl_post_lane_t [Lanes-1:0] core_banks_wr_data,
    input  logic                       out_banks_bank,
    input  logic                       out_banks_rd_en,
    input  logic           [ ColW-1:0] out_banks_rd_addr,
    output nyl_post_lane_t [Lanes-1:0] banks_out_rd_data,
    output logic                       banks_out_rd_perr
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned LaneW = PostW + (EarlyDecision ? 1 : 0);
  localparam int unsigned WordW = Lanes * LaneW;

  typedef enum logic [2:0] {
    BankFree     = 3'd0,
    BankLoading  = 3'd1,
    BankReady    = 3'd2,
    BankDecoding = 3'd3,
    BankOutput   = 3'd4
  } bank_state_e;

  // ===========================================================================
  // Bank states
  // ===========================================================================

  bank_state_e [NumBanks-1:0] bank_state_q;
  bank_state_e [NumBanks-1:0] bank_state_d;

  logic        [NumBanks-1:0] bank_loading;
  logic        [NumBanks-1:0] bank_ready;
  logic        [NumBanks-1:0] bank_decoding;
  logic        [NumBanks-1:0] bank_output;

  logic        [NumBanks-1:0] claim_hit;
  logic        [NumBanks-1:0] ready_hit;
  logic        [NumBanks-1:0] decode_hit;
  logic        [NumBanks-1:0] output_hit;
  logic        [NumBanks-1:0] release_hit;

  // Events per bank
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      claim_hit[b]   = ingest_banks_claim_valid && (ingest_banks_claim_bank == 1'(b));
      ready_hit[b]   = ingest_core_tok_valid && (ingest_core_tok_bank == 1'(b));
      decode_hit[b]  = ready_hit[b] && core_ingest_tok_ready;
      output_hit[b]  = core_out_tok_valid && out_core_tok_ready && (core_out_tok_bank == 1'(b));
      release_hit[b] = out_ingest_release_valid && (out_ingest_release_bank == 1'(b));
    end
  end

  // A token accepted in the cycle it is first offered skips READY
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_state_d[b] = bank_state_q[b];
      case (bank_state_q[b])
        BankFree: begin
          if (claim_hit[b]) begin
            bank_state_d[b] = BankLoading;
          end
        end
        BankLoading: begin
          if (decode_hit[b]) begin
            bank_state_d[b] = BankDecoding;
          end else if (ready_hit[b]) begin
            bank_state_d[b] = BankReady;
          end
        end
        BankReady: begin
          if (decode_hit[b]) begin
            bank_state_d[b] = BankDecoding;
          end
        end
        BankDecoding: begin
          if (output_hit[b]) begin
            bank_state_d[b] = BankOutput;
          end
        end
        BankOutput: begin
          if (release_hit[b]) begin
            bank_state_d[b] = BankFree;
          end
        end
        default: bank_state_d[b] = BankFree;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state_q <= '{default: BankFree};
    end else begin
      bank_state_q <= bank_state_d;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      bank_loading[b]  = bank_state_q[b] == BankLoading;
      bank_ready[b]    = bank_state_q[b] == BankReady;
      bank_decoding[b] = bank_state_q[b] == BankDecoding;
      bank_output[b]   = bank_state_q[b] == BankOutput;
    end
  end

  // ===========================================================================
  // Port routing
  // ===========================================================================

  logic [NumBanks-1:0] owner_ingest;
  logic [NumBanks-1:0] owner_core;
  logic [NumBanks-1:0] owner_out;

  logic [NumBanks-1:0] ram_wr_en;
  logic [NumBanks-1:0][ColW-1:0] ram_wr_addr;
  logic [NumBanks-1:0][Lanes-1:0] ram_wr_mask;
  nyl_post_lane_t [NumBanks-1:0][Lanes-1:0] ram_wr_lanes;
  logic [NumBanks-1:0] ram_rd_en;
  logic [NumBanks-1:0][ColW-1:0] ram_rd_addr;

  // Owner by state
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      owner_ingest[b] = bank_loading[b] || bank_ready[b];
      owner_core[b]   = bank_decoding[b];
      owner_out[b]    = bank_output[b];
    end
  end

  // Enables and address muxes
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ram_wr_en[b] = (owner_ingest[b] && ingest_banks_wr_en && (ingest_banks_bank == 1'(b)))
                  || (owner_core[b] && core_banks_wr_en && (core_banks_bank == 1'(b)));
      ram_rd_en[b] = (owner_ingest[b] && ingest_banks_rd_en && (ingest_banks_bank == 1'(b)))
                  || (owner_core[b] && core_banks_rd_en && (core_banks_bank == 1'(b)))
                  || (owner_out[b] && out_banks_rd_en && (out_banks_bank == 1'(b)));

      if (owner_core[b]) begin
        ram_wr_addr[b]  = core_banks_wr_addr;
        ram_wr_mask[b]  = core_banks_wr_mask;
        ram_wr_lanes[b] = core_banks_wr_data;
      end else begin
        ram_wr_addr[b]  = ingest_banks_wr_addr;
        ram_wr_mask[b]  = ingest_banks_wr_mask;
        ram_wr_lanes[b] = ingest_banks_wr_data;
      end

      if (owner_core[b]) begin
        ram_rd_addr[b] = core_banks_rd_addr;
      end else if (owner_out[b]) begin
        ram_rd_addr[b] = out_banks_rd_addr;
      end else begin
        ram_rd_addr[b] = ingest_banks_rd_addr;
      end
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic           [NumBanks-1:0][WordW-1:0] ram_wr_data;
  logic           [NumBanks-1:0][WordW-1:0] ram_rd_data;
  logic           [NumBanks-1:0]            ram_rd_perr;
  nyl_post_lane_t [NumBanks-1:0][Lanes-1:0] ram_rd_lanes;

  // Without early decision the frozen bit is not stored and reads back as zero
  if (EarlyDecision) begin : gen_frozen
    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          ram_wr_data[b][lane*LaneW+:LaneW] = ram_wr_lanes[b][lane];
          ram_rd_lanes[b][lane] = ram_rd_data[b][lane*LaneW+:LaneW];
        end
      end
    end
  end else begin : gen_no_frozen
    logic unused_frozen;

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          ram_wr_data[b][lane*LaneW+:LaneW] = $unsigned(ram_wr_lanes[b][lane].post);
          ram_rd_lanes[b][lane].frozen = 1'b0;
          ram_rd_lanes[b][lane].post = nyl_post_t'(ram_rd_data[b][lane*LaneW+:LaneW]);
        end
      end
    end

    always_comb begin
      unused_frozen = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        unused_frozen ^= ingest_banks_wr_data[lane].frozen ^ core_banks_wr_data[lane].frozen;
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    nyl_ram_1r1w #(
        .Depth  (MaxCols),
        .Width  (WordW),
        .Granule(LaneW)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (ram_wr_en[b]),
        .wr_addr(ram_wr_addr[b]),
        .wr_mask(ram_wr_mask[b]),
        .wr_data(ram_wr_data[b]),
        .rd_en  (ram_rd_en[b]),
        .rd_addr(ram_rd_addr[b]),
        .rd_data(ram_rd_data[b]),
        .rd_perr(ram_rd_perr[b])
    );
  end

  // ===========================================================================
  // Read return
  // ===========================================================================

  // Each user gets the bank it read, held until its next read
  logic ingest_read_bank_s1;
  logic core_read_bank_s1;
  logic out_read_bank_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_read_bank_s1 <= 1'b0;
    end else if (ingest_banks_rd_en) begin
      ingest_read_bank_s1 <= ingest_banks_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_read_bank_s1 <= 1'b0;
    end else if (core_banks_rd_en) begin
      core_read_bank_s1 <= core_banks_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_read_bank_s1 <= 1'b0;
    end else if (out_banks_rd_en) begin
      out_read_bank_s1 <= out_banks_bank;
    end
  end

  assign banks_ingest_rd_data = ram_rd_lanes[ingest_read_bank_s1];
  assign banks_ingest_rd_perr = ram_rd_perr[ingest_read_bank_s1];
  assign banks_core_rd_data   = ram_rd_lanes[core_read_bank_s1];
  assign banks_core_rd_perr   = ram_rd_perr[core_read_bank_s1];
  assign banks_out_rd_data    = ram_rd_lanes[out_read_bank_s1];
  assign banks_out_rd_perr    = ram_rd_perr[out_read_bank_s1];

endmodule
