// =============================================================================
// nyl_trk_queue_checker.sv
// Assertions for the tracking engine job and completion queues
// =============================================================================

module nyl_trk_queue_checker
  import nyl_trk_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // Register requests
    input logic           [ TrkApbDataW-1:0] regs_queue_wdata,
    input logic                              regs_queue_submit,
    input logic                              regs_queue_pop,
    input logic                              regs_queue_abort,
    // Unit ports
    input logic                              regs_hist_offer_valid,
    input nyl_trk_offer_t                    regs_hist_offer,
    input logic                              hist_regs_offer_take,
    input logic                              regs_est_cpl_room,
    input logic                              est_regs_cpl_reserve,
    input logic                              est_regs_cpl_valid,
    input logic           [     TrkTagW-1:0] est_regs_cpl_tag,
    input logic           [     TrkCtxW-1:0] est_regs_cpl_ctx,
    // Job queue
    input logic                              submit_ok,
    input logic                              pop_ok,
    input nyl_trk_job_t                      job_q                [TrkJobDepth],
    input logic           [ TrkJobDepth-1:0] job_aborted_q,
    input logic           [ TrkJobDepth-1:0] job_outstanding,
    input logic           [ TrkJobDepth-1:0] job_untaken,
    input logic           [TrkQueueCntW-1:0] job_head_q,
    input logic           [TrkQueueCntW-1:0] job_offer_q,
    input logic           [TrkQueueCntW-1:0] job_tail_q,
    // Completion queue
    input logic           [TrkQueueCntW-1:0] cpl_count_q,
    input logic                              cpl_reserved_q
);

  localparam logic [TrkQueueCntW-1:0] JobFull = TrkQueueCntW'(TrkJobDepth);
  localparam logic [TrkQueueCntW-1:0] CplFull = TrkQueueCntW'(TrkCplDepth);

  logic [TrkQueueCntW-1:0] job_count;
  logic [TrkQueueCntW-1:0] job_taken;
  logic [   TrkQueueW-1:0] head_index;
  logic [   TrkQueueW-1:0] offer_index;
  logic                    job_push;

  assign job_count   = job_tail_q - job_head_q;
  assign job_taken   = job_offer_q - job_head_q;
  assign head_index  = job_head_q[TrkQueueW-1:0];
  assign offer_index = job_offer_q[TrkQueueW-1:0];
  assign job_push    = est_regs_cpl_valid;

  // ===========================================================================
  // History
  // ===========================================================================

  logic                              abort_q;
  logic                              offer_held_q;
  nyl_trk_offer_t                    offer_q;
  logic           [TrkQueueCntW-1:0] head_q;
  logic           [TrkQueueCntW-1:0] tail_q;
  logic                              push_q;
  logic                              submit_q;
  logic           [ TrkJobDepth-1:0] untaken_q;
  logic           [ TrkJobDepth-1:0] aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q      <= 1'b0;
      offer_held_q <= 1'b0;
      offer_q      <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      push_q       <= 1'b0;
      submit_q     <= 1'b0;
      untaken_q    <= '0;
      aborted_q    <= '0;
    end else begin
      abort_q      <= regs_queue_abort;
      offer_held_q <= regs_hist_offer_valid & ~hist_regs_offer_take;
      offer_q      <= regs_hist_offer;
      head_q       <= job_head_q;
      tail_q       <= job_tail_q;
      push_q       <= job_push;
      submit_q     <= submit_ok;
      untaken_q    <= job_untaken;
      aborted_q    <= job_aborted_q;
    end
  end

  // ===========================================================================
  // Reset values
  // ===========================================================================

  // Checked from the second cycle of reset, because a simulation that starts
  // in reset sees no reset edge and its flops take reset values at a clock.
  // The history of $past starts at zero, which skips the first cycle.
  /* verilator lint_off SYNCASYNCNET */  // reset sampled by this check only
  a_reset_queues :
  assert property (@(posedge clk) rst_n || !$past(
      !rst_n
  ) || (!regs_hist_offer_valid && regs_est_cpl_room && job_count == '0 && cpl_count_q == '0 &&
        !cpl_reserved_q));
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Requests
  // ===========================================================================

  a_submit_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !submit_ok || regs_queue_submit);

  a_pop_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_ok || regs_queue_pop);

  // ===========================================================================
  // Job queue
  // ===========================================================================

  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_count <= JobFull && job_taken <= job_count &&
                   job_count == TrkQueueCntW'($countones(
      job_outstanding
  )));

  // Records leave in queue order, each job once
  a_head_moves_by_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_head_q == head_q + TrkQueueCntW'(push_q));

  a_tail_moves_by_submit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_tail_q == tail_q + TrkQueueCntW'(submit_q));

  a_push_of_taken_job :
  assert property (@(posedge clk) disable iff (!rst_n) !job_push || job_taken != '0);

  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !job_push || (est_regs_cpl_tag == job_q[head_index].tag &&
                                 est_regs_cpl_ctx == job_q[head_index].ctx));

  a_submit_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !submit_ok || job_push || job_count != JobFull);

  // Offer of the oldest job not taken
  a_offer_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_hist_offer_valid == (job_offer_q != job_tail_q));

  a_offer_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !regs_hist_offer_valid || (regs_hist_offer.job == job_q[offer_index] &&
                                              regs_hist_offer.aborted == job_aborted_q[offer_index]));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !hist_regs_offer_take || regs_hist_offer_valid);

  // Only the aborted flag of an offer may change before it is taken
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !offer_held_q || (regs_hist_offer_valid &&
                                     regs_hist_offer.job == offer_q.job &&
                                     (regs_hist_offer.aborted || !offer_q.aborted)));

  // The abort marks every job not yet taken, and nothing else marks a job
  a_abort_marks_untaken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !abort_q || (untaken_q & ~job_aborted_q) == '0);

  a_abort_marks_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   abort_q || (job_aborted_q & ~aborted_q & job_outstanding) == '0);

  for (genvar first = 0; first < TrkJobDepth; first++) begin : g_tag_first
    for (genvar second = first + 1; second < TrkJobDepth; second++) begin : g_tag_second
      a_tags_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(job_outstanding[first] && job_outstanding[second]) ||
                       job_q[first].tag != job_q[second].tag);
    end
  end

  // ===========================================================================
  // Completion queue
  // ===========================================================================

  logic [TrkQueueCntW-1:0] reserved_count;

  assign reserved_count = TrkQueueCntW'(cpl_reserved_q);

  a_reservations_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_count_q + reserved_count <= CplFull && cpl_count_q <= CplFull);

  // The queue keeps one reservation, so a second one would be lost
  a_reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !est_regs_cpl_reserve || !cpl_reserved_q || job_push);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_est_cpl_room == (cpl_count_q + reserved_count < CplFull));

  a_reserve_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) !est_regs_cpl_reserve || regs_est_cpl_room);

  a_push_into_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) !job_push || cpl_reserved_q);

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_ok || cpl_count_q != '0);

  // ===========================================================================
  // Formal proof properties, tracked job life cycle
  // ===========================================================================

  // One tag at a time is followed. Following starts at the next job accepted
  // while no tag is followed and ends at the pop of the tag's last record, and
  // every job of the tag submitted in between is followed too, also behind
  // waiting records of the tag. Counts are kept from the unit ports only. The
  // proof in dv/trk/formal tracks any fixed tag instead. The head record is read
  // by an upward name, so this section needs no new ports.
  logic [     TrkTagW-1:0] track_tag_q;
  logic [     TrkTagW-1:0] track_tag;
  logic [TrkQueueCntW-1:0] track_outstanding_q;
  logic [TrkQueueCntW-1:0] track_untaken_q;
  logic [TrkQueueCntW-1:0] track_records_q;
  logic                    track_active;
  logic                    track_accept;
  logic                    track_handed;
  logic                    track_complete;
  logic                    track_job_live_q;
  logic                    track_job_taken_q;
  logic [TrkQueueCntW-1:0] track_job_ahead_q;
  logic [TrkQueueCntW-1:0] track_take_ahead_q;
  logic [ TrkCplDepth-1:0] track_record_q;
  logic [ TrkCplDepth-1:0] track_record_kept;
  logic [ TrkCplDepth-1:0] track_record_d;
  logic [   TrkQueueW-1:0] track_record_ahead;
  logic [     TrkTagW-1:0] track_head_tag;

  assign track_active = track_job_live_q || track_record_q != '0;
  assign track_tag = track_active ? track_tag_q : regs_queue_wdata[TrkTagW-1:0];
  assign track_accept = submit_ok && regs_queue_wdata[TrkTagW-1:0] == track_tag;
  assign track_handed = track_active && hist_regs_offer_take &&
      regs_hist_offer.job.tag == track_tag_q;
  assign track_complete = track_active && job_push && est_regs_cpl_tag == track_tag_q;
  assign track_head_tag = nyl_trk_queue.cpl_head.tag;

  // Interface counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_tag_q         <= '0;
      track_outstanding_q <= '0;
      track_untaken_q     <= '0;
      track_records_q     <= '0;
    end else begin
      track_tag_q <= track_tag;
      track_outstanding_q <= track_outstanding_q + TrkQueueCntW'(submit_ok) -
          TrkQueueCntW'(job_push);
      track_untaken_q     <= track_untaken_q + TrkQueueCntW'(submit_ok) -
          TrkQueueCntW'(hist_regs_offer_take);
      track_records_q <= track_records_q + TrkQueueCntW'(job_push) - TrkQueueCntW'(pop_ok);
    end
  end

  // Job in the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_job_live_q   <= 1'b0;
      track_job_taken_q  <= 1'b0;
      track_job_ahead_q  <= '0;
      track_take_ahead_q <= '0;
    end else if (track_accept) begin
      track_job_live_q   <= 1'b1;
      track_job_taken_q  <= 1'b0;
      track_job_ahead_q  <= track_outstanding_q - TrkQueueCntW'(job_push);
      track_take_ahead_q <= track_untaken_q - TrkQueueCntW'(hist_regs_offer_take);
    end else begin
      if (track_complete) begin
        track_job_live_q <= 1'b0;
      end else if (job_push && track_job_ahead_q != '0) begin
        track_job_ahead_q <= track_job_ahead_q - 1'b1;
      end
      if (track_complete) begin
        track_job_taken_q <= 1'b0;
      end else if (track_handed) begin
        track_job_taken_q <= 1'b1;
      end else if (hist_regs_offer_take && track_take_ahead_q != '0) begin
        track_take_ahead_q <= track_take_ahead_q - 1'b1;
      end
    end
  end

  // Records of the tag in the completion queue, bit n set for a record with n
  // records ahead of it
  assign track_record_kept  = pop_ok ? track_record_q >> 1 : track_record_q;
  assign track_record_ahead = TrkQueueW'(track_records_q - TrkQueueCntW'(pop_ok));

  always_comb begin
    track_record_d = track_record_kept;
    if (track_complete) begin
      track_record_d[track_record_ahead] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_record_q <= '0;
    end else begin
      track_record_q <= track_record_d;
    end
  end

  a_track_complete_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) job_push && track_job_live_q |->
                   (est_regs_cpl_tag == track_tag_q) == (track_job_ahead_q == '0));

  a_track_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n) track_complete |-> track_job_live_q);

  a_track_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hist_regs_offer_take && track_job_live_q && !track_job_taken_q |->
                   (regs_hist_offer.job.tag == track_tag_q) == (track_take_ahead_q == '0));

  a_track_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_handed |-> track_job_live_q && !track_job_taken_q);

  a_track_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_job_live_q && !track_job_taken_q |-> regs_hist_offer_valid);

  a_track_record_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_record_q[0] |-> cpl_count_q != '0 && track_head_tag == track_tag_q);

  a_track_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count_q == track_records_q);

  c_record_behind_same_tag :
  cover property (@(posedge clk) disable iff (!rst_n) track_complete && track_record_kept != '0);

endmodule

bind nyl_trk_queue nyl_trk_queue_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .regs_queue_wdata     (regs_queue_wdata),
    .regs_queue_submit    (regs_queue_submit),
    .regs_queue_pop       (regs_queue_pop),
    .regs_queue_abort     (regs_queue_abort),
    .regs_hist_offer_valid(regs_hist_offer_valid),
    .regs_hist_offer      (regs_hist_offer),
    .hist_regs_offer_take (hist_regs_offer_take),
    .regs_est_cpl_room    (regs_est_cpl_room),
    .est_regs_cpl_reserve (est_regs_cpl_reserve),
    .est_regs_cpl_valid   (est_regs_cpl_valid),
    .est_regs_cpl_tag     (est_regs_cpl.tag),
    .est_regs_cpl_ctx     (est_regs_cpl.ctx),
    .submit_ok            (submit_ok),
    .pop_ok               (pop_ok),
    .job_q                (job_q),
    .job_aborted_q        (job_aborted_q),
    .job_outstanding      (job_outstanding),
    .job_untaken          (job_untaken),
    .job_head_q           (job_head_q),
    .job_offer_q          (job_offer_q),
    .job_tail_q           (job_tail_q),
    .cpl_count_q          (cpl_count_q),
    .cpl_reserved_q       (cpl_reserved_q)
);
