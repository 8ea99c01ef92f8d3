// =============================================================================
// nyl_trk_hist.sv
// Frame matching, page counts and page handoff
// =============================================================================

module nyl_trk_hist
  import nyl_trk_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // input stream
    input  logic                          s_axis_tvalid,
    output logic                          s_axis_tready,
    input  logic           [TrkLanes-1:0] s_axis_tdata,
    input  logic                          s_axis_tlast,
    input  logic           [ TrkTagW-1:0] s_axis_tid,
    // offered job and abort from nyl_trk_regs
    input  logic                          regs_hist_offer_valid,
    input  nyl_trk_offer_t                regs_hist_offer,
    output logic                          hist_regs_offer_take,
    output logic                          hist_regs_unknown,
    input  logic                          regs_units_abort,
    // page to nyl_trk_est
    output logic                          hist_est_page_valid,
    output nyl_trk_page_t                 hist_est_page,
    input  logic                          est_hist_page_ready,
    input  logic                          est_hist_page_release
);

  // Cycles from the end of a job to the last add of its counts: the tail
  // cycle after plane 2 and the popcount stage
  localparam int unsigned DrainCycles = 2;

  // Ended jobs still in the accumulators, and the most of them with which a
  // new job is taken
  localparam int unsigned DrainDepth = 2;
  localparam int unsigned HeldW = 2;
  localparam int unsigned HeldTakeMax = 1;

  // Frames of at least this many columns are also taken while a page waits
  // for a busy estimator
  localparam int unsigned LongCols = 16;

  // Page slots ahead of the estimator, and widths of their count and of the
  // pages waiting in all
  localparam int unsigned PageDepth = 2;
  localparam int unsigned PagesW = 2;
  localparam int unsigned WaitW = 3;

  typedef enum logic [1:0] {
    FrameIdle    = 2'd0,
    FrameCount   = 2'd1,
    FrameDiscard = 2'd2
  } frame_state_e;

  typedef struct packed {
    nyl_trk_job_t job;
    logic         aborted;
    logic         input_error;
  } ended_job_t;

  frame_state_e             frame_state_q;
  frame_state_e             frame_state_d;

  // ===========================================================================
  // First beat and takes
  // ===========================================================================

  logic                     tready_q;
  logic                     beat_accept;
  logic                     frame_idle;
  logic                     first_beat;
  logic                     tag_match;
  logic                     frame_take;
  logic                     unknown_start;
  logic                     aborted_take;
  logic                     take;
  logic                     take_aborted;
  logic         [HeldW-1:0] held_q;

  assign beat_accept = s_axis_tvalid && tready_q;
  assign frame_idle = frame_state_q == FrameIdle;
  assign first_beat = frame_idle && beat_accept;
  assign tag_match = regs_hist_offer_valid && s_axis_tid == regs_hist_offer.job.tag;
  assign frame_take = first_beat && tag_match;
  assign unknown_start = first_beat && !tag_match;

  // An aborted job offered between frames is taken without a frame, when an
  // ended entry is free
  assign aborted_take  = frame_idle && !beat_accept && regs_hist_offer_valid
                      && regs_hist_offer.aborted && held_q <= HeldW'(HeldTakeMax);

  assign take = frame_take || aborted_take;
  assign take_aborted = regs_hist_offer.aborted || regs_units_abort;

  assign hist_regs_offer_take = take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_regs_unknown <= 1'b0;
    end else begin
      hist_regs_unknown <= unknown_start;
    end
  end

  // ===========================================================================
  // Frame being counted
  // ===========================================================================

  // The job's other fields go to its ended entry at the take
  logic [TrkPlanesW-1:0] planes_q;
  logic [   TrkColW-1:0] cols_q;
  logic [TrkPlanesW-1:0] beat_index_q;
  logic [   TrkColW-1:0] column_q;
  logic                  counting;
  logic                  last_beat;
  logic                  end_valid;
  logic                  end_aborted;
  logic                  end_input_error;

  assign counting  = frame_state_q == FrameCount;
  assign last_beat = beat_index_q == planes_q && column_q == cols_q - TrkColW'(1);

  always_ff @(posedge clk) begin
    if (frame_take) begin
      planes_q <= regs_hist_offer.job.planes;
      cols_q   <= regs_hist_offer.job.cols;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      column_q     <= '0;
    end else if (frame_take) begin
      beat_index_q <= TrkPlanesW'(1);
      column_q     <= '0;
    end else if (counting && beat_accept) begin
      if (beat_index_q == planes_q) begin
        beat_index_q <= '0;
        column_q     <= column_q + TrkColW'(1);
      end else begin
        beat_index_q <= beat_index_q + TrkPlanesW'(1);
      end
    end
  end

  // Frame state and job end
  always_comb begin
    frame_state_d   = frame_state_q;
    end_valid       = 1'b0;
    end_aborted     = regs_units_abort;
    end_input_error = 1'b0;

    unique case (frame_state_q)
      FrameIdle: begin
        if (aborted_take) begin
          end_valid   = 1'b1;
          end_aborted = 1'b1;
        end else if (frame_take) begin
          if (take_aborted) begin
            end_valid     = 1'b1;
            end_aborted   = 1'b1;
            frame_state_d = s_axis_tlast ? FrameIdle : FrameDiscard;
          end else if (s_axis_tlast) begin
            // A frame is at least two beats long
            end_valid       = 1'b1;
            end_input_error = 1'b1;
          end else begin
            frame_state_d = FrameCount;
          end
        end else if (unknown_start && !s_axis_tlast) begin
          frame_state_d = FrameDiscard;
        end
      end

      FrameCount: begin
        if (regs_units_abort) begin
          end_valid     = 1'b1;
          frame_state_d = beat_accept && s_axis_tlast ? FrameIdle : FrameDiscard;
        end else if (beat_accept && (last_beat || s_axis_tlast)) begin
          end_valid       = 1'b1;
          end_input_error = !(last_beat && s_axis_tlast);
          frame_state_d   = s_axis_tlast ? FrameIdle : FrameDiscard;
        end
      end

      FrameDiscard: begin
        if (beat_accept && s_axis_tlast) begin
          frame_state_d = FrameIdle;
        end
      end

      default: begin
        frame_state_d = FrameIdle;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FrameIdle;
    end else begin
      frame_state_q <= frame_state_d;
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic                            count_beat_valid;
  logic           [TrkPlanesW-1:0] count_beat_index;
  logic                            close;
  nyl_trk_count_t                  count_n0;
  nyl_trk_count_t                  count_n1;
  nyl_trk_count_t [ TrkLevels-1:0] count_e10;
  nyl_trk_count_t [ TrkLevels-1:0] count_e01;

  // Beats of a job that ends aborted in this cycle are not counted
  assign count_beat_valid = frame_take && !take_aborted
                         || counting && beat_accept && !regs_units_abort;

  // The first beat is the decoded beat of column 0. The index is taken from
  // flops alone, because it selects the level masks of every lane.
  assign count_beat_index = counting ? beat_index_q : '0;

  nyl_trk_hist_count u_count (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hist_count_beat_valid(count_beat_valid),
      .hist_count_beat_index(count_beat_index),
      .hist_count_beat_data (s_axis_tdata),
      .hist_count_close     (close),
      .count_hist_n0        (count_n0),
      .count_hist_n1        (count_n1),
      .count_hist_e10       (count_e10),
      .count_hist_e01       (count_e01)
  );

  // ===========================================================================
  // Ended jobs
  // ===========================================================================

  // A job's counts are complete DrainCycles after its end, when its last
  // count has landed, and stay in the accumulators until they move to a
  // page slot. The next job's first count is issued with its plane 0
  // beat, at least 2 cycles after the end, and lands after that move.
  ended_job_t [ DrainDepth-1:0] ended_q;
  ended_job_t                   ended_head;
  logic                         ended_wr_q;
  logic                         ended_rd_q;
  logic       [      HeldW-1:0] ended_count_q;
  logic       [      HeldW-1:0] ended_count_d;
  logic       [      HeldW-1:0] drained_count_q;
  logic       [DrainCycles-1:0] drain_q;
  logic                         drain_done;
  logic                         counts_done;

  // An entry takes its job at the take and its flags at the end. The entry at
  // the write pointer is free at a take, because a job is taken only while at
  // most one ended job is in the accumulators.
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < DrainDepth; entry++) begin
      if (take && ended_wr_q == 1'(entry)) begin
        ended_q[entry].job <= regs_hist_offer.job;
      end
      if (end_valid && ended_wr_q == 1'(entry)) begin
        ended_q[entry].aborted     <= end_aborted;
        ended_q[entry].input_error <= end_input_error;
      end else if (regs_units_abort) begin
        ended_q[entry].aborted <= 1'b1;
      end
    end
  end

  assign ended_count_d = ended_count_q + HeldW'(end_valid) - HeldW'(close);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_wr_q      <= 1'b0;
      ended_rd_q      <= 1'b0;
      ended_count_q   <= '0;
      drained_count_q <= '0;
      drain_q         <= '0;
    end else begin
      if (end_valid) begin
        ended_wr_q <= !ended_wr_q;
      end
      if (close) begin
        ended_rd_q <= !ended_rd_q;
      end
      ended_count_q   <= ended_count_d;
      drained_count_q <= drained_count_q + HeldW'(drain_done) - HeldW'(close);
      drain_q         <= {drain_q[DrainCycles-2:0], end_valid};
    end
  end

  assign drain_done  = drain_q[DrainCycles-1];
  assign counts_done = drained_count_q != '0 || drain_done;
  assign ended_head  = ended_q[ended_rd_q];

  // ===========================================================================
  // Page slots
  // ===========================================================================

  // The oldest ended job moves to a page slot with the accumulator sums once
  // its counts are complete and a slot is free after this cycle. The move
  // clears the accumulators. Slot 0 is offered to the estimator, which then
  // holds it while it reads the level counts, and its release shifts slot 1
  // into it.
  logic          [PageDepth-1:0] page_valid_q;
  logic          [PageDepth-1:0] page_valid_d;
  logic                          page_held_q;
  logic                          page_held_d;
  logic          [   PagesW-1:0] pages_kept;
  logic          [   PagesW-1:0] pages_d;
  logic                          page_take;
  logic                          page_free;
  logic                          close_slot;
  nyl_trk_page_t [PageDepth-1:0] page_q;
  nyl_trk_page_t                 page_new;

  assign page_take   = page_valid_q[0] && !page_held_q && est_hist_page_ready;
  assign page_free   = page_held_q && est_hist_page_release;
  assign page_held_d = page_take || page_held_q && !est_hist_page_release;
  assign pages_kept  = PagesW'(page_valid_q[0]) + PagesW'(page_valid_q[1]) - PagesW'(page_free);
  assign close       = counts_done && pages_kept < PagesW'(PageDepth);
  assign close_slot  = pages_kept != '0;
  assign pages_d     = pages_kept + PagesW'(close);

  always_comb begin
    for (int unsigned slot = 0; slot < PageDepth; slot++) begin
      page_valid_d[slot] = pages_d > PagesW'(slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_valid_q <= '0;
      page_held_q  <= 1'b0;
    end else begin
      page_valid_q <= page_valid_d;
      page_held_q  <= page_held_d;
    end
  end

  always_comb begin
    page_new.job         = ended_head.job;
    page_new.aborted     = ended_head.aborted || regs_units_abort;
    page_new.input_error = ended_head.input_error;
    page_new.n0          = count_n0;
    page_new.n1          = count_n1;
    page_new.e10         = count_e10;
    page_new.e01         = count_e01;
  end

  // An abort marks every waiting page, including one that shifts
  always_ff @(posedge clk) begin
    if (close && !close_slot) begin
      page_q[0] <= page_new;
    end else if (page_free) begin
      page_q[0]         <= page_q[1];
      page_q[0].aborted <= page_q[1].aborted || regs_units_abort;
    end else if (regs_units_abort) begin
      page_q[0].aborted <= 1'b1;
    end

    if (close && close_slot) begin
      page_q[1] <= page_new;
    end else if (regs_units_abort) begin
      page_q[1].aborted <= 1'b1;
    end
  end

  assign hist_est_page_valid = page_valid_q[0] && !page_held_q;
  assign hist_est_page       = page_q[0];

  // ===========================================================================
  // Input ready
  // ===========================================================================

  // A frame's first count must not land before the accumulators have moved
  // to a slot, which a frame of at least LongCols columns outlasts even with
  // both slots taken. A shorter frame behind a busy estimator would miss the
  // record latency limit. The offer of a take cycle is the job just taken, so
  // it never raises the ready.
  logic              est_idle;
  logic              long_offer;
  logic [WaitW-1:0]  occupied_d;
  logic [WaitW-1:0]  waiting_d;
  logic              frame_room_d;
  logic              offer_open;

  assign est_idle     = est_hist_page_ready && !page_valid_q[0];
  assign long_offer   = regs_hist_offer.job.cols >= TrkColW'(LongCols);
  assign occupied_d   = WaitW'(ended_count_d) + WaitW'(pages_d);
  assign waiting_d    = occupied_d - WaitW'(page_held_d);
  assign frame_room_d = waiting_d == '0 || waiting_d == WaitW'(1) && est_idle
                     || occupied_d <= WaitW'(PageDepth) && long_offer;
  assign offer_open   = regs_hist_offer_valid && !regs_hist_offer.aborted && !regs_units_abort
                     && !take;
  assign held_q       = ended_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= frame_state_d != FrameIdle || offer_open && frame_room_d;
    end
  end

  assign s_axis_tready = tready_q;

endmodule
