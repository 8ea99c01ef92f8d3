// =============================================================================
// nyl_trk_regs_formal.sv
// Proof harness for tracking job and record order
// =============================================================================

module nyl_trk_regs_formal
  import nyl_trk_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic             [  TrkApbAddrW-1:0] paddr,
    input logic             [  TrkApbDataW-1:0] pwdata,
    input logic             [TrkApbDataW/8-1:0] pstrb,
    input logic             [              2:0] pprot,
    input logic                                 hist_regs_offer_take,
    input logic                                 hist_regs_unknown,
    input logic                                 est_regs_cpl_reserve,
    input logic                                 est_regs_cpl_valid,
    input nyl_trk_cpl_t                         est_regs_cpl,
    input logic                                 ctx_regs_cmd_done,
    input nyl_trk_ctx_rsp_t                     ctx_regs_rsp,
    input logic             [      TrkTagW-1:0] tag
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // ===========================================================================
  // Tracked tag, any value held for the whole trace
  // ===========================================================================

  logic [TrkTagW-1:0] tag_q;

  always_ff @(posedge clk) begin
    tag_q <= tag;
  end

  always_comb begin
    if (!first_q) assume (tag == tag_q);
  end

  // ===========================================================================
  // Unit with free inputs
  // ===========================================================================

  logic           pready;
  logic           regs_hist_offer_valid;
  nyl_trk_offer_t regs_hist_offer;
  logic           regs_est_cpl_room;
  logic           regs_units_abort;

  /* verilator lint_off PINCONNECTEMPTY */
  nyl_trk_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .prdata               (),
      .pready               (pready),
      .pslverr              (),
      .irq                  (),
      .regs_hist_offer_valid(regs_hist_offer_valid),
      .regs_hist_offer      (regs_hist_offer),
      .hist_regs_offer_take (hist_regs_offer_take),
      .hist_regs_unknown    (hist_regs_unknown),
      .regs_units_abort     (regs_units_abort),
      .regs_est_cpl_room    (regs_est_cpl_room),
      .est_regs_cpl_reserve (est_regs_cpl_reserve),
      .est_regs_cpl_valid   (est_regs_cpl_valid),
      .est_regs_cpl         (est_regs_cpl),
      .regs_ctx_cmd_valid   (),
      .regs_ctx_cmd         (),
      .ctx_regs_cmd_done    (ctx_regs_cmd_done),
      .ctx_regs_rsp         (ctx_regs_rsp)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // APB4 master
  // ===========================================================================

  // The master is not reset with the engine, so its rules hold across reset.
  // It may drop psel after a setup phase, which APB4 does not allow, so that
  // a setup phase alone is shown to submit and pop nothing.
  logic                                           apb_setup_q;
  logic                                           apb_wait_q;
  logic                                           apb_done_q;
  logic [TrkApbAddrW+TrkApbDataW+TrkApbDataW/8:0] apb_request_q;
  logic [TrkApbAddrW+TrkApbDataW+TrkApbDataW/8:0] apb_request;

  assign apb_request = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) begin
    apb_setup_q   <= psel & ~penable;
    apb_wait_q    <= psel & penable & ~pready;
    apb_done_q    <= psel & penable & pready;
    apb_request_q <= apb_request;
  end

  always_comb begin
    if (!first_q) begin
      if (apb_setup_q) assume (!psel || (penable && apb_request == apb_request_q));
      if (apb_wait_q) assume (psel && penable && apb_request == apb_request_q);
      if (apb_done_q) assume (!penable);
      if (penable) assume (apb_setup_q || apb_wait_q);
    end else begin
      assume (!penable);
    end
  end

  // A submit, a pop and an abort act only in an access cycle, never from a
  // setup phase that the master drops
  always_comb begin
    if (rst_n) begin
      p_effects_in_access :
      assert (!(u_regs.u_queue.submit_ok || u_regs.u_queue.pop_ok || regs_units_abort) ||
              (psel && penable));
    end
  end

  // ===========================================================================
  // Neighbour contract
  // ===========================================================================

  logic                 reserved_q;
  logic                 job_take;
  logic                 cpl_push;
  logic [TrkQueueW-1:0] head_index;

  assign job_take   = hist_regs_offer_take;
  assign cpl_push   = est_regs_cpl_valid;
  assign head_index = u_regs.u_queue.job_head_q[TrkQueueW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= 1'b0;
    end else begin
      reserved_q <= est_regs_cpl_reserve | (reserved_q & ~cpl_push);
    end
  end

  // nyl_trk_hist takes only an offered job. The estimator holds one
  // reservation at most and pushes into it the record of the oldest taken
  // job, because pages reach it in the order the offers were taken.
  always_comb begin
    if (rst_n) begin
      if (job_take) assume (regs_hist_offer_valid);
      if (est_regs_cpl_reserve) assume (regs_est_cpl_room && !reserved_q);
      if (cpl_push) begin
        assume (reserved_q && u_regs.u_queue.job_offer_q != u_regs.u_queue.job_head_q);
        assume (est_regs_cpl.tag == u_regs.u_queue.job_q[head_index].tag &&
                est_regs_cpl.ctx == u_regs.u_queue.job_q[head_index].ctx);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  nyl_trk_regs_props u_props (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tag                  (tag),
      .pwdata               (pwdata),
      .submit_ok            (u_regs.u_queue.submit_ok),
      .pop_ok               (u_regs.u_queue.pop_ok),
      .regs_hist_offer_valid(regs_hist_offer_valid),
      .regs_hist_offer      (regs_hist_offer),
      .hist_regs_offer_take (hist_regs_offer_take),
      .est_regs_cpl_reserve (est_regs_cpl_reserve),
      .est_regs_cpl_valid   (est_regs_cpl_valid),
      .est_regs_cpl         (est_regs_cpl),
      .regs_est_cpl_room    (regs_est_cpl_room),
      .reserved_q           (reserved_q),
      .cpl_head             (u_regs.u_queue.cpl_head),
      .job_q                (u_regs.u_queue.job_q),
      .job_outstanding      (u_regs.u_queue.job_outstanding),
      .job_head_q           (u_regs.u_queue.job_head_q),
      .job_offer_q          (u_regs.u_queue.job_offer_q),
      .job_tail_q           (u_regs.u_queue.job_tail_q),
      .offer_valid_q        (u_regs.u_queue.offer_valid_q),
      .offer                (regs_hist_offer),
      .cpl_q                (u_regs.u_queue.cpl_q),
      .cpl_read_q           (u_regs.u_queue.cpl_read_q),
      .cpl_write            (u_regs.u_queue.cpl_write),
      .cpl_count_q          (u_regs.u_queue.cpl_count_q),
      .cpl_reserved_q       (TrkQueueCntW'(u_regs.u_queue.cpl_reserved_q)),
      .cpl_room_q           (u_regs.u_queue.cpl_room_q)
  );

endmodule

// =============================================================================
// Tracked job properties
// =============================================================================

module nyl_trk_regs_props
  import nyl_trk_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic           [     TrkTagW-1:0] tag,
    input logic           [ TrkApbDataW-1:0] pwdata,
    input logic                              submit_ok,
    input logic                              pop_ok,
    input logic                              regs_hist_offer_valid,
    input nyl_trk_offer_t                    regs_hist_offer,
    input logic                              hist_regs_offer_take,
    input logic                              est_regs_cpl_reserve,
    input logic                              est_regs_cpl_valid,
    input nyl_trk_cpl_t                      est_regs_cpl,
    input logic                              regs_est_cpl_room,
    input logic                              reserved_q,
    input nyl_trk_cpl_t                      cpl_head,
    input nyl_trk_job_t                      job_q                [TrkJobDepth],
    input logic           [ TrkJobDepth-1:0] job_outstanding,
    input logic           [TrkQueueCntW-1:0] job_head_q,
    input logic           [TrkQueueCntW-1:0] job_offer_q,
    input logic           [TrkQueueCntW-1:0] job_tail_q,
    input logic                              offer_valid_q,
    input nyl_trk_offer_t                    offer,
    input nyl_trk_cpl_t                      cpl_q                [TrkCplDepth],
    input logic           [   TrkQueueW-1:0] cpl_read_q,
    input logic           [   TrkQueueW-1:0] cpl_write,
    input logic           [TrkQueueCntW-1:0] cpl_count_q,
    input logic           [TrkQueueCntW-1:0] cpl_reserved_q,
    input logic                              cpl_room_q
);

  localparam int unsigned CntW = TrkQueueCntW;
  localparam logic [CntW-1:0] JobFull = CntW'(TrkJobDepth);
  localparam logic [CntW-1:0] CplFull = CntW'(TrkCplDepth);

  logic job_take;
  logic cpl_push;

  assign job_take = hist_regs_offer_take;
  assign cpl_push = est_regs_cpl_valid;

  // ===========================================================================
  // Interface counts
  // ===========================================================================

  logic [CntW-1:0] outstanding_q;
  logic [CntW-1:0] untaken_q;
  logic [CntW-1:0] records_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      untaken_q     <= '0;
      records_q     <= '0;
    end else begin
      outstanding_q <= outstanding_q + CntW'(submit_ok) - CntW'(cpl_push);
      untaken_q     <= untaken_q + CntW'(submit_ok) - CntW'(job_take);
      records_q     <= records_q + CntW'(cpl_push) - CntW'(pop_ok);
    end
  end

  // ===========================================================================
  // Tracked job
  // ===========================================================================

  logic            accept;
  logic            handed;
  logic            complete;
  logic            job_live_q;
  logic            job_taken_q;
  logic [CntW-1:0] job_ahead_q;
  logic [CntW-1:0] take_ahead_q;
  logic            record_live_q;
  logic [CntW-1:0] record_ahead_q;

  assign accept   = submit_ok && pwdata[TrkTagW-1:0] == tag;
  assign handed   = job_take && regs_hist_offer.job.tag == tag;
  assign complete = cpl_push && est_regs_cpl.tag == tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live_q   <= 1'b0;
      job_taken_q  <= 1'b0;
      job_ahead_q  <= '0;
      take_ahead_q <= '0;
    end else begin
      if (accept) begin
        job_live_q   <= 1'b1;
        job_taken_q  <= 1'b0;
        job_ahead_q  <= outstanding_q - CntW'(cpl_push);
        take_ahead_q <= untaken_q - CntW'(job_take);
      end else begin
        if (complete) begin
          job_live_q <= 1'b0;
        end else if (cpl_push && job_ahead_q != '0) begin
          job_ahead_q <= job_ahead_q - 1'b1;
        end
        if (complete) begin
          job_taken_q <= 1'b0;
        end else if (handed) begin
          job_taken_q <= 1'b1;
        end else if (job_take && take_ahead_q != '0) begin
          take_ahead_q <= take_ahead_q - 1'b1;
        end
      end
    end
  end

  // A second record of the tag behind the tracked one is not tracked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_live_q  <= 1'b0;
      record_ahead_q <= '0;
    end else if (!record_live_q) begin
      if (complete) begin
        record_live_q  <= 1'b1;
        record_ahead_q <= records_q - CntW'(pop_ok);
      end
    end else if (pop_ok) begin
      if (record_ahead_q == '0) begin
        record_live_q <= 1'b0;
      end else begin
        record_ahead_q <= record_ahead_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Order, uniqueness and accounting
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // The record of the tracked job is the push after those of every job
      // submitted before it
      p_complete_in_order :
      assert (!(cpl_push && job_live_q) || (est_regs_cpl.tag == tag) == (job_ahead_q == '0));

      p_complete_once : assert (!complete || job_live_q);

      // Offers are taken in submission order, each once
      p_take_in_order :
      assert (!(job_take && job_live_q && !job_taken_q) ||
              (regs_hist_offer.job.tag == tag) == (take_ahead_q == '0));

      p_take_once : assert (!handed || (job_live_q && !job_taken_q));

      p_take_offered : assert (!(job_live_q && !job_taken_q) || regs_hist_offer_valid);

      // The record reaches CPL_HEAD0 once the records ahead of it are popped
      p_record_at_head :
      assert (!(record_live_q && record_ahead_q == '0) ||
              (cpl_count_q != '0 && cpl_head.tag == tag));

      // Every push and pop is counted, also when both fall in one cycle
      p_records_counted : assert (cpl_count_q == records_q);

      p_reservations_bounded :
      assert (cpl_count_q + cpl_reserved_q <= CplFull && cpl_reserved_q == CntW'(reserved_q));

      p_room : assert (regs_est_cpl_room == (cpl_count_q + cpl_reserved_q < CplFull));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_complete_behind : cover (complete && job_ahead_q == '0 && outstanding_q > CntW'(1));
      c_record_popped : cover (record_live_q && record_ahead_q == '0 && pop_ok);
      c_full_reserved : cover (cpl_count_q == CplFull - 1'b1 && reserved_q);
      c_push_pop : cover (cpl_push && pop_ok && cpl_count_q == CplFull - 1'b1);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  logic [     CntW-1:0] taken_count;
  logic [TrkQueueW-1:0] job_slot;
  logic [TrkQueueW-1:0] offer_slot;
  logic [TrkQueueW-1:0] record_slot;

  assign taken_count = outstanding_q - untaken_q;
  assign job_slot    = job_head_q[TrkQueueW-1:0] + TrkQueueW'(job_ahead_q);
  assign offer_slot  = job_offer_q[TrkQueueW-1:0];
  assign record_slot = cpl_read_q + TrkQueueW'(record_ahead_q);

  always_comb begin
    if (rst_n) begin
      h_counts :
      assert (job_tail_q - job_head_q == outstanding_q && outstanding_q <= JobFull &&
              untaken_q <= outstanding_q && job_offer_q == job_head_q + taken_count);

      h_offer :
      assert (offer_valid_q == (untaken_q != '0) &&
              (!offer_valid_q || offer.job == job_q[offer_slot]));

      h_cpl_counts :
      assert (records_q <= CplFull &&
              cpl_write == cpl_read_q + TrkQueueW'(cpl_count_q) &&
              cpl_room_q == (cpl_count_q + cpl_reserved_q < CplFull));

      h_reservation : assert (!reserved_q || cpl_count_q < CplFull);

      h_job_slot :
      assert (!job_live_q || (job_ahead_q < outstanding_q && job_q[job_slot].tag == tag));

      h_job_taken :
      assert (job_live_q ? (job_taken_q ? job_ahead_q < taken_count :
                                          take_ahead_q <= job_ahead_q &&
                                          taken_count + take_ahead_q == job_ahead_q) :
                           !job_taken_q);

      h_record_slot :
      assert (!record_live_q || (record_ahead_q < records_q && cpl_q[record_slot].tag == tag));
    end
  end

  for (genvar slot = 0; slot < TrkJobDepth; slot++) begin : g_slot
    logic [TrkQueueW-1:0] offset;

    assign offset = TrkQueueW'(slot) - job_head_q[TrkQueueW-1:0];

    always_comb begin
      if (rst_n) begin
        h_outstanding : assert (job_outstanding[slot] == ({1'b0, offset} < outstanding_q));

        h_tag_unique :
        assert (!(job_outstanding[slot] && job_q[slot].tag == tag) ||
                (job_live_q && TrkQueueW'(slot) == job_slot));
      end
    end
  end

endmodule
