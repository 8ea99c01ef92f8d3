// =============================================================================
// nyl_jobq_formal.sv
// Proof harness for job and record order
// =============================================================================

module nyl_jobq_formal
  import nyl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [  ApbAddrW-1:0] paddr,
    input logic [  ApbDataW-1:0] pwdata,
    input logic [ApbDataW/8-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  ingest_jobq_job_ready,
    input logic [      TagW-1:0] ingest_jobq_lookup_tag,
    input logic                  ingest_jobq_fence_set_valid,
    input logic [      TagW-1:0] ingest_jobq_fence_set_tag,
    input logic                  ingest_jobq_fence_clear_valid,
    input logic [      TagW-1:0] ingest_jobq_fence_clear_tag,
    input logic                  ingest_jobq_unknown_frame,
    input logic                  out_jobq_cpl_valid,
    input nyl_cpl_t              out_jobq_cpl,
    input logic [     SlotW-1:0] out_jobq_cpl_slot,
    input logic                  out_jobq_cpl_late_abort,
    input nyl_perf_t             core_jobq_perf,
    input logic                  ct_jobq_clear_busy,
    input logic [      TagW-1:0] tag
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

  logic [TagW-1:0] tag_q;

  always_ff @(posedge clk) begin
    tag_q <= tag;
  end

  always_comb begin
    if (!first_q) assume (tag == tag_q);
  end

  // ===========================================================================
  // Unit with free inputs
  // ===========================================================================

  /* verilator lint_off PINCONNECTEMPTY */
  nyl_jobq u_jobq (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .psel                         (psel),
      .penable                      (penable),
      .pwrite                       (pwrite),
      .paddr                        (paddr),
      .pwdata                       (pwdata),
      .pstrb                        (pstrb),
      .pprot                        (pprot),
      .prdata                       (),
      .pready                       (),
      .pslverr                      (),
      .irq                          (),
      .jobq_ingest_job_valid        (),
      .jobq_ingest_job              (),
      .ingest_jobq_job_ready        (ingest_jobq_job_ready),
      .ingest_jobq_lookup_tag       (ingest_jobq_lookup_tag),
      .jobq_ingest_tag_waiting      (),
      .jobq_ingest_tag_fenced       (),
      .ingest_jobq_fence_set_valid  (ingest_jobq_fence_set_valid),
      .ingest_jobq_fence_set_tag    (ingest_jobq_fence_set_tag),
      .ingest_jobq_fence_clear_valid(ingest_jobq_fence_clear_valid),
      .ingest_jobq_fence_clear_tag  (ingest_jobq_fence_clear_tag),
      .ingest_jobq_unknown_frame    (ingest_jobq_unknown_frame),
      .jobq_abort                   (),
      .jobq_code_hdr                (),
      .jobq_ct_wr_valid             (),
      .jobq_ct_wr_addr              (),
      .jobq_ct_wr_data              (),
      .ct_jobq_clear_busy           (ct_jobq_clear_busy),
      .out_jobq_cpl_valid           (out_jobq_cpl_valid),
      .out_jobq_cpl                 (out_jobq_cpl),
      .out_jobq_cpl_slot            (out_jobq_cpl_slot),
      .out_jobq_cpl_late_abort      (out_jobq_cpl_late_abort),
      .jobq_out_cpl_ready           (),
      .core_jobq_perf               (core_jobq_perf)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Properties
  // ===========================================================================

  nyl_jobq_props u_props (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tag                  (tag),
      .pwdata               (pwdata),
      .submit_ok            (u_jobq.submit_ok),
      .pop_ok               (u_jobq.pop_ok),
      .jobq_ingest_job_valid(u_jobq.jobq_ingest_job_valid),
      .jobq_ingest_job      (u_jobq.jobq_ingest_job),
      .ingest_jobq_job_ready(ingest_jobq_job_ready),
      .out_jobq_cpl_valid   (out_jobq_cpl_valid),
      .out_jobq_cpl         (out_jobq_cpl),
      .out_jobq_cpl_slot    (out_jobq_cpl_slot),
      .jobq_out_cpl_ready   (u_jobq.jobq_out_cpl_ready),
      .cpl_head             (u_jobq.cpl_head),
      .slot_valid_q         (u_jobq.u_queue.slot_valid_q),
      .slot_taken_q         (u_jobq.u_queue.slot_taken_q),
      .slot_desc_q          (u_jobq.u_queue.slot_desc_q),
      .head_q               (u_jobq.u_queue.head_q),
      .take_q               (u_jobq.u_queue.take_q),
      .tail_q               (u_jobq.u_queue.tail_q),
      .job_count_q          (u_jobq.u_queue.job_count_q),
      .cpl_fifo_q           (u_jobq.u_queue.cpl_fifo_q),
      .cpl_read_q           (u_jobq.u_queue.cpl_read_q),
      .cpl_write_q          (u_jobq.u_queue.cpl_write_q),
      .cpl_count_q          (u_jobq.u_queue.cpl_count_q),
      .cpl_ready_q          (u_jobq.u_queue.cpl_ready_q)
  );

endmodule

// =============================================================================
// Tracked job properties
// =============================================================================

module nyl_jobq_props
  import nyl_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic          [            TagW-1:0] tag,
    input logic          [        ApbDataW-1:0] pwdata,
    input logic                                 submit_ok,
    input logic                                 pop_ok,
    input logic                                 jobq_ingest_job_valid,
    input nyl_job_t                             jobq_ingest_job,
    input logic                                 ingest_jobq_job_ready,
    input logic                                 out_jobq_cpl_valid,
    input nyl_cpl_t                             out_jobq_cpl,
    input logic          [           SlotW-1:0] out_jobq_cpl_slot,
    input logic                                 jobq_out_cpl_ready,
    input nyl_cpl_t                             cpl_head,
    input logic          [      QueueDepth-1:0] slot_valid_q,
    input logic          [      QueueDepth-1:0] slot_taken_q,
    input nyl_job_desc_t                        slot_desc_q          [QueueDepth],
    input logic          [           SlotW-1:0] head_q,
    input logic          [           SlotW-1:0] take_q,
    input logic          [           SlotW-1:0] tail_q,
    input logic          [             SlotW:0] job_count_q,
    input nyl_cpl_t                             cpl_fifo_q           [  CplDepth],
    input logic          [$clog2(CplDepth)-1:0] cpl_read_q,
    input logic          [$clog2(CplDepth)-1:0] cpl_write_q,
    input logic          [  $clog2(CplDepth):0] cpl_count_q,
    input logic                                 cpl_ready_q
);

  localparam int unsigned CplPtrW = $clog2(CplDepth);
  localparam logic [SlotW:0] FullCount = (SlotW + 1)'(QueueDepth);
  localparam logic [CplPtrW:0] CplFull = (CplPtrW + 1)'(CplDepth);

  logic cpl_push;
  logic job_take;

  assign cpl_push = out_jobq_cpl_valid & jobq_out_cpl_ready;
  assign job_take = jobq_ingest_job_valid & ingest_jobq_job_ready;

  // ===========================================================================
  // nyl_out contract
  // ===========================================================================

  // nyl_out completes the jobs it received, in the order nyl_ingest took
  // them, so its offer names the head slot once that job has been taken
  always_comb begin
    if (rst_n && out_jobq_cpl_valid) begin
      assume (slot_valid_q[head_q] && slot_taken_q[head_q] && out_jobq_cpl_slot == head_q &&
              out_jobq_cpl.tag == slot_desc_q[head_q].tag);
    end
  end

  // ===========================================================================
  // Interface counts
  // ===========================================================================

  logic [SlotW:0]   outstanding_q;
  logic [SlotW:0]   untaken_q;
  logic [CplPtrW:0] records_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      untaken_q     <= '0;
      records_q     <= '0;
    end else begin
      outstanding_q <= outstanding_q + (SlotW + 1)'(submit_ok) - (SlotW + 1)'(cpl_push);
      untaken_q     <= untaken_q + (SlotW + 1)'(submit_ok) - (SlotW + 1)'(job_take);
      records_q     <= records_q + (CplPtrW + 1)'(cpl_push) - (CplPtrW + 1)'(pop_ok);
    end
  end

  // ===========================================================================
  // Tracked job
  // ===========================================================================

  logic             accept;
  logic             handed;
  logic             complete;
  logic             job_live_q;
  logic             job_taken_q;
  logic [SlotW:0]   job_ahead_q;
  logic [SlotW:0]   take_ahead_q;
  logic             record_live_q;
  logic [CplPtrW:0] record_ahead_q;

  assign accept   = submit_ok && pwdata[TagW-1:0] == tag;
  assign handed   = job_take && jobq_ingest_job.desc.tag == tag;
  assign complete = cpl_push && out_jobq_cpl.tag == tag;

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
        job_ahead_q  <= outstanding_q - (SlotW + 1)'(cpl_push);
        take_ahead_q <= untaken_q - (SlotW + 1)'(job_take);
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
        record_ahead_q <= records_q - (CplPtrW + 1)'(pop_ok);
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
  // Order and uniqueness
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      // Completions leave in submission order
      p_complete_in_order :
      assert (!(cpl_push && job_live_q) || (out_jobq_cpl.tag == tag) == (job_ahead_q == '0));

      // No completion without an outstanding job
      p_complete_once :
      assert (!complete || job_live_q);

      // Jobs go to nyl_ingest in submission order, each once
      p_take_in_order :
      assert (!(job_take && job_live_q && !job_taken_q) ||
              (jobq_ingest_job.desc.tag == tag) == (take_ahead_q == '0));

      p_take_once :
      assert (!handed || (job_live_q && !job_taken_q));

      // A waiting job keeps the job port offered, so it is never stranded
      p_take_offered :
      assert (!(job_live_q && !job_taken_q) || jobq_ingest_job_valid);

      // The record reaches CPL_HEAD0 after the records ahead of it are popped
      p_record_at_head :
      assert (!(record_live_q && record_ahead_q == '0) ||
              (cpl_count_q != '0 && cpl_head.tag == tag));
    end
  end

  // Reachability of the tracked life cycle, checked by the cover run
  always_comb begin
    if (rst_n) begin
      c_complete_behind : cover (complete && job_ahead_q == '0 && outstanding_q > 5'd1);
      c_record_popped : cover (record_live_q && record_ahead_q == '0 && pop_ok);
    end
  end

  // ===========================================================================
  // Induction invariants
  // ===========================================================================

  logic [SlotW:0] taken_count;
  logic [SlotW-1:0] job_slot;
  logic [CplPtrW-1:0] record_slot;

  assign taken_count = outstanding_q - untaken_q;
  assign job_slot    = head_q + SlotW'(job_ahead_q);
  assign record_slot = cpl_read_q + CplPtrW'(record_ahead_q);

  always_comb begin
    if (rst_n) begin
      h_counts :
      assert (job_count_q == outstanding_q && outstanding_q <= FullCount &&
              untaken_q <= outstanding_q && tail_q == head_q + SlotW'(job_count_q) &&
              take_q == head_q + SlotW'(taken_count));

      h_cpl_counts :
      assert (cpl_count_q == records_q && records_q <= CplFull &&
              cpl_write_q == cpl_read_q + CplPtrW'(cpl_count_q) &&
              (!cpl_ready_q || cpl_count_q != CplFull));

      h_job_slot :
      assert (!job_live_q || (job_ahead_q < outstanding_q && slot_desc_q[job_slot].tag == tag));

      h_job_taken :
      assert (job_live_q ? (job_taken_q ? job_ahead_q < taken_count :
                                          take_ahead_q <= job_ahead_q &&
                                          taken_count + take_ahead_q == job_ahead_q) :
                           !job_taken_q);

      h_record_slot :
      assert (!record_live_q ||
              (record_ahead_q < records_q && cpl_fifo_q[record_slot].tag == tag));
    end
  end

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_slot
    logic [SlotW:0] offset;

    assign offset = (SlotW + 1)'(SlotW'(slot - head_q));

    always_comb begin
      if (rst_n) begin
        h_valid :
        assert (slot_valid_q[slot] == (offset < job_count_q));

        h_taken :
        assert (slot_taken_q[slot] == (offset < taken_count));

        h_tag_unique :
        assert (!(slot_valid_q[slot] && slot_desc_q[slot].tag == tag) ||
                (job_live_q && SlotW'(slot) == job_slot));
      end
    end
  end

endmodule
