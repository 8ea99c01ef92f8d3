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
  // New posterior and write gate (w2)
  // ===========================================================================

  // A frozen lane keeps its posterior. It is written only when its check
  // fails, which releases it, and its sign lane is written with applied clear.
  commit_lane_t   [Lanes-1:0] commit_w2;
  nyl_sign_lane_t [Lanes-1:0] sign_w2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      message_lane_t message;
      nyl_post_t     post_new;

      message = message_w2[lane];
      post_new = message.q.frozen ? message.q.q : add_sat(message.q.q, message.mag, message.sign);

      commit_w2[lane].mask = !message.q.frozen || message.check;
      commit_w2[lane].frozen = message.q.frozen && !message.check;
      commit_w2[lane].post = post_new;
      sign_w2[lane].applied = !message.q.frozen;
      sign_w2[lane].sign = message.sign;
      flip_w2[lane] = !message.q.frozen && (sign_of(post_new) != message.q.read_sign);
    end
  end

  // ===========================================================================
  // Inverse shift (w3 to w5)
  // ===========================================================================

  logic           [Lanes-1:0][ShiftLaneW-1:0] shift_in_w3;
  logic           [Lanes-1:0][ShiftLaneW-1:0] shift_out_w5;
  nyl_sign_lane_t [Lanes-1:0]                 sign_w3;
  nyl_sign_lane_t [Lanes-1:0]                 sign_w4;

  always_ff @(posedge clk) begin
    if (valid_w2) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        shift_in_w3[lane] <= ShiftLaneW'(commit_w2[lane]);
      end
      sign_w3 <= sign_w2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w3) begin
      sign_w4 <= sign_w3;
    end
    if (valid_w4) begin
      sign_w5 <= sign_w4;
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

  // Every sign lane is written, frozen lanes with applied clear
  assign sign_mask_w5 = '1;

endmodule
