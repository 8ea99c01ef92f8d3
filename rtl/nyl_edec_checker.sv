// =============================================================================
// nyl_edec_checker.sv
// Early-decision freeze, release and gating assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_edec_checker
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid_w2,
    input logic [Lanes-1:0] frozen_w2,
    input logic [Lanes-1:0] check_w2,
    input logic             fresh_w2,
    input logic             ed_enable,
    input logic [Lanes-1:0] post_mask_w3,
    input logic [Lanes-1:0] frozen_w3,
    input logic [Lanes-1:0] sign_mask_w3,
    input logic [Lanes-1:0] applied_w3
);

  // ===========================================================================
  // Lane classes (w2)
  // ===========================================================================

  logic [Lanes-1:0] held_w2;
  logic [Lanes-1:0] released_w2;

  assign held_w2     = frozen_w2 & ~check_w2;
  assign released_w2 = frozen_w2 & check_w2;

  // ===========================================================================
  // Posterior gate
  // ===========================================================================

  a_held_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> (post_mask_w3 & $past(
      held_w2
  )) == '0);

  a_free_written :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> (post_mask_w3 | $past(
      frozen_w2
  )) == '1);

  a_release_written :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> (post_mask_w3 & $past(
      released_w2
  )) == $past(
      released_w2
  ));

  // ===========================================================================
  // Frozen bits
  // ===========================================================================

  a_release_clears :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> (frozen_w3 & $past(
      frozen_w2
  )) == '0);

  a_freeze_needs_check :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> (frozen_w3 & $past(
      check_w2
  )) == '0);

  a_freeze_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 && !ed_enable |=> frozen_w3 == '0);

  // ===========================================================================
  // Sign gate
  // ===========================================================================

  a_sign_free_written :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> (sign_mask_w3 | $past(
      frozen_w2
  )) == '1);

  a_sign_fresh_written :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 && fresh_w2 |=> sign_mask_w3 == '1);

  a_applied_only_free :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w2 |=> applied_w3 == ~$past(
      frozen_w2
  ));

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) valid_w2 ##1 frozen_w3 != '0);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) valid_w2 && (released_w2 != '0));

  // A released lane whose applied bit is clear is skipped as well, so only
  // the held lanes are counted here
  c_held_sign_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) valid_w2 ##1 (~sign_mask_w3 & $past(
      held_w2
  )) != '0);

endmodule

bind nyl_edec nyl_edec_checker #(
    .Lanes(Lanes)
) u_nyl_edec_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_w2    (valid_w2),
    .frozen_w2   (frozen_w2),
    .check_w2    (check_w2),
    .fresh_w2    (fresh_w2),
    .ed_enable   (ed_enable),
    .post_mask_w3(post_mask_w3),
    .frozen_w3   (frozen_w3),
    .sign_mask_w3(sign_mask_w3),
    .applied_w3  (applied_w3)
);
