// =============================================================================
// nyl_trk_est_side.sv
// Logs, z values and sums of the page sides
// =============================================================================

module nyl_trk_est_side
  import nyl_trk_pkg::*;
  import nyl_trk_tables::*;
  import nyl_trk_est_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             est_side_start,
    // The page flags are handled by the estimator's control
    /* verilator lint_off UNUSEDSIGNAL */
    input  nyl_trk_page_t                    est_side_page,
    input  nyl_trk_page_t                    est_side_slot_page,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             side_est_issue_end,
    output logic                             side_est_mul_valid,
    output nyl_trk_dac_t                     side_est_mul_t,
    output nyl_trk_z_t                       side_est_mul_z,
    input  logic signed       [TrkSumPW-1:0] est_side_product,
    output logic                             side_est_done,
    output nyl_trk_est_sums_t                side_est_sums
);

  // ===========================================================================
  // Side issue, the 10 side then the 01 side of each level from the lowest
  // ===========================================================================

  logic                 issue_q;
  logic [TrkLevelW-1:0] issue_idx_q;
  logic                 issue_kind_q;
  logic [TrkLevelW-1:0] issue_last;
  logic [TrkLevelW-1:0] issue_level;
  logic                 issue_end;

  always_comb begin
    case (est_side_page.job.planes)
      2'd3: begin
        issue_last  = TrkLevelW'(TrkLevels - 1);
        issue_level = issue_idx_q;
      end
      2'd2: begin
        issue_last  = TrkLevelW'(2);
        issue_level = {issue_idx_q[1:0], 1'b1};
      end
      default: begin
        issue_last  = '0;
        issue_level = TrkLevelW'(TrkHardLevel);
      end
    endcase
  end

  assign issue_end = issue_kind_q & (issue_idx_q == issue_last);

  // The level counts are read from the input unit's slot 0 until the last
  // issue, so the estimator holds that slot until then
  assign side_est_issue_end = issue_q & issue_end & ~est_side_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q      <= 1'b0;
      issue_idx_q  <= '0;
      issue_kind_q <= 1'b0;
    end else if (est_side_start) begin
      issue_q      <= 1'b1;
      issue_idx_q  <= '0;
      issue_kind_q <= 1'b0;
    end else if (issue_q) begin
      issue_q      <= ~issue_end;
      issue_idx_q  <= issue_idx_q + TrkLevelW'(issue_kind_q);
      issue_kind_q <= ~issue_kind_q;
    end
  end

  // ===========================================================================
  // Stage 0: log of the side's count, and logs of the page counts at the take
  // ===========================================================================

  nyl_trk_count_t               e_s0;
  nyl_trk_count_t               log_in_s0;
  nyl_trk_dac_t                 t_s0;
  logic           [TrkLogW-1:0] log_s0;
  logic           [TrkLogW-1:0] log_n1_s0;
  logic           [TrkLogW-1:0] log_min_s0;

  assign e_s0 = issue_kind_q ? est_side_slot_page.e01[issue_level]
                             : est_side_slot_page.e10[issue_level];

  // The take cycle issues no side, so the side's log unit takes n0 then
  assign log_in_s0 = est_side_start ? est_side_slot_page.n0 : e_s0;

  always_comb begin
    if (issue_level == TrkLevelW'(TrkHardLevel)) begin
      t_s0 = '0;
    end else if (issue_level < TrkLevelW'(TrkHardLevel)) begin
      t_s0 = est_side_page.job.soft_offset[issue_level];
    end else begin
      t_s0 = est_side_page.job.soft_offset[issue_level-TrkLevelW'(1)];
    end
  end

  nyl_trk_est_log u_log_e (
      .count     (log_in_s0),
      .log2_count(log_s0)
  );

  nyl_trk_est_log u_log_n1 (
      .count     (est_side_slot_page.n1),
      .log2_count(log_n1_s0)
  );

  nyl_trk_est_log u_log_min (
      .count     (TrkCountW'(est_side_slot_page.job.min_err)),
      .log2_count(log_min_s0)
  );

  logic                       valid_s1_q;
  logic                       last_s1_q;
  logic                       kind_s1_q;
  logic                       used_s1_q;
  nyl_trk_dac_t               t_s1_q;
  logic         [TrkLogW-1:0] log_e_s1_q;
  logic         [TrkLogW-1:0] log_n0_q;
  logic         [TrkLogW-1:0] log_n1_q;
  logic         [TrkLogW-1:0] log_min_q;
  logic                       n0_zero_q;
  logic                       n1_zero_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      last_s1_q  <= 1'b0;
    end else begin
      valid_s1_q <= issue_q & ~est_side_start;
      last_s1_q  <= issue_q & ~est_side_start & issue_end;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      kind_s1_q  <= issue_kind_q;
      used_s1_q  <= (e_s0 >= TrkCountW'(est_side_page.job.min_err));
      t_s1_q     <= t_s0;
      log_e_s1_q <= log_s0;
    end
    if (est_side_start) begin
      log_n0_q  <= log_s0;
      log_n1_q  <= log_n1_s0;
      log_min_q <= log_min_s0;
      n0_zero_q <= (est_side_slot_page.n0 == '0);
      n1_zero_q <= (est_side_slot_page.n1 == '0);
    end
  end

  // ===========================================================================
  // Stage 1: z value and significance
  // ===========================================================================

  logic        [ TrkLogW-1:0] log_own_s1;
  logic        [ TrkLogW-1:0] log_other_s1;
  logic                       other_zero_s1;
  logic signed [   TrkXW-1:0] x_s1;
  logic        [TrkZIdxW-1:0] idx_s1;
  logic signed [     TrkXW:0] excess_s1;

  assign log_own_s1    = kind_s1_q ? log_n1_q : log_n0_q;
  assign log_other_s1  = kind_s1_q ? log_n0_q : log_n1_q;
  assign other_zero_s1 = kind_s1_q ? n0_zero_q : n1_zero_q;

  assign x_s1 = $signed({1'b0, log_own_s1}) - $signed({1'b0, log_e_s1_q});

  function automatic logic [TrkZIdxW-1:0] z_index(logic signed [TrkXW-1:0] x);
    logic signed [TrkXW-1:0] step;
    step = x >>> 4;
    if (step < 0) begin
      return '0;
    end else if (step > $signed(TrkXW'((1 << TrkZIdxW) - 1))) begin
      return '1;
    end
    return TrkZIdxW'(step);
  endfunction

  assign idx_s1 = z_index(x_s1);

  // Other population at this side's rate, against twice the minimum count
  assign excess_s1 = $signed(
      {2'b00, log_other_s1}
  ) + $signed(
      {2'b00, log_e_s1_q}
  ) - $signed(
      {2'b00, log_own_s1}
  ) - $signed(
      {2'b00, log_min_q}
  ) - $signed(
      {2'b00, TrkSigMargin}
  );

  logic         valid_s2_q;
  logic         last_s2_q;
  logic         kind_s2_q;
  logic         used_s2_q;
  logic         sig_s2_q;
  nyl_trk_dac_t t_s2_q;
  nyl_trk_z_t   z_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      last_s2_q  <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q & ~est_side_start;
      last_s2_q  <= last_s1_q & ~est_side_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      kind_s2_q <= kind_s1_q;
      used_s2_q <= used_s1_q;
      sig_s2_q  <= ~other_zero_s1 & (excess_s1 >= 0);
      t_s2_q    <= t_s1_q;
      z_s2_q    <= $signed(TrkZTable[idx_s1]);
    end
  end

  // ===========================================================================
  // Stage 2: product of t and z in the fit's multiplier
  // ===========================================================================

  logic         valid_s3_q;
  logic         last_s3_q;
  logic         kind_s3_q;
  logic         used_s3_q;
  logic         sig_s3_q;
  nyl_trk_dac_t t_s3_q;
  nyl_trk_z_t   z_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
      last_s3_q  <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q & ~est_side_start;
      last_s3_q  <= last_s2_q & ~est_side_start;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      kind_s3_q <= kind_s2_q;
      used_s3_q <= used_s2_q;
      sig_s3_q  <= sig_s2_q;
      t_s3_q    <= t_s2_q;
      z_s3_q    <= z_s2_q;
    end
  end

  // ===========================================================================
  // Stage 3: sums over the used sides
  // ===========================================================================

  localparam int unsigned TtW = 2 * TrkDacW;

  logic [TrkDacW-1:0] t_magnitude_s3;
  logic [    TtW-1:0] tt_s3;

  // The square is taken of the magnitude, which needs a smaller multiplier
  assign t_magnitude_s3 = t_s3_q[TrkDacW-1] ? TrkDacW'(-t_s3_q) : TrkDacW'(t_s3_q);
  assign tt_s3          = TtW'(t_magnitude_s3) * TtW'(t_magnitude_s3);

  nyl_trk_est_sums_t sums_q;
  nyl_trk_est_kind_t kind_sums;
  nyl_trk_est_kind_t kind_next;
  logic              done_q;

  assign kind_sums   = kind_s3_q ? sums_q.side01 : sums_q.side10;
  assign kind_next.k = kind_sums.k + TrkKW'(1);
  assign kind_next.t = kind_sums.t + TrkSumTW'(t_s3_q);
  assign kind_next.z = kind_sums.z + TrkSumZW'(z_s3_q);
  assign kind_next.q = kind_sums.q + TrkSumQW'(tt_s3);
  assign kind_next.p = kind_sums.p + TrkSumPW'(est_side_product);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= valid_s3_q & last_s3_q & ~est_side_start;
    end
  end

  always_ff @(posedge clk) begin
    if (est_side_start) begin
      sums_q <= '0;
    end else if (valid_s3_q && used_s3_q) begin
      if (!kind_s3_q) begin
        sums_q.side10 <= kind_next;
        sums_q.sig10  <= sums_q.sig10 | sig_s3_q;
        if (sums_q.side10.k == '0) begin
          sums_q.t_a <= t_s3_q;
          sums_q.z_a <= z_s3_q;
        end
      end else begin
        sums_q.side01 <= kind_next;
        sums_q.sig01  <= sums_q.sig01 | sig_s3_q;
        sums_q.t_b    <= t_s3_q;
        sums_q.z_b    <= z_s3_q;
      end
    end
  end

  assign side_est_mul_valid = valid_s2_q;
  assign side_est_mul_t     = t_s2_q;
  assign side_est_mul_z     = z_s2_q;
  assign side_est_done      = done_q;
  assign side_est_sums      = sums_q;

endmodule
