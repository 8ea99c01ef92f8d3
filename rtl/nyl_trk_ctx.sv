// =============================================================================
// nyl_trk_ctx.sv
// Context table, valid flags, held writes and lookups
// =============================================================================

module nyl_trk_ctx
  import nyl_trk_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Estimator reads
    input  logic                           est_ctx_rd_valid,
    input  logic             [TrkCtxW-1:0] est_ctx_rd_ctx,
    output logic                           ctx_est_rd_ready,
    output logic                           ctx_est_rsp_valid,
    output nyl_trk_ctx_rsp_t               ctx_est_rsp,
    // Estimator writes and hold
    input  logic                           est_ctx_wr_valid,
    input  logic             [TrkCtxW-1:0] est_ctx_wr_ctx,
    input  nyl_trk_ctx_t                   est_ctx_wr_word,
    input  logic                           est_ctx_hold,
    input  logic             [TrkCtxW-1:0] est_ctx_hold_ctx,
    // Register commands
    input  logic                           regs_ctx_cmd_valid,
    input  nyl_trk_ctx_cmd_t               regs_ctx_cmd,
    output logic                           ctx_regs_cmd_done,
    output nyl_trk_ctx_rsp_t               ctx_regs_rsp,
    // Lookup port
    input  logic                           lkp_valid,
    output logic                           lkp_ready,
    input  logic             [TrkCtxW-1:0] lkp_ctx,
    output logic                           lkp_rsp_valid,
    output nyl_trk_dac_t                   lkp_rsp_offset,
    output logic                           lkp_rsp_error
);

  localparam int unsigned RoundW = TrkOffsetW + 1;
  localparam int unsigned StepW = RoundW - TrkFracW;
  localparam logic signed [RoundW-1:0] RoundHalf = RoundW'(1 << (TrkFracW - 1));
  localparam logic signed [StepW-1:0] DacMax = StepW'((1 << (TrkDacW - 1)) - 1);
  localparam logic signed [StepW-1:0] DacMin = -StepW'(1 << (TrkDacW - 1));

  // ===========================================================================
  // Reset release
  // ===========================================================================

  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Register command
  // ===========================================================================

  // nyl_trk_regs holds the command fields until done, so only the pending
  // flag is kept here
  logic cmd_wait_q;
  logic cmd_pending;
  logic apb_wr_wait;
  logic apb_wr_land;
  logic apb_rd_take;
  logic hold_match;

  assign cmd_pending = regs_ctx_cmd_valid | cmd_wait_q;
  assign apb_wr_wait = cmd_pending & regs_ctx_cmd.write;
  assign hold_match  = est_ctx_hold & (est_ctx_hold_ctx == regs_ctx_cmd.ctx);

  // The estimator's write goes first, and a held context takes no APB write
  assign apb_wr_land = apb_wr_wait & ~est_ctx_wr_valid & ~hold_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wait_q <= 1'b0;
    end else begin
      cmd_wait_q <= cmd_pending & ~apb_wr_land & ~apb_rd_take;
    end
  end

  // ===========================================================================
  // Read port arbitration
  // ===========================================================================

  logic est_blocked;
  logic est_rd_grant;
  logic lkp_take;
  logic rd_request;

  // A waiting APB write to the same context lands before the estimator reads
  assign est_blocked = apb_wr_wait & (regs_ctx_cmd.ctx == est_ctx_rd_ctx);
  assign est_rd_grant = est_ctx_rd_valid & ~est_blocked;
  assign ctx_est_rd_ready = ~est_blocked;

  assign apb_rd_take = cmd_pending & ~regs_ctx_cmd.write & ~est_rd_grant;

  assign lkp_ready = ready_q & ~est_rd_grant & ~apb_rd_take;
  assign lkp_take = lkp_valid & lkp_ready;

  assign rd_request = est_rd_grant | apb_rd_take | lkp_take;

  // ===========================================================================
  // Table ports
  // ===========================================================================

  logic         [TrkCtxW-1:0] rd_ctx;
  logic         [TrkCtxW-1:0] wr_ctx;
  nyl_trk_ctx_t               wr_word;
  logic                       wr_en;
  logic                       rd_collide;
  logic                       table_rd_en;
  nyl_trk_ctx_t               table_rd_word;
  logic                       table_rd_perr;

  // The lookup address reaches the macro pins from lkp_ctx through this mux
  // and the row compare only, so that every requester reads in its grant cycle
  always_comb begin
    if (est_rd_grant) begin
      rd_ctx = est_ctx_rd_ctx;
    end else if (apb_rd_take) begin
      rd_ctx = regs_ctx_cmd.ctx;
    end else begin
      rd_ctx = lkp_ctx;
    end
  end

  assign wr_en = est_ctx_wr_valid | apb_wr_land;
  assign wr_ctx = est_ctx_wr_valid ? est_ctx_wr_ctx : regs_ctx_cmd.ctx;
  assign wr_word = est_ctx_wr_valid ? est_ctx_wr_word : regs_ctx_cmd.word;

  // The macro gives no read-during-write result, so a read of the row being
  // written is dropped and the written word is forwarded instead
  assign rd_collide = wr_en & (rd_ctx == wr_ctx);
  assign table_rd_en = rd_request & ~rd_collide;

  nyl_ram_1r1w #(
      .Depth  (TrkContexts),
      .Width  (TrkCtxWordW),
      .Granule(TrkCtxWordW)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_ctx),
      .wr_mask(1'b1),
      .wr_data(wr_word),
      .rd_en  (table_rd_en),
      .rd_addr(rd_ctx),
      .rd_data(table_rd_word),
      .rd_perr(table_rd_perr)
  );

  // ===========================================================================
  // Valid flags
  // ===========================================================================

  logic [TrkContexts-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (apb_wr_land) begin
      valid_q[regs_ctx_cmd.ctx] <= 1'b1;
    end
  end

  // ===========================================================================
  // Read result
  // ===========================================================================

  // The flag is read a cycle late, which is when it already includes a write
  // that landed in the cycle of the read
  logic                           rd_est_q;
  logic                           rd_lkp_q;
  logic                           forward_q;
  logic             [TrkCtxW-1:0] rd_ctx_q;
  nyl_trk_ctx_t                   forward_word_q;
  nyl_trk_ctx_rsp_t               rd_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_est_q  <= 1'b0;
      rd_lkp_q  <= 1'b0;
      forward_q <= 1'b0;
      rd_ctx_q  <= '0;
    end else begin
      rd_est_q  <= est_rd_grant;
      rd_lkp_q  <= lkp_take;
      forward_q <= rd_request & rd_collide;
      if (rd_request) begin
        rd_ctx_q <= rd_ctx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_request && rd_collide) begin
      forward_word_q <= wr_word;
    end
  end

  always_comb begin
    rd_rsp.word  = forward_q ? forward_word_q : table_rd_word;
    rd_rsp.perr  = ~forward_q & table_rd_perr;
    rd_rsp.valid = valid_q[rd_ctx_q];
  end

  // ===========================================================================
  // Estimator and command responses
  // ===========================================================================

  logic             est_rsp_valid_q;
  nyl_trk_ctx_rsp_t est_rsp_q;
  logic             cmd_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_rsp_valid_q <= 1'b0;
      cmd_done_q      <= 1'b0;
    end else begin
      est_rsp_valid_q <= rd_est_q;
      cmd_done_q      <= apb_rd_take | apb_wr_land;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_est_q) begin
      est_rsp_q <= rd_rsp;
    end
  end

  assign ctx_est_rsp_valid = est_rsp_valid_q;
  assign ctx_est_rsp       = est_rsp_q;

  // Read data goes to nyl_trk_regs straight from the table output, so that
  // CTX_RDATA0 and CTX_RDATA1 are loaded in the cycle of done
  assign ctx_regs_cmd_done = cmd_done_q;
  assign ctx_regs_rsp      = rd_rsp;

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  logic                         lkp_word_valid_q;
  logic                         lkp_word_error_q;
  nyl_trk_offset_t              lkp_word_offset_q;
  logic signed     [RoundW-1:0] lkp_sum;
  logic signed     [ StepW-1:0] lkp_step;
  nyl_trk_dac_t                 lkp_clamped;
  logic                         lkp_rsp_valid_q;
  logic                         lkp_rsp_error_q;
  nyl_trk_dac_t                 lkp_rsp_offset_q;

  // Table word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_word_valid_q  <= 1'b0;
      lkp_word_error_q  <= 1'b0;
      lkp_word_offset_q <= '0;
    end else begin
      lkp_word_valid_q <= rd_lkp_q;
      if (rd_lkp_q) begin
        lkp_word_error_q  <= ~rd_rsp.valid | rd_rsp.perr;
        lkp_word_offset_q <= rd_rsp.word.offset;
      end
    end
  end

  // Round half up, then saturate
  assign lkp_sum  = RoundW'(lkp_word_offset_q) + RoundHalf;
  assign lkp_step = StepW'(lkp_sum >>> TrkFracW);

  always_comb begin
    if (lkp_step > DacMax) begin
      lkp_clamped = TrkDacW'(DacMax);
    end else if (lkp_step < DacMin) begin
      lkp_clamped = TrkDacW'(DacMin);
    end else begin
      lkp_clamped = TrkDacW'(lkp_step);
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_rsp_valid_q  <= 1'b0;
      lkp_rsp_error_q  <= 1'b0;
      lkp_rsp_offset_q <= '0;
    end else begin
      lkp_rsp_valid_q <= lkp_word_valid_q;
      if (lkp_word_valid_q) begin
        lkp_rsp_error_q  <= lkp_word_error_q;
        lkp_rsp_offset_q <= lkp_word_error_q ? '0 : lkp_clamped;
      end
    end
  end

  assign lkp_rsp_valid  = lkp_rsp_valid_q;
  assign lkp_rsp_error  = lkp_rsp_error_q;
  assign lkp_rsp_offset = lkp_rsp_offset_q;

endmodule
