// =============================================================================
// nyl_trk_est_fit.sv
// Common-slope least-squares crossing of a page
// =============================================================================

module nyl_trk_est_fit
  import nyl_trk_pkg::*;
  import nyl_trk_est_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  est_fit_start,
    input  logic                                  est_fit_cancel,
    input  nyl_trk_est_kind_t                     est_fit_side10,
    input  nyl_trk_est_kind_t                     est_fit_side01,
    input  logic                                  est_fit_mul_valid,
    input  logic signed       [        TrkXW-1:0] est_fit_mul_a,
    input  logic signed       [      TrkSigmaW:0] est_fit_mul_b,
    output logic                                  fit_est_mul_free,
    output logic                                  fit_est_done,
    output logic                                  fit_est_degenerate,
    output nyl_trk_est_t                          fit_est_estimate,
    output logic signed       [TrkSigmaProdW-1:0] fit_est_product
);

  localparam int unsigned MulAW = TrkZsumW;
  localparam int unsigned MulBW = 15;
  localparam int unsigned ProdW = MulAW + MulBW;
  localparam int unsigned DenLoW = 12;
  localparam int unsigned AccW = TrkDividendW - 1;
  localparam int unsigned RemW = TrkDividendW + 3;
  localparam int unsigned DivW = TrkDivisorW + 1;
  localparam int unsigned StepW = 5;

  localparam int unsigned NumLoW = 14;

  // Multiplier steps, one product per step from the start cycle
  localparam logic [StepW-1:0] StepTz1 = 5'd0;
  localparam logic [StepW-1:0] StepTz2 = 5'd1;
  localparam logic [StepW-1:0] StepTt1 = 5'd2;
  localparam logic [StepW-1:0] StepTt2 = 5'd3;
  localparam logic [StepW-1:0] StepTnLo = 5'd4;
  localparam logic [StepW-1:0] StepTnHi = 5'd5;
  localparam logic [StepW-1:0] StepZdLo = 5'd6;
  localparam logic [StepW-1:0] StepZdHi = 5'd7;
  localparam logic [StepW-1:0] StepDivide = 5'd9;

  // ===========================================================================
  // Step counter
  // ===========================================================================

  logic             busy_q;
  logic [StepW-1:0] step_q;
  logic [StepW-1:0] step;

  assign step = est_fit_start ? '0 : step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (est_fit_start) begin
      busy_q <= 1'b1;
      step_q <= StepW'(1);
    end else if (est_fit_cancel) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      busy_q <= (step_q != StepDivide);
      step_q <= step_q + StepW'(1);
    end
  end

  logic active;
  logic mul_step;

  assign active   = est_fit_start | busy_q;
  assign mul_step = est_fit_start | (busy_q & (step_q <= StepZdHi));

  // ===========================================================================
  // Products with the counts of used sides, two per step
  // ===========================================================================

  // The first unit also forms the divisor k1 * (k2 * num) in place, so it is
  // wider than the second
  localparam int unsigned TkInAW = TrkDivisorW - 1;
  localparam int unsigned TkInBW = TrkSxzW;
  localparam int unsigned TkOutW = TrkNumW;

  localparam logic [StepW-1:0] StepKp = 5'd0;
  localparam logic [StepW-1:0] StepKq = 5'd1;
  localparam logic [StepW-1:0] StepTsum = 5'd2;
  localparam logic [StepW-1:0] StepNum = 5'd3;
  localparam logic [StepW-1:0] StepZsum = 5'd4;
  localparam logic [StepW-1:0] StepDen = 5'd5;
  localparam logic [StepW-1:0] StepKn = 5'd6;
  localparam logic [StepW-1:0] StepDd = 5'd7;

  logic [TrkKW-1:0] k1;
  logic [TrkKW-1:0] k2;

  assign k1 = est_fit_side10.k;
  assign k2 = est_fit_side01.k;

  logic signed [    TrkSxzW-1:0] sxz1_q;
  logic signed [    TrkSxzW-1:0] sxz2_q;
  logic signed [    TrkSxxW-1:0] sxx1_q;
  logic signed [    TrkSxxW-1:0] sxx2_q;

  logic signed [TrkDivisorW-1:0] dd_q;
  logic signed [    TrkNumW-1:0] num_q;
  logic signed [      ProdW-1:0] prod_q;
  logic signed [     TkInAW-1:0] times_a;
  logic signed [     TkInBW-1:0] times_b;
  logic        [      TrkKW-1:0] k_a;
  logic        [      TrkKW-1:0] k_b;
  logic                          times_subtract;
  logic signed [     TkOutW-1:0] times_diff;
  logic signed [      TrkDenW:0] times_sum;

  always_comb begin
    k_a     = k1;
    k_b     = k2;
    times_a = '0;
    times_b = '0;
    case (step)
      StepKp: begin
        times_a = TkInAW'(est_fit_side10.p);
        times_b = TkInBW'(est_fit_side01.p);
      end
      StepKq: begin
        times_a = $signed(TkInAW'(est_fit_side10.q));
        times_b = $signed(TkInBW'(est_fit_side01.q));
      end
      StepTsum: begin
        k_a     = k2;
        k_b     = k1;
        times_a = TkInAW'(est_fit_side10.t);
        times_b = TkInBW'(est_fit_side01.t);
      end
      StepNum: begin
        times_a = TkInAW'(sxz2_q);
        times_b = sxz1_q;
      end
      StepZsum: begin
        k_a     = k2;
        k_b     = k1;
        times_a = TkInAW'(est_fit_side10.z);
        times_b = TkInBW'(est_fit_side01.z);
      end
      StepDen: begin
        k_a     = k2;
        k_b     = k1;
        times_a = TkInAW'(sxx1_q);
        times_b = TkInBW'(sxx2_q);
      end
      StepKn: begin
        k_a     = k2;
        times_a = TkInAW'(num_q);
      end
      StepDd: begin
        times_a = TkInAW'(dd_q);
      end
      default: ;
    endcase
  end

  logic signed [TrkDivisorW-1:0] times_ka;
  logic signed [TkOutW-1:0] times_kb;

  assign times_ka = TrkDivisorW'(nyl_trk_times_k(TrkTimesKW'(times_a), k_a));
  assign times_kb = TkOutW'(nyl_trk_times_k(TrkTimesKW'(times_b), k_b));

  // One adder forms the sums and the differences, the sums taken from its low
  // bits
  assign times_subtract = (step == StepNum) | (step == StepZsum);
  assign times_diff = TkOutW'(times_ka) + (times_subtract ? ~times_kb : times_kb)
                    + TkOutW'(times_subtract);
  assign times_sum = (TrkDenW + 1)'(times_diff);

  logic signed [TrkTsumW-1:0] tsum_q;
  logic signed [TrkZsumW-1:0] zsum_q;
  logic signed [   TrkDenW:0] den_q;
  logic signed [ TrkSxzW-1:0] centred_base;
  logic signed [ TrkSxzW-1:0] centred;

  // Centred sums, one subtract shared by the four of them
  always_comb begin
    case (step_q)
      StepTz2 + StepW'(1): centred_base = sxz2_q;
      StepTt1 + StepW'(1): centred_base = TrkSxzW'(sxx1_q);
      StepTt2 + StepW'(1): centred_base = TrkSxzW'(sxx2_q);
      default:             centred_base = sxz1_q;
    endcase
  end

  assign centred = centred_base - TrkSxzW'(prod_q);

  always_ff @(posedge clk) begin
    if (active) begin
      case (step)
        StepKp: begin
          sxz1_q <= TrkSxzW'(times_ka);
          sxz2_q <= TrkSxzW'(times_kb);
        end
        StepKq: begin
          sxx1_q <= TrkSxxW'(times_ka);
          sxx2_q <= TrkSxxW'(times_kb);
        end
        StepTsum: tsum_q <= TrkTsumW'(times_sum);
        StepNum:  num_q <= times_diff;
        StepZsum: zsum_q <= TrkZsumW'(times_diff);
        StepDen:  den_q <= times_sum;
        StepKn:   dd_q <= times_ka;
        StepDd:   dd_q <= times_ka;
        default:  ;
      endcase
    end

    // Centred sums, in place of the products with the counts
    if (busy_q && !est_fit_start) begin
      case (step_q)
        StepTz1 + StepW'(1): sxz1_q <= centred;
        StepTz2 + StepW'(1): sxz2_q <= centred;
        StepTt1 + StepW'(1): sxx1_q <= TrkSxxW'(centred);
        StepTt2 + StepW'(1): sxx2_q <= TrkSxxW'(centred);
        default:             ;
      endcase
    end
  end

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================

  logic signed [MulAW-1:0] mul_a;
  logic signed [MulBW-1:0] mul_b;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (step)
      StepTz1: begin
        mul_a = MulAW'(est_fit_side10.z);
        mul_b = MulBW'(est_fit_side10.t);
      end
      StepTz2: begin
        mul_a = MulAW'(est_fit_side01.z);
        mul_b = MulBW'(est_fit_side01.t);
      end
      StepTt1: begin
        mul_a = MulAW'(est_fit_side10.t);
        mul_b = MulBW'(est_fit_side10.t);
      end
      StepTt2: begin
        mul_a = MulAW'(est_fit_side01.t);
        mul_b = MulBW'(est_fit_side01.t);
      end
      StepTnLo: begin
        mul_a = MulAW'(tsum_q);
        mul_b = MulBW'($signed({1'b0, num_q[NumLoW-1:0]}));
      end
      StepTnHi: begin
        mul_a = MulAW'(tsum_q);
        mul_b = MulBW'($signed(num_q[TrkNumW-1:NumLoW]));
      end
      StepZdLo: begin
        mul_a = zsum_q;
        mul_b = MulBW'($signed({1'b0, den_q[DenLoW-1:0]}));
      end
      StepZdHi: begin
        mul_a = zsum_q;
        mul_b = MulBW'($signed(den_q[TrkDenW:DenLoW]));
      end
      default: ;
    endcase
    if (est_fit_mul_valid) begin
      mul_a = MulAW'(est_fit_mul_a);
      mul_b = MulBW'(est_fit_mul_b);
    end
  end

  // The product stays after the last step of the fit, so the estimator can
  // leave its own product in it
  always_ff @(posedge clk) begin
    if (mul_step || est_fit_mul_valid) begin
      prod_q <= ProdW'(mul_a) * ProdW'(mul_b);
    end
  end

  assign fit_est_mul_free = ~mul_step;

  assign fit_est_product  = TrkSigmaProdW'(prod_q);

  // ===========================================================================
  // Degenerate slope
  // ===========================================================================

  logic degenerate_q;

  always_ff @(posedge clk) begin
    if (busy_q) begin
      case (step_q)
        StepTt2 + StepW'(1): degenerate_q <= (num_q <= 0);
        StepDen + StepW'(1): degenerate_q <= degenerate_q | (den_q == 0);
        default:             ;
      endcase
    end
  end

  // ===========================================================================
  // Divisor and dividend
  // ===========================================================================

  logic signed [AccW-1:0] acc_q;
  logic signed [AccW-1:0] acc_base;
  logic signed [AccW-1:0] acc_term;
  logic                   acc_load;

  // One adder takes the four products, each at its own weight
  always_comb begin
    acc_base = acc_q;
    acc_term = AccW'(prod_q);
    case (step_q)
      StepTnLo + StepW'(1): acc_base = '0;
      StepTnHi + StepW'(1): acc_term = AccW'(prod_q) <<< NumLoW;
      StepZdHi + StepW'(1): acc_term = AccW'(prod_q) <<< DenLoW;
      default: ;
    endcase
  end

  assign acc_load = busy_q & (step_q >= StepTnLo + StepW'(1)) & (step_q <= StepZdHi + StepW'(1));

  always_ff @(posedge clk) begin
    if (acc_load) begin
      acc_q <= acc_base + acc_term;
    end
  end

  // 2 * |8 * acc| + dd, with the negation folded into the add
  logic            negative;
  logic [RemW-1:0] magnitude_term;
  logic [RemW-1:0] dividend;
  logic            negative_q;

  assign negative = acc_q[AccW-1];
  assign magnitude_term = RemW'(unsigned'(negative ? ~acc_q : acc_q)) << 4;
  assign dividend = magnitude_term + RemW'(unsigned'(dd_q)) + (negative ? RemW'(16) : RemW'(0));

  always_ff @(posedge clk) begin
    if (busy_q && step_q == StepDivide) begin
      negative_q <= negative;
    end
  end

  // ===========================================================================
  // Divide, round half away from zero and saturate
  // ===========================================================================

  logic                div_done;
  logic [TrkQuotW-1:0] quotient;

  nyl_trk_est_div #(
      .RemW (RemW),
      .DivW (DivW),
      .QuotW(TrkQuotW)
  ) u_div (
      .clk             (clk),
      .rst_n           (rst_n),
      .fit_div_start   (busy_q & (step_q == StepDivide) & ~est_fit_start),
      .fit_div_dividend(dividend),
      .fit_div_divisor ({dd_q, 1'b0}),
      .div_fit_done    (div_done),
      .div_fit_quotient(quotient)
  );

  // The quotient is held until the next start, so the estimate is taken from
  // it without a flop
  nyl_trk_est_t estimate;

  always_comb begin
    if (quotient[TrkQuotW-1]) begin
      estimate = negative_q ? {1'b1, {(TrkEstW - 1) {1'b0}}} : {1'b0, {(TrkEstW - 1) {1'b1}}};
    end else begin
      estimate = negative_q ? -nyl_trk_est_t'(quotient) : nyl_trk_est_t'(quotient);
    end
  end

  assign fit_est_done       = div_done & ~active;
  assign fit_est_degenerate = degenerate_q;
  assign fit_est_estimate   = estimate;

endmodule
