// =============================================================================
// nyl_trk_hist_count.sv
// Per-level page counts as the planes arrive
// =============================================================================

module nyl_trk_hist_count
  import nyl_trk_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // beats of the frame being counted
    input  logic                            hist_count_beat_valid,
    input  logic           [TrkPlanesW-1:0] hist_count_beat_index,
    input  logic           [  TrkLanes-1:0] hist_count_beat_data,
    // page close
    input  logic                            hist_count_close,
    output nyl_trk_count_t                  count_hist_n0,
    output nyl_trk_count_t                  count_hist_n1,
    output nyl_trk_count_t [ TrkLevels-1:0] count_hist_e10,
    output nyl_trk_count_t [ TrkLevels-1:0] count_hist_e01
);

  // ===========================================================================
  // Count slots
  // ===========================================================================

  // Two pairs of popcounts count the levels of a plane as it arrives. Plane 0
  // gives level 3 and n1, plane 1 levels 1 and 5, plane 2 levels 0 and 6, and
  // levels 2 and 4 follow in the tail cycle after plane 2. Slot (phase, unit)
  // always feeds the same count.
  localparam int unsigned Units = 4;
  localparam int unsigned Phases = 4;
  localparam int unsigned PhaseW = 2;
  localparam int unsigned PopW = $clog2(TrkLanes + 1);
  localparam int unsigned UnusedLevel = TrkLevels;

  localparam logic [PhaseW-1:0] PhasePlane0 = 2'd0;
  localparam logic [PhaseW-1:0] PhaseTail = 2'd3;

  typedef enum logic [1:0] {
    SlotDecoded = 2'd0,
    SlotBelow   = 2'd1,
    SlotAbove   = 2'd2,
    SlotNone    = 2'd3
  } slot_kind_e;

  // Below counts cells decoded 0 that read below the level (e10), above
  // counts cells decoded 1 that read at or above it (e01)
  localparam slot_kind_e SlotKind[Phases][Units] = '{
      '{SlotNone, SlotDecoded, SlotBelow, SlotAbove},
      '{SlotBelow, SlotAbove, SlotBelow, SlotAbove},
      '{SlotBelow, SlotAbove, SlotBelow, SlotAbove},
      '{SlotBelow, SlotAbove, SlotBelow, SlotAbove}
  };

  // The decoded slot is given level 3, which every job uses
  localparam int unsigned SlotLevel[Phases][Units] = '{
      '{UnusedLevel, 3, 3, 3},
      '{1, 1, 5, 5},
      '{0, 0, 6, 6},
      '{2, 2, 4, 4}
  };

  typedef logic [TrkLanes-1:0] lanes_t;

  // ===========================================================================
  // Planes held for the column
  // ===========================================================================

  lanes_t decoded_q;
  lanes_t plane0_q;
  lanes_t plane1_q;
  logic   tail_q;

  // Plane 2 is not kept. With its beat, plane1_q takes plane 1 and not plane
  // 2, which is all that the tail cycle reads of planes 1 and 2.
  always_ff @(posedge clk) begin
    if (hist_count_beat_valid && hist_count_beat_index == 2'd0) begin
      decoded_q <= hist_count_beat_data;
    end
    if (hist_count_beat_valid && hist_count_beat_index == 2'd1) begin
      plane0_q <= hist_count_beat_data;
    end
    if (hist_count_beat_valid && hist_count_beat_index == 2'd2) begin
      plane1_q <= hist_count_beat_data;
    end else if (hist_count_beat_valid && hist_count_beat_index == 2'd3) begin
      plane1_q <= plane1_q & ~hist_count_beat_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= 1'b0;
    end else begin
      tail_q <= hist_count_beat_valid && hist_count_beat_index == 2'd3;
    end
  end

  // ===========================================================================
  // Phase issue
  // ===========================================================================

  // The lane selects follow the beat index alone, so that the late beat valid
  // reaches only the valid flags and not the 256 lanes
  logic              select_plane0;
  logic              select_plane1;
  logic              select_plane2;
  logic              issue_valid;
  logic [PhaseW-1:0] issue_phase;

  assign select_plane0 = hist_count_beat_index == 2'd1;
  assign select_plane1 = hist_count_beat_index == 2'd2;
  assign select_plane2 = hist_count_beat_index == 2'd3;

  assign issue_valid   = tail_q || hist_count_beat_valid && hist_count_beat_index != 2'd0;
  assign issue_phase   = tail_q ? PhaseTail : hist_count_beat_index - PhaseW'(1);

  // ===========================================================================
  // Level masks
  // ===========================================================================

  // Pair A counts a level below 3 with mask plane0 & ~upper, pair B the
  // level above it with mask plane0 | upper. With plane 0 itself, pair A
  // takes an empty mask, so that its above unit counts n1.
  lanes_t plane0;
  lanes_t upper;
  lanes_t mask_a;
  lanes_t mask_b;
  logic   upper_set;
  logic   upper_plane1;

  assign plane0 = select_plane0 ? hist_count_beat_data : plane0_q;
  assign upper_set = select_plane1 || select_plane2;
  assign upper_plane1 = select_plane2 || tail_q;

  for (genvar lane = 0; lane < TrkLanes; lane++) begin : gen_lane
    // Plane 1 for levels 1 and 5, plane 1 or 2 for levels 0 and 6, plane 1
    // and not plane 2 for levels 2 and 4
    assign upper[lane]  = hist_count_beat_data[lane] && upper_set || plane1_q[lane] && upper_plane1;
    assign mask_a[lane] = plane0_q[lane] && !(upper[lane] || select_plane0);
    assign mask_b[lane] = plane0[lane] || upper[lane];
  end

  lanes_t issue_bits[Units];

  assign issue_bits[0] = ~decoded_q & mask_a;
  assign issue_bits[1] = decoded_q & ~mask_a;
  assign issue_bits[2] = ~decoded_q & mask_b;
  assign issue_bits[3] = decoded_q & ~mask_b;

  // ===========================================================================
  // Popcounts
  // ===========================================================================

  logic [  PopW-1:0] pop_count[Units];
  logic               pop_valid;
  logic [PhaseW-1:0] pop_phase;

  for (genvar unit = 0; unit < Units; unit++) begin : gen_popcount
    nyl_trk_hist_pop #(
        .Width (TrkLanes),
        .CountW(PopW)
    ) u_pop (
        .clk      (clk),
        .in_bits  (issue_bits[unit]),
        .out_count(pop_count[unit])
    );
  end

  // Phase of each popcount result, beside the popcount's register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid <= 1'b0;
    end else begin
      pop_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      pop_phase <= issue_phase;
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  // Each popcount has one adder, shared by the counts of its four phases
  nyl_trk_count_t acc_q   [Phases] [Units];
  nyl_trk_count_t acc_sum [Phases] [Units];
  nyl_trk_count_t unit_acc[ Units];
  nyl_trk_count_t unit_sum[ Units];
  nyl_trk_count_t n0_q;
  nyl_trk_count_t n0_sum;
  logic           n0_hit;

  always_comb begin
    for (int unsigned unit = 0; unit < Units; unit++) begin
      unit_acc[unit] = '0;
      for (int unsigned phase = 0; phase < Phases; phase++) begin
        if (pop_phase == PhaseW'(phase)) begin
          unit_acc[unit] = acc_q[phase][unit];
        end
      end
      unit_sum[unit] = unit_acc[unit] + TrkCountW'(pop_count[unit]);
    end
  end

  always_comb begin
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned unit = 0; unit < Units; unit++) begin
        acc_sum[phase][unit] = acc_q[phase][unit];
        if (pop_valid && pop_phase == PhaseW'(phase)) begin
          acc_sum[phase][unit] = unit_sum[unit];
        end
      end
    end
  end

  // Cells decoded 0 of the column, from the decoded slot's count
  assign n0_hit = pop_valid && pop_phase == PhasePlane0;
  assign n0_sum = n0_hit ? n0_q + TrkCountW'(PopW'(TrkLanes) - pop_count[1]) : n0_q;

  // The slot without a count keeps a zero accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned phase = 0; phase < Phases; phase++) begin
        for (int unsigned unit = 0; unit < Units; unit++) begin
          acc_q[phase][unit] <= '0;
        end
      end
      n0_q <= '0;
    end else begin
      for (int unsigned phase = 0; phase < Phases; phase++) begin
        for (int unsigned unit = 0; unit < Units; unit++) begin
          if (hist_count_close || SlotKind[phase][unit] == SlotNone) begin
            acc_q[phase][unit] <= '0;
          end else begin
            acc_q[phase][unit] <= acc_sum[phase][unit];
          end
        end
      end
      n0_q <= hist_count_close ? '0 : n0_sum;
    end
  end

  // ===========================================================================
  // Page counts
  // ===========================================================================

  // Levels a job does not use were never issued, so their sums are zero
  always_comb begin
    count_hist_n0  = n0_sum;
    count_hist_n1  = '0;
    count_hist_e10 = '0;
    count_hist_e01 = '0;
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned unit = 0; unit < Units; unit++) begin
        unique case (SlotKind[phase][unit])
          SlotDecoded: count_hist_n1 = acc_sum[phase][unit];
          SlotBelow:   count_hist_e10[SlotLevel[phase][unit]] = acc_sum[phase][unit];
          SlotAbove:   count_hist_e01[SlotLevel[phase][unit]] = acc_sum[phase][unit];
          default: begin
          end
        endcase
      end
    end
  end

endmodule
