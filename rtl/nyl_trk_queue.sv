// =============================================================================
// nyl_trk_queue.sv
// Tracking engine staged job, job and completion queues
// =============================================================================

module nyl_trk_queue
  import nyl_trk_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // Register writes
    input  logic           [ TrkApbDataW-1:0] regs_queue_wdata,
    input  logic                              regs_queue_cfg_write,
    input  logic                              regs_queue_level_write,
    input  logic                              regs_queue_soft0_write,
    input  logic                              regs_queue_soft1_write,
    input  logic                              regs_queue_submit,
    input  logic                              regs_queue_pop,
    input  logic                              regs_queue_abort,
    // Register reads
    output logic           [ TrkApbDataW-1:0] queue_regs_job_cfg,
    output logic           [ TrkApbDataW-1:0] queue_regs_job_level,
    output nyl_trk_soft_t                     queue_regs_job_soft,
    output logic           [   TrkNumErr-1:0] queue_regs_submit_error,
    output logic                              queue_regs_pop_empty,
    output logic           [TrkQueueCntW-1:0] queue_regs_job_count,
    output logic           [TrkQueueCntW-1:0] queue_regs_cpl_count,
    output logic           [TrkQueueCntW-1:0] queue_regs_cpl_count_next,
    output nyl_trk_cpl_t                      queue_regs_cpl_head,
    // Offer
    output logic                              regs_hist_offer_valid,
    output nyl_trk_offer_t                    regs_hist_offer,
    input  logic                              hist_regs_offer_take,
    // Completion
    output logic                              regs_est_cpl_room,
    input  logic                              est_regs_cpl_reserve,
    input  logic                              est_regs_cpl_valid,
    input  nyl_trk_cpl_t                      est_regs_cpl
);

  // ===========================================================================
  // Register layouts
  // ===========================================================================

  typedef struct packed {
    logic [7:0]            reserved_4;
    logic [TrkColW-1:0]    cols;
    logic [2:0]            reserved_3;
    logic                  update;
    logic [1:0]            reserved_2;
    logic [TrkPlanesW-1:0] planes;
    logic [TrkCtxW-1:0]    ctx;
  } job_cfg_reg_t;

  typedef struct packed {
    logic [15:0]           reserved;
    logic [TrkMinErrW-1:0] min_err;
    nyl_trk_dac_t          read_offset;
  } job_level_reg_t;

  typedef struct packed {
    logic [7:0]         reserved;
    nyl_trk_dac_t [2:0] offset;
  } job_soft_reg_t;

  localparam logic [TrkQueueCntW-1:0] JobFull = TrkQueueCntW'(TrkJobDepth);
  localparam logic [TrkQueueCntW-1:0] CplFull = TrkQueueCntW'(TrkCplDepth);

  // ===========================================================================
  // Staged job
  // ===========================================================================

  job_cfg_reg_t   job_cfg_q;
  job_level_reg_t job_level_q;
  nyl_trk_soft_t  job_soft_q;
  job_cfg_reg_t   job_cfg_write;
  job_level_reg_t job_level_write;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved bits of the written word
  job_soft_reg_t  job_soft_write;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job_cfg_write            = job_cfg_reg_t'(regs_queue_wdata);
    job_cfg_write.reserved_4 = '0;
    job_cfg_write.reserved_3 = '0;
    job_cfg_write.reserved_2 = '0;
    job_level_write          = job_level_reg_t'(regs_queue_wdata);
    job_level_write.reserved = '0;
    job_soft_write           = job_soft_reg_t'(regs_queue_wdata);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cfg_q   <= '0;
      job_level_q <= '0;
      job_soft_q  <= '0;
    end else begin
      if (regs_queue_cfg_write) begin
        job_cfg_q <= job_cfg_write;
      end
      if (regs_queue_level_write) begin
        job_level_q <= job_level_write;
      end
      if (regs_queue_soft0_write) begin
        job_soft_q[2:0] <= job_soft_write.offset;
      end
      if (regs_queue_soft1_write) begin
        job_soft_q[5:3] <= job_soft_write.offset;
      end
    end
  end

  assign queue_regs_job_cfg   = job_cfg_q;
  assign queue_regs_job_level = job_level_q;
  assign queue_regs_job_soft  = job_soft_q;

  nyl_trk_job_t submit_job;

  always_comb begin
    submit_job.tag         = regs_queue_wdata[TrkTagW-1:0];
    submit_job.ctx         = job_cfg_q.ctx;
    submit_job.planes      = job_cfg_q.planes;
    submit_job.cols        = job_cfg_q.cols;
    submit_job.update      = job_cfg_q.update;
    submit_job.read_offset = job_level_q.read_offset;
    submit_job.min_err     = job_level_q.min_err;
    submit_job.soft_offset = job_soft_q;
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================

  // Entries from head to offer have been taken, entries from offer to tail
  // are queued. Pointers carry a wrap bit.
  nyl_trk_job_t                    job_q           [TrkJobDepth];
  logic         [ TrkJobDepth-1:0] job_aborted_q;
  logic         [TrkQueueCntW-1:0] job_head_q;
  logic         [TrkQueueCntW-1:0] job_offer_q;
  logic         [TrkQueueCntW-1:0] job_tail_q;
  logic         [TrkQueueCntW-1:0] job_count;
  logic         [TrkQueueCntW-1:0] job_queued;
  logic         [TrkQueueCntW-1:0] job_offer_d;
  logic         [TrkQueueCntW-1:0] job_tail_d;
  logic         [ TrkJobDepth-1:0] job_outstanding;
  logic         [ TrkJobDepth-1:0] job_untaken;
  logic         [ TrkJobDepth-1:0] job_aborted_d;
  logic                            submit_ok;
  logic                            job_take;
  logic                            job_push;
  logic                            offer_valid_q;
  logic         [   TrkQueueW-1:0] offer_index;

  assign job_take   = hist_regs_offer_take;
  assign job_push   = est_regs_cpl_valid;
  assign job_count  = job_tail_q - job_head_q;
  assign job_queued = job_tail_q - job_offer_q;

  // Distances from head and offer are taken modulo the depth before the
  // compare
  always_comb begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      logic [TrkQueueW-1:0] from_head;
      logic [TrkQueueW-1:0] from_offer;
      from_head              = TrkQueueW'(entry) - job_head_q[TrkQueueW-1:0];
      from_offer             = TrkQueueW'(entry) - job_offer_q[TrkQueueW-1:0];
      job_outstanding[entry] = {1'b0, from_head} < job_count;
      job_untaken[entry]     = {1'b0, from_offer} < job_queued;
    end
  end

  // The abort marks every job not yet taken, and a job taken in the abort
  // cycle is marked by nyl_trk_hist
  always_comb begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      job_aborted_d[entry] = job_aborted_q[entry] | (regs_queue_abort & job_untaken[entry]);
      if (submit_ok && job_tail_q[TrkQueueW-1:0] == TrkQueueW'(entry)) begin
        job_aborted_d[entry] = 1'b0;
      end
    end
  end

  assign job_offer_d = job_offer_q + TrkQueueCntW'(job_take);
  assign job_tail_d  = job_tail_q + TrkQueueCntW'(submit_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_head_q    <= '0;
      job_offer_q   <= '0;
      job_tail_q    <= '0;
      job_aborted_q <= '0;
      offer_valid_q <= 1'b0;
    end else begin
      job_head_q    <= job_head_q + TrkQueueCntW'(job_push);
      job_offer_q   <= job_offer_d;
      job_tail_q    <= job_tail_d;
      job_aborted_q <= job_aborted_d;
      offer_valid_q <= job_offer_d != job_tail_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      if (submit_ok && job_tail_q[TrkQueueW-1:0] == TrkQueueW'(entry)) begin
        job_q[entry] <= submit_job;
      end
    end
  end

  // The offered entry is read straight from the queue. A submit writes the
  // tail entry, which is never the offered one while the offer is valid.
  assign offer_index             = job_offer_q[TrkQueueW-1:0];
  assign regs_hist_offer_valid   = offer_valid_q;
  assign regs_hist_offer.job     = job_q[offer_index];
  assign regs_hist_offer.aborted = job_aborted_q[offer_index];
  assign queue_regs_job_count    = job_count;

  // ===========================================================================
  // Submit checks
  // ===========================================================================

  // A record pushed in the submit's cycle is seen first, so its job no longer
  // counts as outstanding
  logic         [TrkJobDepth-1:0] tag_match;
  logic                           submit_full;
  logic                           submit_tag;
  logic                           submit_range;
  logic                           levels_ascending;
  nyl_trk_dac_t                   level_offset     [TrkLevels];

  always_comb begin
    for (int entry = 0; entry < TrkJobDepth; entry++) begin
      tag_match[entry] = job_outstanding[entry] && job_q[entry].tag == submit_job.tag &&
          !(job_push && job_head_q[TrkQueueW-1:0] == TrkQueueW'(entry));
    end
  end

  // Level offsets from level 0 up, with the hard level at zero
  always_comb begin
    for (int level = 0; level < TrkLevels; level++) begin
      if (level < TrkHardLevel) begin
        level_offset[level] = job_soft_q[level];
      end else if (level == TrkHardLevel) begin
        level_offset[level] = '0;
      end else begin
        level_offset[level] = job_soft_q[level-1];
      end
    end
  end

  always_comb begin
    case (job_cfg_q.planes)
      2'd2:
      levels_ascending = level_offset[1] < level_offset[3] && level_offset[3] < level_offset[5];
      2'd3: begin
        levels_ascending = 1'b1;
        for (int level = 1; level < TrkLevels; level++) begin
          if (level_offset[level-1] >= level_offset[level]) begin
            levels_ascending = 1'b0;
          end
        end
      end
      default: levels_ascending = 1'b1;
    endcase
  end

  assign submit_full = job_count == JobFull && !job_push;
  assign submit_tag = |tag_match;
  assign submit_range = job_cfg_q.planes == '0 || job_cfg_q.cols == '0 ||
      job_cfg_q.cols > TrkColW'(TrkMaxCols) || job_level_q.min_err == '0 || !levels_ascending;

  logic [TrkNumErr-1:0] submit_error;

  // First refusal in table order
  always_comb begin
    submit_error = '0;
    if (regs_queue_submit) begin
      if (submit_full) begin
        submit_error[TrkErrSubmitFull] = 1'b1;
      end else if (submit_tag) begin
        submit_error[TrkErrSubmitTag] = 1'b1;
      end else if (submit_range) begin
        submit_error[TrkErrSubmitRange] = 1'b1;
      end
    end
  end

  assign submit_ok               = regs_queue_submit & ~|submit_error;
  assign queue_regs_submit_error = submit_error;

  // ===========================================================================
  // Completion queue
  // ===========================================================================

  nyl_trk_cpl_t                    cpl_q          [TrkCplDepth];
  logic         [   TrkQueueW-1:0] cpl_read_q;
  logic         [   TrkQueueW-1:0] cpl_write;
  logic         [TrkQueueCntW-1:0] cpl_count_q;
  logic         [TrkQueueCntW-1:0] cpl_count_d;
  logic                            cpl_reserved_q;
  logic                            cpl_reserved_d;
  logic                            cpl_room_q;
  logic                            pop_empty;
  logic                            pop_ok;
  nyl_trk_cpl_t                    cpl_head;

  assign pop_empty = regs_queue_pop & (cpl_count_q == '0);
  assign pop_ok = regs_queue_pop & ~pop_empty;

  assign cpl_count_d = cpl_count_q + TrkQueueCntW'(job_push) - TrkQueueCntW'(pop_ok);
  // The estimator holds one reservation at most
  assign cpl_reserved_d = est_regs_cpl_reserve | (cpl_reserved_q & ~job_push);
  assign cpl_write = cpl_read_q + cpl_count_q[TrkQueueW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_read_q     <= '0;
      cpl_count_q    <= '0;
      cpl_reserved_q <= 1'b0;
      cpl_room_q     <= 1'b1;
    end else begin
      cpl_read_q     <= cpl_read_q + TrkQueueW'(pop_ok);
      cpl_count_q    <= cpl_count_d;
      cpl_reserved_q <= cpl_reserved_d;
      cpl_room_q     <= cpl_count_d + TrkQueueCntW'(cpl_reserved_d) < CplFull;
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      cpl_q[cpl_write] <= est_regs_cpl;
    end
  end

  assign cpl_head                  = cpl_q[cpl_read_q];
  assign regs_est_cpl_room         = cpl_room_q;
  assign queue_regs_pop_empty      = pop_empty;
  assign queue_regs_cpl_count      = cpl_count_q;
  assign queue_regs_cpl_count_next = cpl_count_d;
  assign queue_regs_cpl_head       = cpl_head;

endmodule
