// =============================================================================
// nyl_cnu_read.sv
// Check node read pass lane datapath
// =============================================================================

module nyl_cnu_read
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    valid_s1,
    input  nyl_post_lane_t [  Lanes-1:0]            post_s1,
    input  logic                                    valid_s2,
    input  logic                                    valid_s3,
    input  logic           [ ShiftW-1:0]            shift_s2,
    input  logic                                    old_load_s3,
    input  nyl_mag_lane_t  [  Lanes-1:0]            old_s3,
    input  logic           [OffsetW-1:0]            offset,
    input  logic                                    use_old_s4,
    input  logic           [   DegW-1:0]            position_s4,
    input  nyl_sign_lane_t [  Lanes-1:0]            sign_s4,
    input  logic                                    valid_s4,
    input  logic                                    valid_s5,
    input  logic                                    first_s5,
    input  logic           [   DegW-1:0]            position_s5,
    input  logic                                    slot_s5,
    output nyl_q_lane_t    [  Lanes-1:0]            q_s5,
    output logic           [  Lanes-1:0]            check_s5,
    output nyl_rec_lane_t  [        1:0][Lanes-1:0] records
);

  // ===========================================================================
  // Lane arithmetic
  // ===========================================================================

  localparam int unsigned PostLaneW = EarlyDecision ? PostW + 1 : PostW;
  localparam logic [MagW-1:0] MagTop = MagW'(MagMax);

  typedef logic [PostLaneW-1:0] shift_lane_t;

  // Old record with the offset already taken off both minima
  typedef struct packed {
    logic [MagW-1:0] mag1;
    logic [MagW-1:0] mag2;
    logic [DegW-1:0] index;
  } old_lane_t;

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

  function automatic logic [MagW-1:0] clip_mag(nyl_post_t value);
    logic [PostW-1:0] magnitude;
    magnitude = $unsigned(sign_of(value) ? -value : value);
    return (magnitude > PostW'(MagMax)) ? MagTop : magnitude[MagW-1:0];
  endfunction

  // ===========================================================================
  // Forward shift (s1 to s4)
  // ===========================================================================

  shift_lane_t [Lanes-1:0] post_s2;
  shift_lane_t [Lanes-1:0] post_s4;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        post_s2[lane] <= PostLaneW'(post_s1[lane]);
      end
    end
  end

  nyl_shift #(
      .Lanes  (Lanes),
      .Width  (PostLaneW),
      .Inverse(1'b0)
  ) u_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (valid_s2 || valid_s3),
      .shift_s0(shift_s2),
      .data_s0 (post_s2),
      .data_s2 (post_s4)
  );

  // ===========================================================================
  // Old record (s3)
  // ===========================================================================

  old_lane_t [Lanes-1:0] old_s4;

  always_ff @(posedge clk) begin
    if (old_load_s3) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        old_s4[lane].mag1  <= less_offset(old_s3[lane].min1, offset);
        old_s4[lane].mag2  <= less_offset(old_s3[lane].min2, offset);
        old_s4[lane].index <= old_s3[lane].index;
      end
    end
  end

  // ===========================================================================
  // Old message and Q (s4)
  // ===========================================================================

  nyl_q_lane_t [Lanes-1:0] q_s4;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      nyl_post_lane_t            post;
      logic                      applied;
      logic           [MagW-1:0] old_mag;
      logic                      old_subtract;

      post = nyl_post_lane_t'(post_s4[lane]);
      if (!EarlyDecision) begin
        post.frozen = 1'b0;
      end
      applied = EarlyDecision ? sign_s4[lane].applied : 1'b1;

      // The sign is masked with the magnitude, because the first visit reads
      // sign and magnitude words that were never written
      old_mag = (position_s4 == old_s4[lane].index) ? old_s4[lane].mag2 : old_s4[lane].mag1;
      old_subtract = !sign_s4[lane].sign;
      if (!use_old_s4 || !applied) begin
        old_mag      = '0;
        old_subtract = 1'b0;
      end

      q_s4[lane].applied = EarlyDecision && use_old_s4 && applied;
      q_s4[lane].frozen = post.frozen;
      q_s4[lane].read_sign = sign_of(post.post);
      q_s4[lane].q = post.frozen ? post.post : add_sat(post.post, old_mag, old_subtract);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      q_s5 <= q_s4;
    end
  end

  // ===========================================================================
  // Min update (s5)
  // ===========================================================================

  nyl_rec_lane_t [Lanes-1:0] record_s5;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      nyl_rec_lane_t current;
      nyl_rec_lane_t next;
      logic [MagW-1:0] mag;

      current = records[slot_s5][lane];
      mag = q_s5[lane].frozen ? MagTop : clip_mag(q_s5[lane].q);

      if (first_s5) begin
        next.mag.min1  = mag;
        next.mag.min2  = MagTop;
        next.mag.index = position_s5;
        next.parity    = sign_of(q_s5[lane].q);
        next.check     = q_s5[lane].read_sign;
      end else begin
        next = current;
        if (mag < current.mag.min1) begin
          next.mag.min1  = mag;
          next.mag.min2  = current.mag.min1;
          next.mag.index = position_s5;
        end else if (mag < current.mag.min2) begin
          next.mag.min2 = mag;
        end
        next.parity = current.parity ^ sign_of(q_s5[lane].q);
        next.check  = current.check ^ q_s5[lane].read_sign;
      end

      record_s5[lane] = next;
      check_s5[lane]  = next.check;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      records[slot_s5] <= record_s5;
    end
  end

endmodule
