// =============================================================================
// nyl_trk_hist_checker.sv
// Assertions bound to nyl_trk_hist
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_trk_hist_checker
  import nyl_trk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_axis_tvalid,
    input logic                            s_axis_tready,
    input logic                            s_axis_tlast,
    input logic           [   TrkTagW-1:0] s_axis_tid,
    input logic                            regs_hist_offer_valid,
    input nyl_trk_offer_t                  regs_hist_offer,
    input logic                            hist_regs_offer_take,
    input logic                            hist_regs_unknown,
    input logic                            regs_units_abort,
    input logic                            hist_est_page_valid,
    input nyl_trk_page_t                   hist_est_page,
    input logic                            est_hist_page_ready,
    input logic                            est_hist_page_release,
    // internal
    input logic                            tready_q,
    input logic                            frame_idle,
    input logic                            count_beat_valid,
    input logic           [TrkPlanesW-1:0] count_beat_index,
    input logic           [TrkPlanesW-1:0] job_planes,
    input logic                            end_valid,
    input logic                            drain_done,
    input logic           [           1:0] drained_count_q,
    input logic                            close,
    input nyl_trk_job_t                    close_job,
    input logic           [           1:0] ended_count_q,
    input logic           [           1:0] page_valid_q,
    input logic                            page_held_q
);

  // Jobs in the unit: the page slots, the ended jobs in the accumulators and
  // the frame being counted. A frame is taken with at most two of the others,
  // and an aborted job only joins two pages and one ended job.
  localparam int unsigned HeldJobs = 4;
  localparam int unsigned PageDepth = 2;
  localparam int unsigned HeldW = $clog2(HeldJobs + 1);
  localparam int unsigned SlotW = $clog2(HeldJobs);

  // Frame length and estimator readiness of the TREADY gap bound
  localparam int unsigned LongCols = 16;
  localparam int unsigned ReadyRun = 16;
  localparam int unsigned ReadyRunW = $clog2(ReadyRun + 1);
  localparam int unsigned BeatW = 10;

  logic check_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_active_q <= 1'b0;
    end else begin
      check_active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Reference state
  // ===========================================================================

  logic in_frame_q;
  logic beat_accept;
  logic first_beat;
  logic offer_match;
  logic frame_take;
  logic page_take;

  assign beat_accept = s_axis_tvalid && s_axis_tready;
  assign first_beat  = beat_accept && !in_frame_q;
  assign offer_match = regs_hist_offer_valid && s_axis_tid == regs_hist_offer.job.tag;
  assign frame_take  = first_beat && hist_regs_offer_take;
  assign page_take   = hist_est_page_valid && est_hist_page_ready;

  // Frame in progress, from the handshakes alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (beat_accept) begin
      in_frame_q <= !s_axis_tlast;
    end
  end

  // Frame of a live job, with the beats counted so far
  logic               counting_q;
  logic [  BeatW-1:0] beats_q;
  logic [  BeatW-1:0] beats_total_q;
  logic [TrkColW-1:0] cols_q;
  logic [  BeatW-1:0] take_total;
  logic               count_expected;
  logic               count_stops;

  assign take_total = BeatW'(regs_hist_offer.job.cols) * BeatW'(regs_hist_offer.job.planes + 2'd1);
  assign count_expected = beat_accept && !regs_units_abort
                       && (frame_take && !regs_hist_offer.aborted
                           || counting_q && beats_q < beats_total_q);
  assign count_stops = regs_units_abort || beat_accept && s_axis_tlast
                    || count_expected && beats_q + BeatW'(1) == beats_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting_q    <= 1'b0;
      beats_q       <= '0;
      beats_total_q <= '0;
      cols_q        <= '0;
    end else if (frame_take && !regs_hist_offer.aborted && !regs_units_abort) begin
      counting_q    <= !s_axis_tlast;
      beats_q       <= BeatW'(1);
      beats_total_q <= take_total;
      cols_q        <= regs_hist_offer.job.cols;
    end else if (counting_q) begin
      if (count_stops) begin
        counting_q <= 1'b0;
      end
      if (count_expected) begin
        beats_q <= beats_q + BeatW'(1);
      end
    end
  end

  // Taken jobs not yet handed on, oldest first
  nyl_trk_job_t [HeldJobs-1:0] held_job_q;
  logic         [   HeldW-1:0] held_count_q;
  logic         [   SlotW-1:0] held_head_q;
  logic         [   SlotW-1:0] held_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
      held_head_q  <= '0;
      held_tail_q  <= '0;
    end else begin
      if (hist_regs_offer_take) begin
        held_tail_q <= held_tail_q + SlotW'(1);
      end
      if (page_take) begin
        held_head_q <= held_head_q + SlotW'(1);
      end
      held_count_q <= held_count_q + HeldW'(hist_regs_offer_take) - HeldW'(page_take);
    end
  end

  always_ff @(posedge clk) begin
    if (hist_regs_offer_take) begin
      held_job_q[held_tail_q] <= regs_hist_offer.job;
    end
  end

  // Taken jobs whose counts have not yet moved to the page slots, and
  // the slot of the job being counted
  logic [HeldW-1:0] unmoved_count_q;
  logic [SlotW-1:0] unmoved_head_q;
  logic [SlotW-1:0] count_slot_q;
  logic [SlotW-1:0] beat_slot;

  assign beat_slot = frame_take ? held_tail_q : count_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unmoved_count_q <= '0;
      unmoved_head_q  <= '0;
      count_slot_q    <= '0;
    end else begin
      unmoved_count_q <= unmoved_count_q + HeldW'(hist_regs_offer_take) - HeldW'(close);
      if (close) begin
        unmoved_head_q <= unmoved_head_q + SlotW'(1);
      end
      if (frame_take) begin
        count_slot_q <= held_tail_q;
      end
    end
  end

  // A plane beat's count lands in the next cycle, and the tail counts of a
  // plane 2 beat one cycle later
  logic             land_valid_q;
  logic [SlotW-1:0] land_slot_q;
  logic             tail_issue_q;
  logic [SlotW-1:0] tail_issue_slot_q;
  logic             tail_land_q;
  logic [SlotW-1:0] tail_land_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid_q <= 1'b0;
      tail_issue_q <= 1'b0;
      tail_land_q  <= 1'b0;
    end else begin
      land_valid_q <= count_beat_valid && count_beat_index != '0;
      tail_issue_q <= count_beat_valid && count_beat_index == 2'd3;
      tail_land_q  <= tail_issue_q;
    end
  end

  always_ff @(posedge clk) begin
    land_slot_q       <= beat_slot;
    tail_issue_slot_q <= beat_slot;
    tail_land_slot_q  <= tail_issue_slot_q;
  end

  // Estimator ready without a break
  logic [ReadyRunW-1:0] ready_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_run_q <= '0;
    end else if (!est_hist_page_ready) begin
      ready_run_q <= '0;
    end else if (ready_run_q != ReadyRunW'(ReadyRun)) begin
      ready_run_q <= ready_run_q + ReadyRunW'(1);
    end
  end

  // ===========================================================================
  // Input stream
  // ===========================================================================

  // Checked from the second cycle of reset, because a simulation that starts
  // in reset sees no reset edge and its flops take reset values at a clock
  a_tready_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_axis_tready)
  else $error("TREADY high in reset");

  a_tready_flop :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready == tready_q)
  else $error("TREADY not driven from its flop");

  a_tready_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    in_frame_q |-> s_axis_tready)
  else $error("TREADY low inside a frame");

  a_frame_state :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q) frame_idle == !in_frame_q)
  else $error("frame state lost the stream's frame boundary");

  a_beat_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    count_beat_valid == count_expected)
  else $error("beat counted that belongs to no live job, or a live beat discarded");

  a_beat_index :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    count_beat_valid
      |-> frame_take && regs_hist_offer.job.planes != '0 && count_beat_index == '0
          || !frame_take && job_planes != '0 && count_beat_index <= job_planes)
  else $error("beat index outside the column");

  a_count_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    counting_q |-> beats_q <= beats_total_q)
  else $error("more beats counted than the job's frame holds");

  // ===========================================================================
  // Offer and takes
  // ===========================================================================

  a_take_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_regs_offer_take |-> regs_hist_offer_valid)
  else $error("take while no job is offered");

  a_take_match :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    first_beat && offer_match |-> hist_regs_offer_take)
  else $error("first beat of the offered job did not take it");

  a_take_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_regs_offer_take
      |-> first_beat && offer_match
          || !beat_accept && !in_frame_q && regs_hist_offer.aborted)
  else $error("take without a matching first beat or an aborted offer");

  a_unknown_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_regs_unknown == $past(
      first_beat && !offer_match
  ))
  else $error("unknown frame pulse does not match a discarded first beat");

  a_held_jobs :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    held_count_q <= HeldW'(HeldJobs))
  else $error("more jobs in the unit than it can hold");

  // ===========================================================================
  // Page handoff
  // ===========================================================================

  nyl_trk_page_t        page_fields;
  logic                 counts_bounded;
  logic                 counts_unused_zero;
  logic          [16:0] page_cells;

  always_comb begin
    page_fields         = hist_est_page;
    page_fields.aborted = 1'b0;
  end

  assign page_cells = {1'b0, hist_est_page.job.cols, 8'd0};

  always_comb begin
    counts_bounded = 17'(hist_est_page.n0) + 17'(hist_est_page.n1) <= page_cells;
    counts_unused_zero = 1'b1;
    for (int unsigned level = 0; level < TrkLevels; level++) begin
      counts_bounded = counts_bounded && hist_est_page.e10[level] <= hist_est_page.n0
                    && hist_est_page.e01[level] <= hist_est_page.n1;
      if (!(hist_est_page.job.planes == 2'd3
            || hist_est_page.job.planes == 2'd2 && level % 2 == 1
            || level == TrkHardLevel)) begin
        counts_unused_zero = counts_unused_zero && hist_est_page.e10[level] == '0
                          && hist_est_page.e01[level] == '0;
      end
    end
  end

  a_page_order :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    page_take |-> held_count_q != '0 && hist_est_page.job == held_job_q[held_head_q])
  else $error("page handed on out of job order or without a taken job");

  a_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_est_page_valid && !est_hist_page_ready
      |=> hist_est_page_valid && page_fields == $past(
      page_fields
  ) && hist_est_page.aborted == ($past(
      hist_est_page.aborted
  ) || $past(
      regs_units_abort
  )))
  else $error("waiting page changed, or its aborted flag not set by the abort alone");

  a_page_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_est_page_valid |-> counts_bounded && counts_unused_zero)
  else $error("page counts exceed its cells or an unused level is counted");

  a_page_cells :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_est_page_valid && !hist_est_page.aborted && !hist_est_page.input_error
      |-> 17'(hist_est_page.n0) + 17'(hist_est_page.n1) == page_cells)
  else $error("complete page does not count every cell");

  a_drained_ended :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    drained_count_q <= ended_count_q && !(drain_done && drained_count_q == ended_count_q))
  else $error("page complete without an ended job");

  // The held page leaves the accumulators before the next job counts only
  // because the estimator keeps its ready up until it takes a page
  a_ready_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    est_hist_page_ready && !hist_est_page_valid |=> est_hist_page_ready)
  else $error("estimator dropped its ready without taking a page");

  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_regs_offer_take |-> ended_count_q < 2'd2)
  else $error("job taken with no free ended entry");

  // Pages in the unit
  logic [HeldW-1:0] page_count;
  logic [HeldW-1:0] occupied;
  logic             page_free;

  assign page_count = HeldW'(page_valid_q[0]) + HeldW'(page_valid_q[1]);
  assign occupied   = held_count_q + HeldW'(page_held_q);
  assign page_free  = page_held_q && est_hist_page_release;

  // A short frame finds no page ahead of it, or one with the estimator
  // ready, and a long frame at most two in the unit, held page included
  a_take_backlog :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    frame_take
      |-> regs_hist_offer.job.cols >= TrkColW'(LongCols) && occupied <= HeldW'(PageDepth)
          || held_count_q == '0
          || held_count_q == HeldW'(1) && est_hist_page_ready)
  else $error("frame taken with more pages ahead of it than its record latency allows");

  // ===========================================================================
  // Page slots
  // ===========================================================================

  a_slots_packed :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    (page_valid_q[0] && !page_held_q) == hist_est_page_valid
      && (!page_valid_q[1] || page_valid_q[0]) && (!page_held_q || page_valid_q[0]))
  else $error("page in slot 1 with slot 0 empty, or slot 0 not the offered or held page");

  // Every taken job is in the accumulators, in a page slot or counted, and
  // the held page has left them
  a_page_jobs :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    held_count_q + HeldW'(page_held_q) == unmoved_count_q + page_count)
  else $error("page lost or duplicated between the accumulators and the page slots");

  a_close_free :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    close |-> page_count < HeldW'(PageDepth) || page_free)
  else $error("page slot overwritten while its page waits or is held");

  // The estimator reads the level counts of the held page until it releases
  // it
  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    page_held_q && !est_hist_page_release
      |=> page_held_q && page_fields == $past(page_fields))
  else $error("held page changed before its release");

  a_held_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    page_take |=> page_held_q)
  else $error("page taken but not held");

  a_close_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    close |-> drain_done || drained_count_q != '0)
  else $error("page moved before its last count landed");

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    close |-> unmoved_count_q != '0 && close_job == held_job_q[unmoved_head_q])
  else $error("page moved out of job order or without a taken job");

  // Each count lands in the accumulators while they hold its own job
  a_land_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    land_valid_q |-> land_slot_q == unmoved_head_q)
  else $error("count landed on the page of another job");

  a_tail_land_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    tail_land_q |-> tail_land_slot_q == unmoved_head_q)
  else $error("tail count landed on the page of another job");

  a_ended_room :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    end_valid |-> ended_count_q < 2'd2 || close)
  else $error("job ended with no room to close it");

  // ===========================================================================
  // Gap between frames
  // ===========================================================================

  // TLAST of a complete frame of at least LongCols columns, with the
  // estimator taking every page in the cycles before it
  logic long_frame_end;
  logic long_end;
  logic offer_open;

  assign long_frame_end = beat_accept && s_axis_tlast && end_valid && counting_q
                       && beats_q + BeatW'(1) == beats_total_q
                       && cols_q >= TrkColW'(LongCols);
  assign long_end = long_frame_end && ready_run_q == ReadyRunW'(ReadyRun);
  assign offer_open = regs_hist_offer_valid && !regs_hist_offer.aborted && !regs_units_abort;

  a_frame_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    long_end && offer_open |=> s_axis_tready)
  else $error("TREADY low after the TLAST of a long frame");

  // Between long frames only the release of the page two before the ending
  // frame is needed, whatever the estimator works on
  logic long_offer_open;
  logic earlier_pages_taken;

  assign long_offer_open = offer_open && regs_hist_offer.job.cols >= TrkColW'(LongCols);
  assign earlier_pages_taken = occupied <= HeldW'(PageDepth)
                            || occupied == HeldW'(PageDepth + 1) && page_free;

  a_long_frame_gap :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    long_frame_end && long_offer_open && earlier_pages_taken |=> s_axis_tready)
  else $error("TREADY low between long frames with at most one earlier page waiting");

  // Between frames TREADY rises only on a live offer that its cycle did not
  // take, so a frame never starts behind a job just taken
  a_ready_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    s_axis_tready && !in_frame_q |-> $past(offer_open && !hist_regs_offer_take))
  else $error("TREADY high between frames with no untaken job offered");

  // ===========================================================================
  // Cover
  // ===========================================================================

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q) $past(
      long_end
  ) && first_beat && hist_regs_offer_take);

  c_abort_counting :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    counting_q && regs_units_abort && !(beat_accept && s_axis_tlast));

  c_abort_take :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    frame_take && regs_units_abort);

  c_frameless_take :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_regs_offer_take && !beat_accept);

  c_page_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_est_page_valid && !est_hist_page_ready && s_axis_tvalid && frame_idle);

  c_count_behind_page :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    count_beat_valid && hist_est_page_valid && !est_hist_page_ready);

  c_close_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    close && drained_count_q != '0 && !drain_done);

  c_second_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    page_valid_q[1] && frame_idle && s_axis_tvalid && s_axis_tready);

  c_long_take_two_waiting :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    frame_take && held_count_q == HeldW'(PageDepth));

  c_one_beat_take :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    frame_take && s_axis_tlast && regs_hist_offer_valid);

  c_page_abort :
  cover property (@(posedge clk) disable iff (!rst_n || !check_active_q)
    hist_est_page_valid && !est_hist_page_ready && regs_units_abort);

