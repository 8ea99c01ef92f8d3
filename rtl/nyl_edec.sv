// =============================================================================
// nyl_edec.sv
// Early-decision freeze, release and write gating
// =============================================================================

module nyl_edec
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             valid_w2,
    input  nyl_post_t [ Lanes-1:0]           post_new_w2,
    input  logic      [ Lanes-1:0]           frozen_w2,
    input  logic      [ Lanes-1:0]           applied_w2,
    input  logic      [ Lanes-1:0]           check_w2,
    input  logic      [ IterW-1:0]           iteration_w2,
    input  logic                             fresh_w2,
    input  logic                             ed_enable,
    input  logic      [NumThr-1:0][ThrW-1:0] threshold,
    output logic      [ Lanes-1:0]           post_mask_w3,
    output logic      [ Lanes-1:0]           frozen_w3,
    output logic      [ Lanes-1:0]           sign_mask_w3,
    output logic      [ Lanes-1:0]           applied_w3
);

  // ===========================================================================
  // Threshold of the iteration
  // ===========================================================================

  localparam int unsigned SelectW = $clog2(NumThr);

  logic      [SelectW-1:0] select_w2;
  nyl_post_t               upper_w2;
  nyl_post_t               lower_w2;

  // Iterations count from 1, and the last entry holds from iteration NumThr on
  assign select_w2 = (iteration_w2 >= IterW'(NumThr)) ? SelectW'(NumThr - 1) :
      SelectW'(iteration_w2 - 1'b1);

  // |Pnew| >= threshold is taken as two signed compares against +threshold and
  // -threshold, which run beside each other to keep w2 at one add and one compare.
  assign upper_w2 = nyl_post_t'({1'b0, threshold[select_w2]});
  assign lower_w2 = -upper_w2;

  // ===========================================================================
  // Lane decisions (w2)
  // ===========================================================================

  logic [Lanes-1:0] reach_w2;
  logic [Lanes-1:0] post_mask_w2;
  logic [Lanes-1:0] freeze_w2;
  logic [Lanes-1:0] sign_mask_w2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      reach_w2[lane] = (post_new_w2[lane] >= upper_w2) || (post_new_w2[lane] <= lower_w2);

      // Free lane: write, freeze on a satisfied check. Frozen lane: release on a
      // failed check, else hold.
      post_mask_w2[lane] = !frozen_w2[lane] || check_w2[lane];
      freeze_w2[lane] = !frozen_w2[lane] && ed_enable && !check_w2[lane] && reach_w2[lane];

      // A frozen lane clears its applied bit where it is set, and a fresh visit
      // writes every lane so no sign lane is left from an earlier codeword
      sign_mask_w2[lane] = fresh_w2 || !frozen_w2[lane] || applied_w2[lane];
    end
  end

  // ===========================================================================
  // Masks to the inverse shift (w3)
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_mask_w3 <= '0;
      frozen_w3    <= '0;
      sign_mask_w3 <= '0;
      applied_w3   <= '0;
    end else if (valid_w2) begin
      post_mask_w3 <= post_mask_w2;
      frozen_w3    <= freeze_w2;
      sign_mask_w3 <= sign_mask_w2;
      applied_w3   <= ~frozen_w2;
    end
  end

endmodule
