// =============================================================================
// nyl_trk_est.sv
// Tracking estimator, context update and completion record
// =============================================================================

module nyl_trk_est
  import nyl_trk_pkg::*;
  import nyl_trk_est_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           hist_est_page_valid,
    input  nyl_trk_page_t                  hist_est_page,
    output logic                           est_hist_page_ready,
    output logic                           est_hist_page_release,
    input  logic                           regs_units_abort,
    input  logic                           regs_est_cpl_room,
    output logic                           est_regs_cpl_reserve,
    output logic                           est_regs_cpl_valid,
    output nyl_trk_cpl_t                   est_regs_cpl,
    output logic                           est_ctx_rd_valid,
    output logic             [TrkCtxW-1:0] est_ctx_rd_ctx,
    input  logic                           ctx_est_rd_ready,
    input  logic                           ctx_est_rsp_valid,
    input  nyl_trk_ctx_rsp_t               ctx_est_rsp,
    output logic                           est_ctx_wr_valid,
    output logic             [TrkCtxW-1:0] est_ctx_wr_ctx,
    output nyl_trk_ctx_t                   est_ctx_wr_word,
    output logic                           est_ctx_hold,
    output logic             [TrkCtxW-1:0] est_ctx_hold_ctx
);

  localparam logic [TrkPagesW-1:0] PagesMax = '1;

  typedef enum logic [1:0] {
    CaseClean,
    CaseFit,
    CaseSigma,
    CaseOneSided
  } case_e;

  // ===========================================================================
  // Page take and job state
  // ===========================================================================

  logic          ready_q;
  logic          take;
  logic          job_q;
  logic          skip_q;
  logic          abort_q;
  logic          abort_any;
  logic          push_d;
  logic          push_q;
  nyl_trk_page_t page_q;

  assign take      = hist_est_page_valid & ready_q;
  assign abort_any = abort_q | regs_units_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
      job_q   <= 1'b0;
      skip_q  <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      ready_q <= push_d | (ready_q & ~take);
      job_q   <= take | (job_q & ~push_q);
      if (take) begin
        skip_q  <= hist_est_page.input_error | hist_est_page.aborted | regs_units_abort;
        abort_q <= hist_est_page.aborted | regs_units_abort;
      end else if (job_q && !push_q) begin
        abort_q <= abort_any;
      end
    end
  end

  // Only the job, the flags and the hard level's counts are read from the
  // copy. The side reads the other counts from the held slot.
  always_ff @(posedge clk) begin
    if (take) begin
      page_q <= hist_est_page;
    end
  end

  // ===========================================================================
  // Completion entry reservation
  // ===========================================================================

  logic rsv_want;
  logic rsv_need_q;
  logic reserve_q;
  logic rsv_done_q;

  assign rsv_want = take | rsv_need_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_need_q <= 1'b0;
      reserve_q  <= 1'b0;
      rsv_done_q <= 1'b0;
    end else begin
      rsv_need_q <= rsv_want & ~regs_est_cpl_room;
      reserve_q  <= rsv_want & regs_est_cpl_room;
      rsv_done_q <= ~take & (rsv_done_q | reserve_q);
    end
  end

  // ===========================================================================
  // Context read and hold
  // ===========================================================================

  logic             rd_valid_q;
  logic             rd_grant;
  logic             rsp_wait_q;
  logic             rd_quiet;
  logic             hold_q;
  logic             ctx_done_q;
  nyl_trk_ctx_rsp_t ctx_q;

  assign rd_grant = rd_valid_q & ctx_est_rd_ready;
  assign rd_quiet = ~rd_valid_q & ~rsp_wait_q;

  // A read already requested stays up until granted, also after an abort,
  // so that the grant and the word it returns belong to this job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rsp_wait_q <= 1'b0;
      hold_q     <= 1'b0;
      ctx_done_q <= 1'b0;
    end else begin
      rd_valid_q <= (rd_valid_q & ~rd_grant) | (reserve_q & ~take & ~skip_q & ~abort_any);
      rsp_wait_q <= rd_grant | (rsp_wait_q & ~ctx_est_rsp_valid);
      hold_q     <= rd_grant | (hold_q & ~push_q);
      ctx_done_q <= ~take & (ctx_done_q | (rsp_wait_q & ctx_est_rsp_valid));
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_wait_q && ctx_est_rsp_valid) begin
      ctx_q <= ctx_est_rsp;
    end
  end

  // ===========================================================================
  // Page sums and fit
  // ===========================================================================

  logic                                  side_start;
  logic                                  side_done;
  logic                                  side_issue_end;
  logic                                  side_done_q;
  nyl_trk_est_sums_t                     sums;
  logic                                  side_mul_valid;
  nyl_trk_dac_t                          side_mul_t;
  nyl_trk_z_t                            side_mul_z;
  logic                                  fit_start;
  logic                                  fit_started_q;
  logic                                  fit_mul_free;
  logic                                  fit_done;
  logic                                  fit_degenerate;
  nyl_trk_est_t                          fit_estimate;
  logic                                  page_done_q;
  logic                                  page_done;
  logic                                  one_plane;
  logic                                  sigma_want;
  logic                                  sigma_done_q;
  logic                                  mul_valid;
  logic signed       [        TrkXW-1:0] mul_a;
  logic signed       [      TrkSigmaW:0] mul_b;
  logic signed       [        TrkXW-1:0] dz;
  logic signed       [TrkSigmaProdW-1:0] product;

  assign side_start = take;
  assign one_plane  = (page_q.job.planes == 2'd1);
  assign fit_start  = side_done & ~one_plane & ~take;

  nyl_trk_est_side u_side (
      .clk               (clk),
      .rst_n             (rst_n),
      .est_side_start    (side_start),
      .est_side_page     (page_q),
      .est_side_slot_page(hist_est_page),
      .side_est_issue_end(side_issue_end),
      .side_est_mul_valid(side_mul_valid),
      .side_est_mul_t    (side_mul_t),
      .side_est_mul_z    (side_mul_z),
      .est_side_product  (TrkSumPW'(product)),
      .side_est_done     (side_done),
      .side_est_sums     (sums)
  );

  // Context-sigma product, once the page's sums and context word are in and
  // the fit has taken its last product. It is left in the multiplier for the
  // final stages. A fit still running for an aborted page is stopped at the
  // take, so that it cannot overwrite the product.
  assign sigma_want = job_q & ~push_q & ~skip_q & ~sigma_done_q & ctx_done_q
                    & (side_done_q | side_done)
                    & (one_plane | (fit_started_q & fit_mul_free));
  assign dz = TrkXW'(sums.z_a) - TrkXW'(sums.z_b);

  always_comb begin
    mul_valid = side_mul_valid | sigma_want;
    if (side_mul_valid) begin
      mul_a = TrkXW'(side_mul_z);
      mul_b = (TrkSigmaW + 1)'(side_mul_t);
    end else begin
      mul_a = dz;
      mul_b = $signed({1'b0, ctx_q.word.sigma});
    end
  end

  nyl_trk_est_fit u_fit (
      .clk               (clk),
      .rst_n             (rst_n),
      .est_fit_start     (fit_start),
      .est_fit_cancel    (take),
      .est_fit_side10    (sums.side10),
      .est_fit_side01    (sums.side01),
      .est_fit_mul_valid (mul_valid),
      .est_fit_mul_a     (mul_a),
      .est_fit_mul_b     (mul_b),
      .fit_est_mul_free  (fit_mul_free),
      .fit_est_done      (fit_done),
      .fit_est_degenerate(fit_degenerate),
      .fit_est_estimate  (fit_estimate),
      .fit_est_product   (product)
  );

  assign page_done = page_done_q | (side_done & one_plane) | (fit_done & fit_started_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_done_q   <= 1'b0;
      fit_started_q <= 1'b0;
      page_done_q   <= 1'b0;
      sigma_done_q  <= 1'b0;
    end else if (take) begin
      side_done_q   <= 1'b0;
      fit_started_q <= 1'b0;
      page_done_q   <= 1'b0;
      sigma_done_q  <= 1'b0;
    end else begin
      side_done_q   <= side_done_q | side_done;
      fit_started_q <= fit_started_q | fit_start;
      page_done_q   <= page_done;
      sigma_done_q  <= sigma_done_q | sigma_want;
    end
  end

  // ===========================================================================
  // Final stages: estimate, step, new offset
  // ===========================================================================

  localparam int unsigned SigmaSumW = TrkSigmaProdW - 9 + 1;
  localparam int unsigned BaseW = TrkOffsetW + 1;
  localparam int unsigned DiffW = TrkOffsetW + 2;
  localparam int unsigned StepW = DiffW + 1;
  localparam int unsigned NewW = TrkOffsetW + 1;

  logic       fin_start;
  logic [1:0] fin_q;
  logic       fin_done_q;

  assign fin_start = job_q & ~push_q & page_done & ctx_done_q & sigma_done_q & ~(|fin_q)
                   & ~fin_done_q & ~take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_q      <= '0;
      fin_done_q <= 1'b0;
    end else if (take || push_q) begin
      fin_q      <= '0;
      fin_done_q <= 1'b0;
    end else begin
      fin_q      <= {fin_q[0], fin_start};
      fin_done_q <= fin_done_q | fin_start;
    end
  end

  // Case of the page
  logic         [TrkKW-1:0] k10;
  logic         [TrkKW-1:0] k01;
  logic                     both_kinds;
  logic                     fit_case;
  case_e                    page_case;
  nyl_trk_dac_t             t_low;
  nyl_trk_dac_t             t_high;

  assign k10        = sums.side10.k;
  assign k01        = sums.side01.k;
  assign both_kinds = (k10 != '0) & (k01 != '0);
  assign fit_case   = both_kinds & ((k10 > TrkKW'(1)) | (k01 > TrkKW'(1))) & ~fit_degenerate;

  always_comb begin
    if (fit_case) begin
      page_case = CaseFit;
    end else if (both_kinds) begin
      page_case = CaseSigma;
    end else if ((k10 != '0 && sums.sig10) || (k01 != '0 && sums.sig01)) begin
      page_case = CaseOneSided;
    end else begin
      page_case = CaseClean;
    end
  end

  always_comb begin
    case (page_q.job.planes)
      2'd3: begin
        t_low  = page_q.job.soft_offset[0];
        t_high = page_q.job.soft_offset[TrkSoftLevels-1];
      end
      2'd2: begin
        t_low  = page_q.job.soft_offset[1];
        t_high = page_q.job.soft_offset[TrkSoftLevels-2];
      end
      default: begin
        t_low  = '0;
        t_high = '0;
      end
    endcase
  end

  function automatic nyl_trk_est_t sat_est(logic signed [SigmaSumW-1:0] value);
    if (value > $signed(SigmaSumW'((1 << (TrkEstW - 1)) - 1))) begin
      return {1'b0, {(TrkEstW - 1) {1'b1}}};
    end else if (value < -$signed(SigmaSumW'(1 << (TrkEstW - 1)))) begin
      return {1'b1, {(TrkEstW - 1) {1'b0}}};
    end
    return TrkEstW'(value);
  endfunction

  // Stage 1: page estimate and status
  logic signed     [    TrkDacW:0] t_sum;
  logic signed     [SigmaSumW-1:0] sigma_est;
  nyl_trk_est_t                    one_sided;
  nyl_trk_est_t                    est_q;
  nyl_trk_status_e                 status_q;
  logic signed     [    BaseW-1:0] base_q;

  assign t_sum = (TrkDacW + 1)'(sums.t_a) + (TrkDacW + 1)'(sums.t_b);

  assign sigma_est = (SigmaSumW'(t_sum) <<< 3) + SigmaSumW'((product + TrkSigmaProdW'(256)) >>> 9);

  always_comb begin
    if (k10 != '0) begin
      one_sided = sat_est((SigmaSumW'(t_low) <<< 4) - SigmaSumW'({1'b0, ctx_q.word.max_step}));
    end else begin
      one_sided = sat_est((SigmaSumW'(t_high) <<< 4) + SigmaSumW'({1'b0, ctx_q.word.max_step}));
    end
  end

  always_ff @(posedge clk) begin
    if (fin_start) begin
      case (page_case)
        CaseFit:      est_q <= fit_estimate;
        CaseSigma:    est_q <= sat_est(sigma_est);
        CaseOneSided: est_q <= one_sided;
        default:      est_q <= '0;
      endcase
      base_q <= (BaseW'(page_q.job.read_offset) <<< TrkFracW) - BaseW'(ctx_q.word.offset);
      if (!ctx_q.valid) begin
        status_q <= TrkNoContext;
      end else if (ctx_q.perr) begin
        status_q <= TrkParityError;
      end else if (page_case == CaseClean) begin
        status_q <= TrkClean;
      end else if (!page_q.job.update) begin
        status_q <= TrkNoUpdate;
      end else if (page_case == CaseOneSided) begin
        status_q <= TrkOneSided;
      end else begin
        status_q <= TrkUpdated;
      end
    end
  end

  // Stage 2: rounded, shifted and clipped step, the estimate entering as
  // its difference from the tracked offset
  logic signed [ StepW-1:0] half;
  logic signed [ StepW-1:0] shifted;
  logic signed [ StepW-1:0] max_step;
  logic signed [TrkStepW:0] step_q;

  assign half     = (ctx_q.word.gain == '0) ? '0 : StepW'(1) <<< (ctx_q.word.gain - TrkGainW'(1));
  assign shifted  = (StepW'(base_q) + StepW'(est_q) + half) >>> ctx_q.word.gain;
  assign max_step = StepW'({1'b0, ctx_q.word.max_step});

  always_ff @(posedge clk) begin
    if (fin_q[0]) begin
      if (shifted > max_step) begin
        step_q <= (TrkStepW + 1)'(max_step);
      end else if (shifted < -max_step) begin
        step_q <= (TrkStepW + 1)'(-max_step);
      end else begin
        step_q <= (TrkStepW + 1)'(shifted);
      end
    end
  end

  // Stage 3: new offset, upper limit first, into the record and the word
  logic signed     [NewW-1:0] moved;
  logic signed     [NewW-1:0] upper;
  logic signed     [NewW-1:0] lower;
  logic signed     [NewW-1:0] below_upper;
  nyl_trk_offset_t            new_offset;

  assign moved       = NewW'(ctx_q.word.offset) + NewW'(step_q);
  assign upper       = NewW'(ctx_q.word.upper) <<< TrkFracW;
  assign lower       = NewW'(ctx_q.word.lower) <<< TrkFracW;
  assign below_upper = (moved > upper) ? upper : moved;
  assign new_offset  = TrkOffsetW'((below_upper < lower) ? lower : below_upper);

  // ===========================================================================
  // Context write and record push
  // ===========================================================================

  logic            writes;
  logic            fin_push;
  logic            wr_valid_q;
  logic            abort_push;
  nyl_trk_status_e status_push;
  nyl_trk_status_e status_push_q;
  nyl_trk_cpl_t    cpl;
  nyl_trk_offset_t new_q;

  assign writes = (status_q == TrkUpdated) | (status_q == TrkOneSided);
  assign abort_push = job_q & ~push_q & ~take & (abort_any | skip_q) & rd_quiet
                    & (rsv_done_q | reserve_q);
  assign fin_push = fin_q[1] & job_q & ~push_q & ~take;
  assign push_d = fin_push | abort_push;

  always_comb begin
    if (abort_any) begin
      status_push = TrkAborted;
    end else if (skip_q) begin
      status_push = page_q.input_error ? TrkInputError : TrkAborted;
    end else begin
      status_push = status_q;
    end
  end

  // The record is formed in the push cycle from state that holds through it,
  // with only its status taken at the push decision
  always_comb begin
    cpl        = '0;
    cpl.tag    = page_q.job.tag;
    cpl.ctx    = page_q.job.ctx;
    cpl.status = status_push_q;
    case (status_push_q)
      TrkUpdated, TrkOneSided: begin
        cpl.e10      = page_q.e10[TrkHardLevel];
        cpl.e01      = page_q.e01[TrkHardLevel];
        cpl.estimate = TrkOffsetW'(est_q);
        cpl.offset   = new_q;
      end
      TrkNoUpdate: begin
        cpl.e10      = page_q.e10[TrkHardLevel];
        cpl.e01      = page_q.e01[TrkHardLevel];
        cpl.estimate = TrkOffsetW'(est_q);
        cpl.offset   = ctx_q.word.offset;
      end
      TrkClean: begin
        cpl.e10    = page_q.e10[TrkHardLevel];
        cpl.e01    = page_q.e01[TrkHardLevel];
        cpl.offset = ctx_q.word.offset;
      end
      TrkNoContext, TrkParityError: begin
        cpl.e10 = page_q.e10[TrkHardLevel];
        cpl.e01 = page_q.e01[TrkHardLevel];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q     <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      push_q     <= push_d;
      wr_valid_q <= fin_push & ~abort_any & ~skip_q & writes;
    end
  end

  always_ff @(posedge clk) begin
    if (push_d) begin
      status_push_q <= status_push;
    end
    if (fin_q[1]) begin
      new_q <= new_offset;
    end
  end

  // The word is formed from the context word as read, which stays until the
  // next page's read returns
  nyl_trk_ctx_t word;

  always_comb begin
    word        = ctx_q.word;
    word.offset = new_q;
    word.pages  = (ctx_q.word.pages == PagesMax) ? PagesMax : ctx_q.word.pages + TrkPagesW'(1);
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The slot is released at the last side issue, or at the push decision of
  // a page that ends first, which an abort makes combinational from APB
  assign est_hist_page_ready   = ready_q;
  assign est_hist_page_release = side_issue_end | push_d;
  assign est_regs_cpl_reserve  = reserve_q;
  assign est_regs_cpl_valid    = push_q;
  assign est_regs_cpl          = cpl;
  assign est_ctx_rd_valid      = rd_valid_q;
  assign est_ctx_rd_ctx        = page_q.job.ctx;
  assign est_ctx_wr_valid      = wr_valid_q;
  assign est_ctx_wr_ctx        = page_q.job.ctx;
  assign est_ctx_wr_word       = word;
  assign est_ctx_hold          = hold_q;
  assign est_ctx_hold_ctx      = page_q.job.ctx;

endmodule
