// =============================================================================
// nyl_jobq_queue.sv
// Job slots, abort flags, tag fences and completion FIFO
// =============================================================================

module nyl_jobq_queue
  import nyl_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Requests from the register file, in the first APB access cycle
    input  logic                               jobq_queue_submit_valid,
    input  nyl_job_desc_t                      jobq_queue_submit_desc,
    input  logic          [          TagW-1:0] jobq_queue_tag,
    input  logic                               jobq_queue_abort_valid,
    input  logic                               jobq_queue_abort_all,
    input  logic                               jobq_queue_release_valid,
    input  logic                               jobq_queue_pop_valid,
    // Queue state for the register file
    output logic                               queue_jobq_full,
    output logic                               queue_jobq_tag_live,
    output logic                               queue_jobq_tag_fenced,
    output logic                               queue_jobq_abort_miss,
    output logic          [      NumCodes-1:0] queue_jobq_code_busy,
    output logic          [           SlotW:0] queue_jobq_job_count,
    output logic          [$clog2(CplDepth):0] queue_jobq_cpl_count,
    output logic                               queue_jobq_cpl_pending_next,
    output nyl_cpl_t                           queue_jobq_cpl_head,
    output logic                               queue_jobq_cpl_push,
    // nyl_ingest
    output logic                               jobq_ingest_job_valid,
    output nyl_job_t                           jobq_ingest_job,
    input  logic                               ingest_jobq_job_ready,
    input  logic          [          TagW-1:0] ingest_jobq_lookup_tag,
    output logic                               jobq_ingest_tag_waiting,
    output logic                               jobq_ingest_tag_fenced,
    input  logic                               ingest_jobq_fence_set_valid,
    input  logic          [          TagW-1:0] ingest_jobq_fence_set_tag,
    input  logic                               ingest_jobq_fence_clear_valid,
    input  logic          [          TagW-1:0] ingest_jobq_fence_clear_tag,
    // Every unit
    output logic          [    QueueDepth-1:0] jobq_abort,
    // nyl_out
    input  logic                               out_jobq_cpl_valid,
    input  nyl_cpl_t                           out_jobq_cpl,
    output logic                               jobq_out_cpl_ready
);

  localparam int unsigned NumTags = 2 ** TagW;
  localparam int unsigned CplPtrW = $clog2(CplDepth);

  typedef logic [QueueDepth-1:0] slot_mask_t;

  // ===========================================================================
  // Slot events
  // ===========================================================================

  logic          [QueueDepth-1:0] slot_valid_q;
  logic          [QueueDepth-1:0] slot_taken_q;
  logic          [QueueDepth-1:0] slot_abort_q;
  logic          [QueueDepth-1:0] slot_fence_q;
  nyl_job_desc_t                  slot_desc_q  [QueueDepth];
  logic          [     SlotW-1:0] head_q;
  logic          [     SlotW-1:0] take_q;
  logic          [     SlotW-1:0] tail_q;
  logic          [       SlotW:0] job_count_q;

  logic                           cpl_push;
  logic                           job_take;
  slot_mask_t                     slot_free;
  slot_mask_t                     slot_alloc;
  slot_mask_t                     slot_take;
  slot_mask_t                     slot_live;

  assign cpl_push = out_jobq_cpl_valid & jobq_out_cpl_ready;
  assign job_take = jobq_ingest_job_valid & ingest_jobq_job_ready;

  always_comb begin
    slot_free          = '0;
    slot_alloc         = '0;
    slot_take          = '0;
    slot_free[head_q]  = cpl_push;
    slot_alloc[tail_q] = jobq_queue_submit_valid;
    slot_take[take_q]  = job_take;
  end

  // A completion in the same cycle is seen first by submit, abort and code
  // writes, so its slot no longer counts as outstanding
  assign slot_live = slot_valid_q & ~slot_free;

  // ===========================================================================
  // Tag compares
  // ===========================================================================

  slot_mask_t request_match;
  slot_mask_t lookup_match;
  slot_mask_t fence_clear_match;

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      request_match[slot] = slot_desc_q[slot].tag == jobq_queue_tag;
      lookup_match[slot] = slot_desc_q[slot].tag == ingest_jobq_lookup_tag;
      fence_clear_match[slot] = (jobq_queue_release_valid && request_match[slot]) ||
          (ingest_jobq_fence_clear_valid &&
           slot_desc_q[slot].tag == ingest_jobq_fence_clear_tag);
    end
  end

  assign queue_jobq_tag_live = |(slot_live & request_match);

  // ===========================================================================
  // Abort
  // ===========================================================================

  slot_mask_t abort_hit;
  slot_mask_t abort_fence;

  always_comb begin
    abort_hit = '0;
    if (jobq_queue_abort_valid) begin
      abort_hit = jobq_queue_abort_all ? slot_live : slot_live & request_match;
    end
  end

  // A job taken in the abort cycle has started its frame or is fenced by
  // nyl_ingest, so only jobs still untaken are fenced here
  assign abort_fence = abort_hit & ~slot_abort_q & ~(slot_taken_q | slot_take);
  assign queue_jobq_abort_miss = jobq_queue_abort_valid & ~|abort_hit;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  slot_mask_t slot_clear;
  slot_mask_t slot_valid_d;
  slot_mask_t slot_taken_d;
  slot_mask_t slot_abort_d;
  slot_mask_t slot_fence_d;

  assign slot_clear   = slot_alloc | slot_free;
  assign slot_valid_d = slot_alloc | (slot_valid_q & ~slot_free);
  assign slot_taken_d = ~slot_clear & (slot_taken_q | slot_take);
  assign slot_abort_d = ~slot_clear & (slot_abort_q | abort_hit);
  assign slot_fence_d = ~slot_clear & (abort_fence | (slot_fence_q & ~fence_clear_match));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_taken_q <= '0;
      slot_abort_q <= '0;
      slot_fence_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
      slot_taken_q <= slot_taken_d;
      slot_abort_q <= slot_abort_d;
      slot_fence_q <= slot_fence_d;
    end
  end

  // The descriptors are reset although every use is gated by the slot state,
  // because synthesis can fold the tag compares of empty slots into the input
  // control so that an unknown start reaches s_axis_tready in simulation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < QueueDepth; slot++) begin
        slot_desc_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (slot_alloc[slot]) begin
          slot_desc_q[slot] <= jobq_queue_submit_desc;
        end
      end
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q      <= '0;
      take_q      <= '0;
      tail_q      <= '0;
      job_count_q <= '0;
    end else begin
      if (cpl_push) begin
        head_q <= head_q + 1'b1;
      end
      if (job_take) begin
        take_q <= take_q + 1'b1;
      end
      if (jobq_queue_submit_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (jobq_queue_submit_valid != cpl_push) begin
        job_count_q <= jobq_queue_submit_valid ? job_count_q + 1'b1 : job_count_q - 1'b1;
      end
    end
  end

  assign queue_jobq_job_count = job_count_q;
  assign queue_jobq_full      = job_count_q == (SlotW + 1)'(QueueDepth) && !cpl_push;

  always_comb begin
    for (int code = 0; code < NumCodes; code++) begin
      queue_jobq_code_busy[code] = 1'b0;
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (slot_live[slot] && slot_desc_q[slot].code == CodeW'(code)) begin
          queue_jobq_code_busy[code] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Jobs to nyl_ingest
  // ===========================================================================

  assign jobq_ingest_job_valid = slot_valid_q[take_q] & ~slot_taken_q[take_q];
  assign jobq_ingest_job.slot = take_q;
  assign jobq_ingest_job.desc = slot_desc_q[take_q];
  assign jobq_ingest_tag_waiting = |(slot_valid_q & ~slot_taken_q & ~slot_abort_q & lookup_match);
  assign jobq_abort = slot_abort_q;

  // ===========================================================================
  // Tag fences
  // ===========================================================================

  // An abort fences its job in the slot, and the fence moves into the table
  // when the job completes. Only four tag decoders are needed although an
  // abort of all jobs can fence sixteen tags at once. A clear in the
  // completion cycle cancels the move, because that fence was set earlier.
  logic [NumTags-1:0] fence_table_q;
  logic [NumTags-1:0] fence_set;
  logic [NumTags-1:0] fence_clear;
  logic               fence_migrate;

  assign fence_migrate = cpl_push & slot_fence_q[head_q] & ~fence_clear_match[head_q];

  // A set and a clear of one tag in the same cycle leave it fenced, because
  // the stale frame of the newly fenced job may still be in the channel
  always_comb begin
    fence_set   = '0;
    fence_clear = '0;
    if (ingest_jobq_fence_set_valid) begin
      fence_set[ingest_jobq_fence_set_tag] = 1'b1;
    end
    if (fence_migrate) begin
      fence_set[slot_desc_q[head_q].tag] = 1'b1;
    end
    if (ingest_jobq_fence_clear_valid) begin
      fence_clear[ingest_jobq_fence_clear_tag] = 1'b1;
    end
    if (jobq_queue_release_valid) begin
      fence_clear[jobq_queue_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_table_q <= '0;
    end else begin
      fence_table_q <= fence_set | (fence_table_q & ~fence_clear);
    end
  end

  // Fences are read as they stood at the start of the cycle
  assign queue_jobq_tag_fenced = fence_table_q[jobq_queue_tag] |
      |(slot_valid_q & slot_fence_q & request_match);
  assign jobq_ingest_tag_fenced = fence_table_q[ingest_jobq_lookup_tag] |
      |(slot_valid_q & slot_fence_q & lookup_match);

  // ===========================================================================
  // Completion FIFO
  // ===========================================================================

  nyl_cpl_t               cpl_fifo_q  [CplDepth];
  logic     [CplPtrW-1:0] cpl_read_q;
  logic     [CplPtrW-1:0] cpl_write_q;
  logic     [  CplPtrW:0] cpl_count_q;
  logic     [  CplPtrW:0] cpl_count_d;
  logic                   cpl_ready_q;

  always_comb begin
    cpl_count_d = cpl_count_q;
    if (cpl_push && !jobq_queue_pop_valid) begin
      cpl_count_d = cpl_count_q + 1'b1;
    end else if (!cpl_push && jobq_queue_pop_valid) begin
      cpl_count_d = cpl_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_read_q  <= '0;
      cpl_write_q <= '0;
      cpl_count_q <= '0;
      cpl_ready_q <= 1'b0;
    end else begin
      if (jobq_queue_pop_valid) begin
        cpl_read_q <= cpl_read_q + 1'b1;
      end
      if (cpl_push) begin
        cpl_write_q <= cpl_write_q + 1'b1;
      end
      cpl_count_q <= cpl_count_d;
      cpl_ready_q <= cpl_count_d != (CplPtrW + 1)'(CplDepth);
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_push) begin
      cpl_fifo_q[cpl_write_q] <= out_jobq_cpl;
    end
  end

  assign jobq_out_cpl_ready          = cpl_ready_q;
  assign queue_jobq_cpl_push         = cpl_push;
  assign queue_jobq_cpl_count        = cpl_count_q;
  assign queue_jobq_cpl_pending_next = cpl_count_d != '0;
  assign queue_jobq_cpl_head         = cpl_fifo_q[cpl_read_q];

endmodule
