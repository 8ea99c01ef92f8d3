// =============================================================================
// nyl_trk_hist_count.sv
// Column assembly and per-level page counts
// =============================================================================

module nyl_trk_hist_count
  import nyl_trk_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // beats of the frame being counted
    input  logic                            hist_count_beat_valid,
    input  logic           [TrkPlanesW-1:0] hist_count_beat_index,
    input  logic           [TrkPlanesW-1:0] hist_count_planes,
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

  // Four popcounts take the 15 counts of a three-plane column in four phases,
  // one column every four beats. Slot (phase, unit) always feeds the same
  // count, so every accumulator has a single adder. Slots of levels that the
  // job does not use are not issued.
  localparam int unsigned Units = 4;
  localparam int unsigned Phases = 4;
  localparam int unsigned PhaseW = 2;
  localparam int unsigned PopW = $clog2(TrkLanes + 1);
  localparam int unsigned UnusedLevel = TrkLevels;

  typedef enum logic [1:0] {
    SlotDecoded = 2'd0,
    SlotBelow   = 2'd1,
    SlotAbove   = 2'd2,
    SlotNone    = 2'd3
  } slot_kind_e;

  // Below counts cells decoded 0 that read below the level (e10), above
  // counts cells decoded 1 that read at or above it (e01)
  localparam slot_kind_e SlotKind[Phases][Units] = '{
      '{SlotDecoded, SlotBelow, SlotAbove, SlotBelow},
      '{SlotAbove, SlotBelow, SlotAbove, SlotBelow},
      '{SlotAbove, SlotBelow, SlotAbove, SlotBelow},
      '{SlotAbove, SlotBelow, SlotAbove, SlotNone}
  };

  // The decoded slot is given level 3, which every job uses
  localparam int unsigned SlotLevel[Phases][Units] = '{
      '{3, 3, 3, 1},
      '{1, 5, 5, 0},
      '{0, 2, 2, 4},
      '{4, 6, 6, UnusedLevel}
  };

  typedef logic [TrkLanes-1:0] lanes_t;
  typedef logic [TrkLevels:0] level_mask_t;

  function automatic level_mask_t levels_used(logic [TrkPlanesW-1:0] planes);
    unique case (planes)
      2'd1:    return level_mask_t'(8'b0000_1000);
      2'd2:    return level_mask_t'(8'b0010_1010);
      default: return level_mask_t'(8'b0111_1111);
    endcase
  endfunction

  function automatic logic [PhaseW-1:0] last_phase(logic [TrkPlanesW-1:0] planes);
    unique case (planes)
      2'd1:    return PhaseW'(0);
      2'd2:    return PhaseW'(1);
      default: return PhaseW'(3);
    endcase
  endfunction

  // ===========================================================================
  // Column assembly
  // ===========================================================================

  lanes_t decoded_q;
  lanes_t plane0_q;
  lanes_t plane1_q;
  logic   column_done;

  always_ff @(posedge clk) begin
    if (hist_count_beat_valid && hist_count_beat_index == 2'd0) begin
      decoded_q <= hist_count_beat_data;
    end
    if (hist_count_beat_valid && hist_count_beat_index == 2'd1) begin
      plane0_q <= hist_count_beat_data;
    end
    if (hist_count_beat_valid && hist_count_beat_index == 2'd2) begin
      plane1_q <= hist_count_beat_data;
    end
  end

  assign column_done = hist_count_beat_valid && hist_count_beat_index == hist_count_planes;

  // Snapshot of the whole column, held while its phases issue and the next
  // column assembles. The last plane comes straight from the beat.
  lanes_t                  column_decoded_q;
  lanes_t                  column_plane0_q;
  lanes_t                  column_plane1_q;
  lanes_t                  column_plane2_q;
  logic   [TrkPlanesW-1:0] column_planes_q;

  always_ff @(posedge clk) begin
    if (column_done) begin
      column_decoded_q <= decoded_q;
      column_plane0_q  <= hist_count_planes == 2'd1 ? hist_count_beat_data : plane0_q;
      column_plane1_q  <= hist_count_planes == 2'd2 ? hist_count_beat_data : plane1_q;
      column_plane2_q  <= hist_count_beat_data;
      column_planes_q  <= hist_count_planes;
    end
  end

  // ===========================================================================
  // Level masks
  // ===========================================================================

  lanes_t [TrkLevels-1:0] below;

  assign below[0] = column_plane0_q & ~column_plane1_q & ~column_plane2_q;
  assign below[1] = column_plane0_q & ~column_plane1_q;
  assign below[2] = column_plane0_q & ~(column_plane1_q & ~column_plane2_q);
  assign below[3] = column_plane0_q;
  assign below[4] = column_plane0_q | (column_plane1_q & ~column_plane2_q);
  assign below[5] = column_plane0_q | column_plane1_q;
  assign below[6] = column_plane0_q | column_plane1_q | column_plane2_q;

  lanes_t slot_bits[Phases][Units];

  always_comb begin
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned unit = 0; unit < Units; unit++) begin
        unique case (SlotKind[phase][unit])
          SlotDecoded: slot_bits[phase][unit] = column_decoded_q;
          SlotBelow: slot_bits[phase][unit] = ~column_decoded_q & below[SlotLevel[phase][unit]];
          SlotAbove: slot_bits[phase][unit] = column_decoded_q & ~below[SlotLevel[phase][unit]];
          default: slot_bits[phase][unit] = '0;
        endcase
      end
    end
  end

  // ===========================================================================
  // Phase issue
  // ===========================================================================

  logic              issue_active_q;
  logic [PhaseW-1:0] issue_phase_q;
  logic [PhaseW-1:0] issue_last_q;
  logic              issue_end;

  assign issue_end = issue_active_q && issue_phase_q == issue_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_phase_q  <= '0;
      issue_last_q   <= '0;
    end else if (column_done) begin
      issue_active_q <= 1'b1;
      issue_phase_q  <= '0;
      issue_last_q   <= last_phase(hist_count_planes);
    end else if (issue_end) begin
      issue_active_q <= 1'b0;
    end else if (issue_active_q) begin
      issue_phase_q <= issue_phase_q + PhaseW'(1);
    end
  end

  level_mask_t             issue_levels;
  logic        [Units-1:0] issue_valid;
  lanes_t                  issue_bits   [Units];

  assign issue_levels = levels_used(column_planes_q);

  always_comb begin
    for (int unsigned unit = 0; unit < Units; unit++) begin
      issue_valid[unit] = 1'b0;
      issue_bits[unit]  = '0;
      for (int unsigned phase = 0; phase < Phases; phase++) begin
        if (issue_phase_q == PhaseW'(phase)) begin
          issue_valid[unit] = issue_active_q && issue_levels[SlotLevel[phase][unit]];
          issue_bits[unit]  = slot_bits[phase][unit];
        end
      end
    end
  end

  // ===========================================================================
  // Popcounts
  // ===========================================================================

  localparam int unsigned PopStages = 3;

  logic [    Units-1:0]             pop_valid;
  logic [     PopW-1:0]             pop_count     [Units];
  logic [PopStages-1:0]             phase_valid_q;
  logic [PopStages-1:0][PhaseW-1:0] phase_q;

  for (genvar unit = 0; unit < Units; unit++) begin : gen_popcount
    nyl_popcount #(
        .Width (TrkLanes),
        .CountW(PopW)
    ) u_popcount (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issue_valid[unit]),
        .in_bits  (issue_bits[unit]),
        .out_valid(pop_valid[unit]),
        .out_count(pop_count[unit])
    );
  end

  // Phase of each popcount result, alongside the popcount stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_valid_q <= '0;
    end else begin
      phase_valid_q <= {phase_valid_q[PopStages-2:0], issue_active_q};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_active_q) begin
      phase_q[0] <= issue_phase_q;
    end
    for (int unsigned stage = 1; stage < PopStages; stage++) begin
      if (phase_valid_q[stage-1]) begin
        phase_q[stage] <= phase_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  nyl_trk_count_t acc_q  [Phases][Units];
  nyl_trk_count_t acc_sum[Phases][Units];
  nyl_trk_count_t n0_q;
  nyl_trk_count_t n0_sum;
  logic           n0_hit;

  always_comb begin
    for (int unsigned phase = 0; phase < Phases; phase++) begin
      for (int unsigned unit = 0; unit < Units; unit++) begin
        acc_sum[phase][unit] = acc_q[phase][unit];
        if (pop_valid[unit] && phase_q[PopStages-1] == PhaseW'(phase)) begin
          acc_sum[phase][unit] = acc_q[phase][unit] + TrkCountW'(pop_count[unit]);
        end
      end
    end
  end

  // Cells decoded 0 of the column, from the decoded slot's count
  assign n0_hit = pop_valid[0] && phase_q[PopStages-1] == PhaseW'(0);
  assign n0_sum = n0_hit ? n0_q + TrkCountW'(PopW'(TrkLanes) - pop_count[0]) : n0_q;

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
          acc_q[phase][unit] <= hist_count_close ? '0 : acc_sum[phase][unit];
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
