// =============================================================================
// nyl_trk_est_fit.sv
// Common-slope least-squares crossing of a page
// =============================================================================

module nyl_trk_est_fit
  import nyl_trk_est_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              est_fit_start,
    input  nyl_trk_est_kind_t est_fit_side10,
    input  nyl_trk_est_kind_t est_fit_side01,
    output logic              fit_est_done,
    output logic              fit_est_degenerate,
    output nyl_trk_est_t      fit_est_estimate
);

  localparam int unsigned KqW = TrkSumQW + TrkKW + 1;
  localparam int unsigned KpW = TrkSumPW + TrkKW;
  localparam int unsigned TtW = KqW;
  localparam int unsigned TzW = KpW;
  localparam int unsigned NumLoW = 14;
  localparam int unsigned DenLoW = 12;
  localparam int unsigned ProdAW = TrkTsumW + TrkNumW - NumLoW + 1;
  localparam int unsigned ProdBW = TrkZsumW + TrkDenW - DenLoW + 1;
  localparam int unsigned SumW = TrkDividendW - 3;
  localparam int unsigned RemW = TrkDividendW + 1;

  typedef logic signed [TrkKW:0] k_t;

  // Stage valids, cleared by a new start
  localparam int unsigned Stages = 8;

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (est_fit_start) begin
      valid_q <= Stages'(1);
    end else begin
      valid_q <= {valid_q[Stages-2:0], 1'b0};
    end
  end

  // ===========================================================================
  // Stage 0: products of the sums
  // ===========================================================================

  k_t k1;
  k_t k2;

  assign k1 = k_t'({1'b0, est_fit_side10.k});
  assign k2 = k_t'({1'b0, est_fit_side01.k});

  logic signed [TtW-1:0] tt1_q;
  logic signed [TtW-1:0] tt2_q;
  logic signed [TzW-1:0] tz1_q;
  logic signed [TzW-1:0] tz2_q;
  logic signed [KqW-1:0] kq1_q;
  logic signed [KqW-1:0] kq2_q;
  logic signed [KpW-1:0] kp1_q;
  logic signed [KpW-1:0] kp2_q;

  always_ff @(posedge clk) begin
    if (est_fit_start) begin
      tt1_q <= TtW'(est_fit_side10.t) * TtW'(est_fit_side10.t);
      tt2_q <= TtW'(est_fit_side01.t) * TtW'(est_fit_side01.t);
      tz1_q <= TzW'(est_fit_side10.t) * TzW'(est_fit_side10.z);
      tz2_q <= TzW'(est_fit_side01.t) * TzW'(est_fit_side01.z);
      kq1_q <= KqW'(k1) * $signed(KqW'(est_fit_side10.q));
      kq2_q <= KqW'(k2) * $signed(KqW'(est_fit_side01.q));
      kp1_q <= KpW'(k1) * KpW'(est_fit_side10.p);
      kp2_q <= KpW'(k2) * KpW'(est_fit_side01.p);
    end
  end

  // ===========================================================================
  // Stage 1: centred sums
  // ===========================================================================

  logic signed [TrkSxxW-1:0]  sxx1_q;
  logic signed [TrkSxxW-1:0]  sxx2_q;
  logic signed [TrkSxzW-1:0]  sxz1_q;
  logic signed [TrkSxzW-1:0]  sxz2_q;
  logic signed [TrkTsumW-1:0] tsum_q;
  logic signed [TrkZsumW-1:0] zsum_q;
  logic [TrkKkW-1:0]          kk_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      sxx1_q <= kq1_q - tt1_q;
      sxx2_q <= kq2_q - tt2_q;
      sxz1_q <= TrkSxzW'(kp1_q) - TrkSxzW'(tz1_q);
      sxz2_q <= TrkSxzW'(kp2_q) - TrkSxzW'(tz2_q);
      tsum_q <= TrkTsumW'(k2) * TrkTsumW'(est_fit_side10.t)
              + TrkTsumW'(k1) * TrkTsumW'(est_fit_side01.t);
      zsum_q <= TrkZsumW'(k2) * TrkZsumW'(est_fit_side10.z)
              - TrkZsumW'(k1) * TrkZsumW'(est_fit_side01.z);
      kk_q   <= TrkKkW'(est_fit_side10.k) * TrkKkW'(est_fit_side01.k);
    end
  end

  // ===========================================================================
  // Stage 2: slope numerator and denominator
  // ===========================================================================

  logic signed [TrkNumW-1:0] num_q;
  logic signed [TrkDenW:0]   den_q;
  logic signed [TrkDenW:0]   den_sum;

  assign den_sum = (TrkDenW + 1)'(k2) * (TrkDenW + 1)'(sxx1_q)
                 + (TrkDenW + 1)'(k1) * (TrkDenW + 1)'(sxx2_q);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      num_q <= TrkNumW'(k1) * TrkNumW'(sxz2_q) - TrkNumW'(k2) * TrkNumW'(sxz1_q);
      den_q <= den_sum;
    end
  end

  // ===========================================================================
  // Stage 3: partial products of the crossing, split for timing
  // ===========================================================================

  logic signed [ProdAW-1:0] prod_a_lo_q;
  logic signed [ProdAW-1:0] prod_a_hi_q;
  logic signed [ProdBW-1:0] prod_b_lo_q;
  logic signed [ProdBW-1:0] prod_b_hi_q;
  // Positive for every fit that is not degenerate
  logic [TrkDivisorW-1:0]   dd_q;
  logic                     degenerate_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      prod_a_lo_q  <= ProdAW'(tsum_q) * $signed(ProdAW'(num_q[NumLoW-1:0]));
      prod_a_hi_q  <= ProdAW'(tsum_q) * ProdAW'($signed(num_q[TrkNumW-1:NumLoW]));
      prod_b_lo_q  <= ProdBW'(zsum_q) * $signed(ProdBW'(den_q[DenLoW-1:0]));
      prod_b_hi_q  <= ProdBW'(zsum_q) * ProdBW'($signed(den_q[TrkDenW:DenLoW]));
      dd_q         <= TrkDivisorW'(kk_q) * TrkDivisorW'(unsigned'(num_q));
      degenerate_q <= (num_q <= 0) | (den_q == 0);
    end
  end

  // ===========================================================================
  // Stages 4 to 7: dividend and divisor
  // ===========================================================================

  logic signed [SumW-1:0]         sum_a_q;
  logic signed [SumW-1:0]         sum_b_q;
  logic signed [TrkDividendW-1:0] dividend_q;
  logic [TrkDividendW-1:0]        magnitude_q;
  logic                           negative_q;
  logic [TrkDivisorW-1:0]         divisor_q;
  logic [RemW-1:0]                rem_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      sum_a_q <= (SumW'(prod_a_hi_q) <<< NumLoW) + SumW'(prod_a_lo_q);
      sum_b_q <= (SumW'(prod_b_hi_q) <<< DenLoW) + SumW'(prod_b_lo_q);
    end
    if (valid_q[4]) begin
      dividend_q <= (TrkDividendW'(sum_a_q) + TrkDividendW'(sum_b_q)) <<< 3;
      divisor_q  <= dd_q;
    end
    if (valid_q[5]) begin
      magnitude_q <= dividend_q < 0 ? -dividend_q : dividend_q;
      negative_q  <= dividend_q < 0;
    end
    if (valid_q[6]) begin
      rem_q <= {magnitude_q, 1'b0} + RemW'(divisor_q);
    end
  end

  // ===========================================================================
  // Divide, round half away from zero and saturate
  // ===========================================================================

  logic                div_done;
  logic [TrkQuotW-1:0] quotient;

  nyl_trk_est_div u_div (
      .clk             (clk),
      .rst_n           (rst_n),
      .fit_div_start   (valid_q[7] & ~est_fit_start),
      .fit_div_dividend(rem_q),
      .fit_div_divisor ({divisor_q, 1'b0}),
      .div_fit_done    (div_done),
      .div_fit_quotient(quotient)
  );

  logic         done_q;
  nyl_trk_est_t estimate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= div_done & ~est_fit_start & (valid_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (div_done) begin
      if (quotient[TrkQuotW-1]) begin
        estimate_q <= negative_q ? {1'b1, {(TrkEstW - 1) {1'b0}}} : {1'b0, {(TrkEstW - 1) {1'b1}}};
      end else begin
        estimate_q <= negative_q ? -nyl_trk_est_t'(quotient) : nyl_trk_est_t'(quotient);
      end
    end
  end

  assign fit_est_done       = done_q;
  assign fit_est_degenerate = degenerate_q;
  assign fit_est_estimate   = estimate_q;

endmodule
