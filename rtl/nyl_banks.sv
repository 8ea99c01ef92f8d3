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

  // A bank is built from slices, each with its own RAM wrapper, so that one
  // address or enable net reaches the macros of one slice only (ten tiles)
  // rather than all 80 tiles of a full-size bank. A slice fills whole 64-bit
  // macro words with its lanes and their parity bits, so the slicing adds no
  // macro: 32 lanes of 10 stored bits, or 64 lanes of 9 without early decision.
  localparam int unsigned StoredLaneW = LaneW + 1;
  localparam int unsigned WholeLanes = ((32 * StoredLaneW) % 64 == 0) ? 32 : 64;
  localparam int unsigned SliceLanes = (Lanes % WholeLanes == 0) ? WholeLanes : Lanes;
  localparam int unsigned Slices = Lanes / SliceLanes;
  localparam int unsigned SliceW = SliceLanes * LaneW;

  typedef struct packed {
    logic ingest;
    logic core;
    logic out;
  } bank_owner_t;

  bank_owner_t    [NumBanks-1:0]                       owner;
  bank_owner_t    [NumBanks-1:0]                       owner_d;
  bank_owner_t    [NumBanks-1:0][Slices-1:0]           slice_owner_q;

  logic           [NumBanks-1:0][Slices-1:0]           ram_wr_en;
  logic           [NumBanks-1:0][Slices-1:0][ColW-1:0] ram_wr_addr;
  logic           [NumBanks-1:0][ Lanes-1:0]           ram_wr_mask;
  nyl_post_lane_t [NumBanks-1:0][ Lanes-1:0]           ram_wr_lanes;
  logic           [NumBanks-1:0][Slices-1:0]           ram_rd_en;
  logic           [NumBanks-1:0][Slices-1:0][ColW-1:0] ram_rd_addr;

  // Owner by state
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      owner[b].ingest   = bank_loading[b] || bank_ready[b];
      owner[b].core     = bank_decoding[b];
      owner[b].out      = bank_output[b];
      owner_d[b].ingest = (bank_state_d[b] == BankLoading) || (bank_state_d[b] == BankReady);
      owner_d[b].core   = bank_state_d[b] == BankDecoding;
      owner_d[b].out    = bank_state_d[b] == BankOutput;
    end
  end

  // Every slice keeps its own registered copy of the owner, which selects its
  // address and enables. The keep attribute stops synthesis from merging the
  // copies back into one flop, and with it the address muxes of all slices.
  for (genvar b = 0; b < NumBanks; b++) begin : gen_owner
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slice_owner_q[b][s] <= '0;
        end else begin
          slice_owner_q[b][s] <= owner_d[b];
        end
      end
    end
  end

  // Enables and address muxes per slice
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < Slices; s++) begin
        ram_wr_en[b][s] = (slice_owner_q[b][s].ingest && ingest_banks_wr_en
                           && (ingest_banks_bank == 1'(b)))
                       || (slice_owner_q[b][s].core && core_banks_wr_en
                           && (core_banks_bank == 1'(b)));
        ram_rd_en[b][s] = (slice_owner_q[b][s].ingest && ingest_banks_rd_en
                           && (ingest_banks_bank == 1'(b)))
                       || (slice_owner_q[b][s].core && core_banks_rd_en
                           && (core_banks_bank == 1'(b)))
                       || (slice_owner_q[b][s].out && out_banks_rd_en
                           && (out_banks_bank == 1'(b)));

        if (slice_owner_q[b][s].core) begin
          ram_wr_addr[b][s] = core_banks_wr_addr;
        end else begin
          ram_wr_addr[b][s] = ingest_banks_wr_addr;
        end

        if (slice_owner_q[b][s].core) begin
          ram_rd_addr[b][s] = core_banks_rd_addr;
        end else if (slice_owner_q[b][s].out) begin
          ram_rd_addr[b][s] = out_banks_rd_addr;
        end else begin
          ram_rd_addr[b][s] = ingest_banks_rd_addr;
        end
      end
    end
  end

  // Write data and masks
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (owner[b].core) begin
        ram_wr_mask[b]  = core_banks_wr_mask;
        ram_wr_lanes[b] = core_banks_wr_data;
      end else begin
        ram_wr_mask[b]  = ingest_banks_wr_mask;
        ram_wr_lanes[b] = ingest_banks_wr_data;
      end
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic           [NumBanks-1:0][ WordW-1:0] ram_wr_data;
  logic           [NumBanks-1:0][ WordW-1:0] ram_rd_data;
  logic           [NumBanks-1:0][Slices-1:0] ram_rd_perr;
  nyl_post_lane_t [NumBanks-1:0][ Lanes-1:0] ram_rd_lanes;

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
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      nyl_ram_1r1w #(
          .Depth  (MaxCols),
          .Width  (SliceW),
          .Granule(LaneW)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (ram_wr_en[b][s]),
          .wr_addr(ram_wr_addr[b][s]),
          .wr_mask(ram_wr_mask[b][s*SliceLanes+:SliceLanes]),
          .wr_data(ram_wr_data[b][s*SliceW+:SliceW]),
          .rd_en  (ram_rd_en[b][s]),
          .rd_addr(ram_rd_addr[b][s]),
          .rd_data(ram_rd_data[b][s*SliceW+:SliceW]),
          .rd_perr(ram_rd_perr[b][s])
      );
    end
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
  assign banks_ingest_rd_perr = |ram_rd_perr[ingest_read_bank_s1];
  assign banks_core_rd_data   = ram_rd_lanes[core_read_bank_s1];
  assign banks_core_rd_perr   = |ram_rd_perr[core_read_bank_s1];
  assign banks_out_rd_data    = ram_rd_lanes[out_read_bank_s1];
  assign banks_out_rd_perr    = |ram_rd_perr[out_read_bank_s1];

  // ===========================================================================
  // Fault hook
  // ===========================================================================

`ifndef SYNTHESIS
  typedef struct {
    int unsigned word_addr;
    int unsigned bit_index;
  } fault_t;

  fault_t fault_pending[NumBanks*Slices][$];
  event   fault_event;

  // Bits are numbered as in one bank-wide stored word: the data of every lane
  // first, then one parity bit per lane. The request is handed to the slice
  // that holds the bit, whose wrapper is reached only by a constant index.
  function automatic void fault_flip(input int unsigned bank, input int unsigned word_addr,
                                     input int unsigned bit_index);
    int unsigned slice;
    int unsigned slice_bit;
    if (bank >= NumBanks || bit_index >= WordW + Lanes) begin
      $fatal(1, "%m: fault_flip(%0d, %0d, %0d) is outside the banks", bank, word_addr, bit_index);
    end else if (bit_index < WordW) begin
      slice     = bit_index / SliceW;
      slice_bit = bit_index % SliceW;
    end else begin
      slice     = (bit_index - WordW) / SliceLanes;
      slice_bit = SliceW + (bit_index - WordW) % SliceLanes;
    end
    fault_pending[bank*Slices+slice].push_back('{word_addr: word_addr, bit_index: slice_bit});
    ->fault_event;
  endfunction

  for (genvar b = 0; b < NumBanks; b++) begin : gen_fault
    for (genvar s = 0; s < Slices; s++) begin : gen_slice
      always @(fault_event) begin
        while (fault_pending[b*Slices+s].size() != 0) begin
          fault_t request;
          request = fault_pending[b*Slices+s].pop_front();
          gen_bank[b].gen_slice[s].u_ram.fault_flip(request.word_addr, request.bit_index);
        end
      end
    end
  end
`endif

endmodule
