// =============================================================================
// nyl_trk_est_side.sv
// Logs, z values and sums of the page sides
// =============================================================================

module nyl_trk_est_side
  import nyl_trk_pkg::*;
  import nyl_trk_tables::*;
  import nyl_trk_est_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              est_side_start,
    // The page flags are handled by the estimator's control
    /* verilator lint_off UNUSEDSIGNAL */
    input  nyl_trk_page_t     est_side_page,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              side_est_done,
    output nyl_trk_est_sums_t side_est_sums
);

  // ===========================================================================
  // Level issue, one level per cycle from the lowest
  // ===========================================================================

  logic                 issue_q;
  logic [TrkLevelW-1:0] issue_idx_q;
  logic [TrkLevelW-1:0] issue_last;
  logic                 issue_first_q;
  logic [TrkLevelW-1:0] issue_level;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q       <= 1'b0;
      issue_idx_q   <= '0;
      issue_first_q <= 1'b0;
    end else if (est_side_start) begin
      issue_q       <= 1'b1;
      issue_idx_q   <= '0;
      issue_first_q <= 1'b1;
    end else if (issue_q) begin
      issue_q       <= (issue_idx_q != issue_last);
      issue_idx_q   <= issue_idx_q + TrkLevelW'(1);
      issue_first_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Stage 0: logs of the level's counts
  // ===========================================================================

  nyl_trk_count_t               e10_s0;
  nyl_trk_count_t               e01_s0;
  nyl_trk_dac_t                 t_s0;
  logic           [TrkLogW-1:0] log_e10_s0;
  logic           [TrkLogW-1:0] log_e01_s0;
  logic           [TrkLogW-1:0] log_n0_s0;
  logic           [TrkLogW-1:0] log_n1_s0;
  logic           [TrkLogW-1:0] log_min_s0;

  assign e10_s0 = est_side_page.e10[issue_level];
  assign e01_s0 = est_side_page.e01[issue_level];

  always_comb begin
    if (issue_level == TrkLevelW'(TrkHardLevel)) begin
      t_s0 = '0;
    end else if (issue_level < TrkLevelW'(TrkHardLevel)) begin
      t_s0 = est_side_page.job.soft_offset[issue_level];
    end else begin
      t_s0 = est_side_page.job.soft_offset[issue_level-TrkLevelW'(1)];
    end
  end

  nyl_trk_est_log u_log_e10 (
      .count     (e10_s0),
      .log2_count(log_e10_s0)
  );

  nyl_trk_est_log u_log_e01 (
      .count     (e01_s0),
      .log2_count(log_e01_s0)
  );

  nyl_trk_est_log u_log_n0 (
      .count     (est_side_page.n0),
      .log2_count(log_n0_s0)
  );

  nyl_trk_est_log u_log_n1 (
      .count     (est_side_page.n1),
      .log2_count(log_n1_s0)
  );

  nyl_trk_est_log u_log_min (
      .count     (TrkCountW'(est_side_page.job.min_err)),
      .log2_count(log_min_s0)
  );

  logic                       valid_s1_q;
  logic                       last_s1_q;
  logic                       used10_s1_q;
  logic                       used01_s1_q;
  nyl_trk_dac_t               t_s1_q;
  logic         [TrkLogW-1:0] log_e10_s1_q;
  logic         [TrkLogW-1:0] log_e01_s1_q;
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
      last_s1_q  <= issue_q & ~est_side_start & (issue_idx_q == issue_last);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      used10_s1_q  <= (e10_s0 >= TrkCountW'(est_side_page.job.min_err));
      used01_s1_q  <= (e01_s0 >= TrkCountW'(est_side_page.job.min_err));
      t_s1_q       <= t_s0;
      log_e10_s1_q <= log_e10_s0;
      log_e01_s1_q <= log_e01_s0;
    end
    if (issue_first_q) begin
      log_n0_q  <= log_n0_s0;
      log_n1_q  <= log_n1_s0;
      log_min_q <= log_min_s0;
      n0_zero_q <= (est_side_page.n0 == '0);
      n1_zero_q <= (est_side_page.n1 == '0);
    end
  end

  // ===========================================================================
  // Stage 1: z values and significance
  // ===========================================================================

  logic signed [   TrkXW-1:0] x10_s1;
  logic signed [   TrkXW-1:0] x01_s1;
  logic        [TrkZIdxW-1:0] idx10_s1;
  logic        [TrkZIdxW-1:0] idx01_s1;
  logic signed [     TrkXW:0] excess10_s1;
  logic signed [     TrkXW:0] excess01_s1;

  assign x10_s1 = $signed({1'b0, log_n0_q}) - $signed({1'b0, log_e10_s1_q});
  assign x01_s1 = $signed({1'b0, log_n1_q}) - $signed({1'b0, log_e01_s1_q});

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

  assign idx10_s1 = z_index(x10_s1);
  assign idx01_s1 = z_index(x01_s1);

  // Other population at this side's rate, against twice the minimum count
  assign excess10_s1 = $signed(
      {2'b00, log_n1_q}
  ) + $signed(
      {2'b00, log_e10_s1_q}
  ) - $signed(
      {2'b00, log_n0_q}
  ) - $signed(
      {2'b00, log_min_q}
  ) - $signed(
      {2'b00, TrkSigMargin}
  );
  assign excess01_s1 = $signed(
      {2'b00, log_n0_q}
  ) + $signed(
      {2'b00, log_e01_s1_q}
  ) - $signed(
      {2'b00, log_n1_q}
  ) - $signed(
      {2'b00, log_min_q}
  ) - $signed(
      {2'b00, TrkSigMargin}
  );

  logic         valid_s2_q;
  logic         last_s2_q;
  logic         used10_s2_q;
  logic         used01_s2_q;
  logic         sig10_s2_q;
  logic         sig01_s2_q;
  nyl_trk_dac_t t_s2_q;
  nyl_trk_z_t   z10_s2_q;
  nyl_trk_z_t   z01_s2_q;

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
      used10_s2_q <= used10_s1_q;
      used01_s2_q <= used01_s1_q;
      sig10_s2_q  <= ~n1_zero_q & (excess10_s1 >= 0);
      sig01_s2_q  <= ~n0_zero_q & (excess01_s1 >= 0);
      t_s2_q      <= t_s1_q;
      z10_s2_q    <= $signed(TrkZTable[idx10_s1]);
      z01_s2_q    <= $signed(TrkZTable[idx01_s1]);
    end
  end

  // ===========================================================================
  // Stage 2: products
  // ===========================================================================

  localparam int unsigned TzW = TrkDacW + TrkZW;
  localparam int unsigned TtW = 2 * TrkDacW;

  logic                   valid_s3_q;
  logic                   last_s3_q;
  logic                   used10_s3_q;
  logic                   used01_s3_q;
  logic                   sig10_s3_q;
  logic                   sig01_s3_q;
  nyl_trk_dac_t           t_s3_q;
  nyl_trk_z_t             z10_s3_q;
  nyl_trk_z_t             z01_s3_q;
  logic signed  [TzW-1:0] tz10_s3_q;
  logic signed  [TzW-1:0] tz01_s3_q;
  logic signed  [TtW-1:0] tt_s3_q;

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
      used10_s3_q <= used10_s2_q;
      used01_s3_q <= used01_s2_q;
      sig10_s3_q  <= sig10_s2_q;
      sig01_s3_q  <= sig01_s2_q;
      t_s3_q      <= t_s2_q;
      z10_s3_q    <= z10_s2_q;
      z01_s3_q    <= z01_s2_q;
      tz10_s3_q   <= TzW'(t_s2_q) * TzW'(z10_s2_q);
      tz01_s3_q   <= TzW'(t_s2_q) * TzW'(z01_s2_q);
      tt_s3_q     <= TtW'(t_s2_q) * TtW'(t_s2_q);
    end
  end

  // ===========================================================================
  // Stage 3: sums over the used sides
  // ===========================================================================

  nyl_trk_est_sums_t sums_q;
  logic              done_q;

  function automatic nyl_trk_est_kind_t add_side(nyl_trk_est_kind_t sums, nyl_trk_dac_t t,
                                                 nyl_trk_z_t z, logic signed [TzW-1:0] tz,
                                                 logic signed [TtW-1:0] tt);
    nyl_trk_est_kind_t next;
    next.k = sums.k + TrkKW'(1);
    next.t = sums.t + TrkSumTW'(t);
    next.z = sums.z + TrkSumZW'(z);
    next.q = sums.q + TrkSumQW'(unsigned'(tt));
    next.p = sums.p + TrkSumPW'(tz);
    return next;
  endfunction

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
    end else if (valid_s3_q) begin
      if (used10_s3_q) begin
        sums_q.side10 <= add_side(sums_q.side10, t_s3_q, z10_s3_q, tz10_s3_q, tt_s3_q);
        sums_q.sig10  <= sums_q.sig10 | sig10_s3_q;
        if (sums_q.side10.k == '0) begin
          sums_q.t_a <= t_s3_q;
          sums_q.z_a <= z10_s3_q;
        end
      end
      if (used01_s3_q) begin
        sums_q.side01 <= add_side(sums_q.side01, t_s3_q, z01_s3_q, tz01_s3_q, tt_s3_q);
        sums_q.sig01  <= sums_q.sig01 | sig01_s3_q;
        sums_q.t_b    <= t_s3_q;
        sums_q.z_b    <= z01_s3_q;
      end
    end
  end

  assign side_est_done = done_q;
  assign side_est_sums = sums_q;

endmodule
