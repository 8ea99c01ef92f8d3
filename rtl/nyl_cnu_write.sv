// =============================================================================
// nyl_cnu_write.sv
// Check node write pass lane datapath
// =============================================================================

module nyl_cnu_write
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    valid_w1,
    input  nyl_q_lane_t    [  Lanes-1:0]            q_w1,
    input  nyl_rec_lane_t  [        1:0][Lanes-1:0] records,
    input  logic                                    slot_w1,
    input  logic           [   DegW-1:0]            position_w1,
    input  logic           [OffsetW-1:0]            offset,
    input  logic                                    valid_w2,
    input  logic           [  IterW-1:0]            iteration_w2,
    input  logic                                    fresh_w2,
    input  logic                                    ed_enable,
    input  logic           [ NumThr-1:0][ ThrW-1:0] threshold,
    output logic           [  Lanes-1:0]            flip_w2,
    input  logic                                    valid_w3,
    input  logic                                    valid_w4,
    input  logic           [ ShiftW-1:0]            shift_w3,
    output nyl_post_lane_t [  Lanes-1:0]            post_w5,
    output logic           [  Lanes-1:0]            post_mask_w5,
    output nyl_sign_lane_t [  Lanes-1:0]            sign_w5,
    output logic           [  Lanes-1:0]            sign_mask_w5
);

  // ===========================================================================
  // Lane arithmetic
  // ===========================================================================

  // Posterior, frozen bit and lane write mask travel through the shifter
  localparam int unsigned ShiftLaneW = EarlyDecision ? PostW + 2 : PostW;

  typedef struct packed {
    nyl_q_lane_t     q;
    logic            sign;
    logic [MagW-1:0] mag;
    logic            check;
  } message_lane_t;

  typedef struct packed {
    logic      mask;
    logic      frozen;
    nyl_post_t post;
  } commit_lane_t;

  function automatic logic [MagW-1:0] less_offset(logic [MagW-1:0] value,
                                                  logic [OffsetW-1:0] amount);
    logic [MagW:0] difference;
    difference = {1'b0, value} - (MagW + 1)'(amount);
    return difference[MagW] ? '0 : difference[MagW-1:0];
  endfunction

  // Saturated base + magnitude, or base - magnitude
  function automatic nyl_post_t add_sat(nyl_post_t base, logic [MagW-1:0] magnitude,
                                        logic subtract);
    logic [PostW:0] term;
    logic [PostW:0] sum;
    term = {(PostW + 1 - MagW)'(0), magnitude};
    sum  = {base[PostW-1], base} + (subtract ? ~term : term) + (PostW + 1)'(subtract);
    if (!sum[PostW] && sum[PostW-1]) begin
      return nyl_post_t'(PostMax);
    end else if (sum[PostW] && (!sum[PostW-1] || (sum[PostW-2:0] == '0))) begin
      return -nyl_post_t'(PostMax);
    end
    return $signed(sum[PostW-1:0]);
  endfunction

  function automatic logic sign_of(nyl_post_t value);
    return value < 0;
  endfunction

  // ===========================================================================
  // New message (w1)
  // ===========================================================================

  message_lane_t [Lanes-1:0] message_w1;
  message_lane_t [Lanes-1:0] message_w2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      nyl_rec_lane_t            record;
      nyl_q_lane_t              q;
      logic          [MagW-1:0] chosen;

      record = records[slot_w1][lane];
      q = q_w1[lane];
      if (!EarlyDecision) begin
        q.frozen = 1'b0;
      end

      chosen = (position_w1 == record.mag.index) ? record.mag.min2 : record.mag.min1;
      message_w1[lane].q = q;
      message_w1[lane].sign = record.parity ^ sign_of(q.q);
      message_w1[lane].mag = less_offset(chosen, offset);
      message_w1[lane].check = record.check;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w1) begin
      message_w2 <= message_w1;
    end
  end

  // ===========================================================================
  // New posterior and flips (w2)
  // ===========================================================================

  // A frozen lane keeps its posterior, so a release writes it back unchanged
  nyl_post_t [Lanes-1:0] post_new_w2;
  logic      [Lanes-1:0] frozen_w2;
  logic      [Lanes-1:0] applied_w2;
  logic      [Lanes-1:0] check_w2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      message_lane_t message;

      message = message_w2[lane];
      post_new_w2[lane] = message.q.frozen ? message.q.q :
          add_sat(message.q.q, message.mag, message.sign);
      frozen_w2[lane] = message.q.frozen;
      applied_w2[lane] = message.q.applied;
      check_w2[lane] = message.check;
      flip_w2[lane] = !message.q.frozen && (sign_of(post_new_w2[lane]) != message.q.read_sign);
    end
  end

  // ===========================================================================
  // Write gates (w2 to w3)
  // ===========================================================================

  nyl_post_t      [Lanes-1:0]                 post_w3;
  logic           [Lanes-1:0]                 sign_bit_w3;
  logic           [Lanes-1:0]                 sign_mask_w3;
  logic           [Lanes-1:0]                 applied_w3;
  logic           [Lanes-1:0][ShiftLaneW-1:0] shift_in_w3;
  nyl_sign_lane_t [Lanes-1:0]                 sign_w3;

  always_ff @(posedge clk) begin
    if (valid_w2) begin
      post_w3 <= post_new_w2;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        sign_bit_w3[lane] <= message_w2[lane].sign;
      end
    end
  end

  // The posterior mask and the new frozen bit travel through the inverse shift
  // with the posterior, while the sign lanes keep check order
  if (EarlyDecision) begin : gen_edec
    logic [Lanes-1:0] post_mask_w3;
    logic [Lanes-1:0] frozen_w3;

    nyl_edec #(
        .Lanes(Lanes)
    ) u_edec (
        .clk         (clk),
        .rst_n       (rst_n),
        .valid_w2    (valid_w2),
        .post_new_w2 (post_new_w2),
        .frozen_w2   (frozen_w2),
        .applied_w2  (applied_w2),
        .check_w2    (check_w2),
        .iteration_w2(iteration_w2),
        .fresh_w2    (fresh_w2),
        .ed_enable   (ed_enable),
        .threshold   (threshold),
        .post_mask_w3(post_mask_w3),
        .frozen_w3   (frozen_w3),
        .sign_mask_w3(sign_mask_w3),
        .applied_w3  (applied_w3)
    );

    for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
      assign shift_in_w3[lane] = {post_mask_w3[lane], frozen_w3[lane], post_w3[lane]};
    end
  end else begin : gen_no_edec
    assign shift_in_w3  = post_w3;
    assign sign_mask_w3 = '1;
    assign applied_w3   = '1;

    logic unused_edec;
    assign unused_edec = ^{frozen_w2, applied_w2, check_w2, iteration_w2, fresh_w2, ed_enable,
                           threshold};
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_sign_w3
    assign sign_w3[lane].applied = applied_w3[lane];
    assign sign_w3[lane].sign    = sign_bit_w3[lane];
  end

  // ===========================================================================
  // Inverse shift (w3 to w5)
  // ===========================================================================

  logic           [Lanes-1:0][ShiftLaneW-1:0] shift_out_w5;
  nyl_sign_lane_t [Lanes-1:0]                 sign_w4;
  logic           [Lanes-1:0]                 sign_mask_w4;

  always_ff @(posedge clk) begin
    if (valid_w3) begin
      sign_w4      <= sign_w3;
      sign_mask_w4 <= sign_mask_w3;
    end
    if (valid_w4) begin
      sign_w5      <= sign_w4;
      sign_mask_w5 <= sign_mask_w4;
    end
  end

  nyl_shift #(
      .Lanes  (Lanes),
      .Width  (ShiftLaneW),
      .Inverse(1'b1)
  ) u_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (valid_w3 || valid_w4),
      .shift_s0(shift_w3),
      .data_s0 (shift_in_w3),
      .data_s2 (shift_out_w5)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      commit_lane_t commit;
      commit = commit_lane_t'(shift_out_w5[lane]);
      if (!EarlyDecision) begin
        commit.mask   = 1'b1;
        commit.frozen = 1'b0;
      end
      post_w5[lane].frozen = commit.frozen;
      post_w5[lane].post   = commit.post;
      post_mask_w5[lane]   = commit.mask;
    end
  end

endmodule