endmodule
/* verilator lint_on SYNCASYNCNET */

bind nyl_trk_hist nyl_trk_hist_checker u_hist_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .s_axis_tvalid        (s_axis_tvalid),
    .s_axis_tready        (s_axis_tready),
    .s_axis_tlast         (s_axis_tlast),
    .s_axis_tid           (s_axis_tid),
    .regs_hist_offer_valid(regs_hist_offer_valid),
    .regs_hist_offer      (regs_hist_offer),
    .hist_regs_offer_take (hist_regs_offer_take),
    .hist_regs_unknown    (hist_regs_unknown),
    .regs_units_abort     (regs_units_abort),
    .hist_est_page_valid  (hist_est_page_valid),
    .hist_est_page        (hist_est_page),
    .est_hist_page_ready  (est_hist_page_ready),
    .est_hist_page_release(est_hist_page_release),
    .tready_q             (tready_q),
    .frame_idle           (frame_idle),
    .count_beat_valid     (count_beat_valid),
    .count_beat_index     (count_beat_index),
    .job_planes           (planes_q),
    .end_valid            (end_valid),
    .drain_done           (drain_done),
    .drained_count_q      (drained_count_q),
    .close                (close),
    .close_job            (ended_head.job),
    .ended_count_q        (ended_count_q),
    .page_valid_q         (page_valid_q),
    .page_held_q          (page_held_q)
);
