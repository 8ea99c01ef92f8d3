// =============================================================================
// nyl_jobq_checker.sv
// Assertions for the job queue and register file
// =============================================================================

module nyl_jobq_checker
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes = 256
) (
    input logic                                 clk,
    input logic                                 rst_n,
    // APB4
    input logic                                 psel,
    input logic                                 penable,
    input logic                                 pwrite,
    input logic          [        ApbAddrW-1:0] paddr,
    input logic          [        ApbDataW-1:0] pwdata,
    input logic          [      ApbDataW/8-1:0] pstrb,
    input logic                                 pready,
    input logic                                 pslverr,
    input logic                                 irq,
    // Unit ports
    input logic                                 jobq_ingest_job_valid,
    input nyl_job_t                             jobq_ingest_job,
    input logic                                 ingest_jobq_job_ready,
    input logic          [      QueueDepth-1:0] jobq_abort,
    input nyl_code_hdr_t                        jobq_code_hdr          [  NumCodes],
    input logic                                 jobq_ct_wr_valid,
    input nyl_ct_addr_t                         jobq_ct_wr_addr,
    input logic                                 ct_jobq_clear_busy,
    input logic                                 out_jobq_cpl_valid,
    input nyl_cpl_t                             out_jobq_cpl,
    input logic          [           SlotW-1:0] out_jobq_cpl_slot,
    input logic                                 out_jobq_cpl_late_abort,
    input logic                                 jobq_out_cpl_ready,
    // Register file state
    input logic                                 apb_ready_q,
    input logic                                 apb_first,
    input logic                                 apb_error,
    input logic                                 submit_ok,
    input logic                                 ct_data_ok,
    input logic                                 pop_ok,
    input logic                                 write_abort,
    input logic                                 write_err_status,
    input logic          [        NumCodes-1:0] code_busy,
    input logic          [          NumErr-1:0] err_q,
    input logic          [          NumIrq-1:0] irq_enable_q,
    // Queue state
    input logic          [      QueueDepth-1:0] slot_valid_q,
    input logic          [      QueueDepth-1:0] slot_taken_q,
    input logic          [      QueueDepth-1:0] slot_abort_q,
    input logic          [      QueueDepth-1:0] slot_fence_q,
    input nyl_job_desc_t                        slot_desc_q            [QueueDepth],
    input logic          [           SlotW-1:0] head_q,
    input logic          [           SlotW-1:0] take_q,
    input logic          [           SlotW-1:0] tail_q,
    input logic          [             SlotW:0] job_count_q,
    input logic          [$clog2(CplDepth)-1:0] cpl_read_q,
    input logic          [$clog2(CplDepth)-1:0] cpl_write_q,
    input logic          [  $clog2(CplDepth):0] cpl_count_q
);

  localparam int unsigned CplPtrW = $clog2(CplDepth);

  logic                                  apb_setup;
  logic                                  apb_waiting;
  logic                                  apb_access;
  logic [ApbAddrW+ApbDataW+ApbDataW/8:0] apb_request;
  logic                                  job_stalled;
  logic                                  cpl_stalled;
  logic                                  apb_first_write;
  logic                                  cpl_push;
  logic [    $bits(nyl_cpl_t)+SlotW-1:0] cpl_offer;
  logic [                       SlotW:0] taken_count;

  assign apb_setup   = psel & ~penable;
  assign apb_waiting = psel & penable & ~pready;
  assign apb_access  = psel & penable & pready;
  assign apb_request = {paddr, pwrite, pwdata, pstrb};
  assign job_stalled = jobq_ingest_job_valid & ~ingest_jobq_job_ready;
  assign cpl_stalled = out_jobq_cpl_valid & ~jobq_out_cpl_ready;
  assign apb_first_write = apb_first & pwrite;
  assign cpl_offer   = {out_jobq_cpl, out_jobq_cpl_slot};
  assign cpl_push    = out_jobq_cpl_valid & jobq_out_cpl_ready;
  assign taken_count = (SlotW + 1)'($countones(slot_taken_q));

  // ===========================================================================
  // Reset values
  // ===========================================================================

  // Checked from the second cycle of reset, because a simulation that starts
  // in reset sees no reset edge and its flops take reset values at a clock
  /* verilator lint_off SYNCASYNCNET */  // reset sampled by this check only
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pready && !irq && !jobq_ingest_job_valid &&
                   !jobq_out_cpl_ready && !jobq_ct_wr_valid && jobq_abort == '0);
  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // APB protocol
  // ===========================================================================

  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> psel && penable);

  a_apb_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> $stable(apb_request));

  a_apb_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n) apb_waiting |=> psel && penable);

  a_apb_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_waiting |=> $stable(apb_request));

  // One wait state: the first access cycle acts, the second completes
  a_apb_first_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_first == (psel && penable && !pready && apb_ready_q));

  a_apb_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_first |=> pready && psel && penable);

  a_apb_ready_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> $past(apb_first));

  a_apb_error_registered :
  assert property (@(posedge clk) disable iff (!rst_n) apb_first |=> pslverr == $past(apb_error));

  a_apb_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> apb_access);

  a_apb_error_only_acting :
  assert property (@(posedge clk) disable iff (!rst_n) apb_error |-> apb_first);

  a_submit_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) submit_ok |-> apb_first_write);

  a_pop_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ok |-> apb_first_write);

  // ===========================================================================
  // Job queue shape
  // ===========================================================================

  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_count_q <= (SlotW + 1)'(QueueDepth) &&
                   job_count_q == (SlotW + 1)'($countones(
      slot_valid_q
  )));

  a_tail_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_q == SlotW'(head_q + job_count_q));

  a_take_after_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take_q == SlotW'(head_q + taken_count) && taken_count <= job_count_q);

  a_flags_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (slot_taken_q & ~slot_valid_q) == '0 && (slot_abort_q & ~slot_valid_q) == '0 &&
                   (slot_fence_q & ~slot_abort_q) == '0 && jobq_abort == slot_abort_q);

  a_job_valid_untaken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   jobq_ingest_job_valid == (taken_count < job_count_q));

  a_no_abort_without_write :
  assert property (@(posedge clk) disable iff (!rst_n) !write_abort |=> (slot_abort_q & ~$past(
      slot_abort_q
  )) == '0);

  a_submit_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   submit_ok && !cpl_push |-> job_count_q < (SlotW + 1)'(QueueDepth));

  a_new_slot_clean :
  assert property (@(posedge clk) disable iff (!rst_n) submit_ok |=> slot_valid_q[$past(
      tail_q
  )] && !slot_taken_q[$past(
      tail_q
  )] && !slot_abort_q[$past(
      tail_q
  )] && !slot_fence_q[$past(
      tail_q
  )]);

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_slot
    logic [SlotW-1:0] offset;
    assign offset = SlotW'(slot - head_q);

    a_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid_q[slot] == ((SlotW + 1)'(offset) < job_count_q));

    a_taken_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_taken_q[slot] == ((SlotW + 1)'(offset) < taken_count));

    a_code_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid_q[slot] |-> jobq_code_hdr[slot_desc_q[slot].code].valid);

    for (genvar other = slot + 1; other < QueueDepth; other++) begin : g_pair
      a_unique_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
                       slot_valid_q[slot] && slot_valid_q[other] |->
                       slot_desc_q[slot].tag != slot_desc_q[other].tag);
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_stalled |=> jobq_ingest_job_valid);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_stalled |=> $stable(jobq_ingest_job));

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_stalled |=> out_jobq_cpl_valid);

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_stalled |=> $stable(cpl_offer));

  // An abort that hits a waiting record is still too late, so the flag may rise
  a_cpl_late_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_stalled && out_jobq_cpl_late_abort |=> out_jobq_cpl_late_abort);

  a_offer_names_head :
  assert property (@(posedge clk) disable iff (!rst_n) out_jobq_cpl_valid |->
                   out_jobq_cpl_slot == head_q && slot_valid_q[head_q] && slot_taken_q[head_q]);

  a_cpl_names_head :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |->
                   out_jobq_cpl_slot == head_q && slot_valid_q[head_q] && slot_taken_q[head_q] &&
                   out_jobq_cpl.tag == slot_desc_q[head_q].tag);

  // ===========================================================================
  // Completion order
  // ===========================================================================

  // Tags in submission order, kept apart from the queue pointers
  logic [TagW-1:0] order_tag_q[QueueDepth];
  logic [SlotW-1:0] order_read_q;
  logic [SlotW-1:0] order_write_q;
  logic [SlotW:0] order_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_read_q  <= '0;
      order_write_q <= '0;
      order_count_q <= '0;
    end else begin
      if (submit_ok) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (cpl_push) begin
        order_read_q <= order_read_q + 1'b1;
      end
      order_count_q <= order_count_q + (SlotW + 1)'(submit_ok) - (SlotW + 1)'(cpl_push);
    end
  end

  always_ff @(posedge clk) begin
    if (submit_ok) begin
      order_tag_q[order_write_q] <= pwdata[TagW-1:0];
    end
  end

  a_cpl_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |->
                   order_count_q != '0 && out_jobq_cpl.tag == order_tag_q[order_read_q]);

  a_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q == job_count_q);

  // ===========================================================================
  // Completion FIFO
  // ===========================================================================

  a_cpl_fifo_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_count_q <= (CplPtrW + 1)'(CplDepth) &&
                   CplPtrW'(cpl_write_q - cpl_read_q) == CplPtrW'(cpl_count_q));

  a_cpl_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   jobq_out_cpl_ready |-> cpl_count_q != (CplPtrW + 1)'(CplDepth));

  a_cpl_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_ok |-> cpl_count_q != '0);

  a_cpl_ready_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_count_q != (CplPtrW + 1)'(CplDepth) && !jobq_out_cpl_ready |=>
                   jobq_out_cpl_ready || cpl_count_q == (CplPtrW + 1)'(CplDepth));

  // ===========================================================================
  // Code slots
  // ===========================================================================

  // The previous header is kept in a flop, because Verilator 5.052 gives
  // $past of a signal declared in a generate loop another iteration's history
  for (genvar code = 0; code < NumCodes; code++) begin : g_code
    nyl_code_hdr_t header;
    nyl_code_hdr_t header_q;
    logic          busy_q;

    assign header = jobq_code_hdr[code];

    always_ff @(posedge clk) begin
      header_q <= header;
      busy_q   <= code_busy[code];
    end

    a_busy_header_stable :
    assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> header == header_q);

    // A valid code leaves at least one payload bit ahead of the CRC
    a_valid_header_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) header.valid |->
                     header.rows >= RowW'(MinRows) && header.rows <= RowW'(MaxRows) &&
                     header.cols > ColW'(header.rows) && header.cols <= ColW'(MaxCols) &&
                     (int'(header.cols) - int'(header.rows)) * Lanes > int'(CrcW));

    for (genvar row = 0; row < MaxRows; row++) begin : g_row
      a_valid_degree_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
                       header.valid && RowW'(row) < header.rows |->
                       header.degree[row] >= DegW'(MinDeg) && header.degree[row] <= DegW'(MaxDeg));
    end
  end

  a_ct_write_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_ct_wr_valid |->
                   !jobq_code_hdr[jobq_ct_wr_addr.code].valid &&
                   jobq_ct_wr_addr.entry < EdgeW'(MaxEdges));

  // Nothing reaches the code table or the queue while the table clears
  a_no_submit_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) ct_jobq_clear_busy |-> !submit_ok);

  a_no_ct_write_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) ct_jobq_clear_busy |-> !ct_data_ok);

  a_ct_write_after_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_ct_wr_valid |-> !ct_jobq_clear_busy);

  a_ct_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_ct_wr_valid |-> $past(apb_first_write));

  // ===========================================================================
  // Errors and interrupt
  // ===========================================================================

  for (genvar bit_index = 0; bit_index < NumErr; bit_index++) begin : g_err
    a_err_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
                     err_q[bit_index] && !(write_err_status && pwdata[bit_index]) |=>
                     err_q[bit_index]);
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq == |({|err_q, cpl_count_q != '0} & irq_enable_q));

  // An abort never fails its transfer, also when it finds no job
  a_abort_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) write_abort |-> !apb_error);

  // A late abort is reported with the record it belongs to. Every late-abort
  // push sets LATE_ABORT, also against a clear in its cycle, and only such a
  // push sets it.
  logic late_abort_push_q;
  logic late_abort_set_q;
  logic late_abort_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_abort_push_q  <= 1'b0;
      late_abort_set_q   <= 1'b0;
      late_abort_clear_q <= 1'b0;
    end else begin
      late_abort_push_q  <= cpl_push && out_jobq_cpl_late_abort;
      late_abort_set_q   <= err_q[ErrLateAbort];
      late_abort_clear_q <= write_err_status && pwdata[ErrLateAbort];
    end
  end

  a_late_abort_on_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   err_q[ErrLateAbort] ==
                   (late_abort_push_q || (late_abort_set_q && !late_abort_clear_q)));

  // ===========================================================================
  // Tracked job life cycle
  // ===========================================================================

  // One tag at a time is followed. Following starts at the next job accepted
  // while no tag is followed and ends at the pop of the tag's last record, and
  // every job of the tag submitted in between is followed too, also behind
  // waiting records of the tag. Counts are kept from the unit ports only. The
  // proof in dv/formal tracks any fixed tag instead. The head record is read
  // by an upward name, so this section needs no new ports.
  logic [TagW-1:0] track_tag_q;
  logic [TagW-1:0] track_tag;
  logic [SlotW:0] track_outstanding_q;
  logic [SlotW:0] track_untaken_q;
  logic [CplPtrW:0] track_records_q;
  logic track_active;
  logic track_job_take;
  logic track_accept;
  logic track_handed;
  logic track_complete;
  logic track_job_live_q;
  logic track_job_taken_q;
  logic [SlotW:0] track_job_ahead_q;
  logic [SlotW:0] track_take_ahead_q;
  logic [CplDepth-1:0] track_record_q;
  logic [CplDepth-1:0] track_record_kept;
  logic [CplDepth-1:0] track_record_d;
  logic [CplPtrW-1:0] track_record_ahead;
  logic [TagW-1:0] track_head_tag;

  assign track_job_take = jobq_ingest_job_valid & ingest_jobq_job_ready;
  assign track_active = track_job_live_q || track_record_q != '0;
  assign track_tag = track_active ? track_tag_q : pwdata[TagW-1:0];
  assign track_accept = submit_ok && pwdata[TagW-1:0] == track_tag;
  assign track_handed = track_active && track_job_take && jobq_ingest_job.desc.tag == track_tag_q;
  assign track_complete = track_active && cpl_push && out_jobq_cpl.tag == track_tag_q;
  assign track_head_tag = nyl_jobq.cpl_head.tag;

  // Interface counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_tag_q         <= '0;
      track_outstanding_q <= '0;
      track_untaken_q     <= '0;
      track_records_q     <= '0;
    end else begin
      track_tag_q         <= track_tag;
      track_outstanding_q <= track_outstanding_q + (SlotW + 1)'(submit_ok) -
          (SlotW + 1)'(cpl_push);
      track_untaken_q     <= track_untaken_q + (SlotW + 1)'(submit_ok) -
          (SlotW + 1)'(track_job_take);
      track_records_q     <= track_records_q + (CplPtrW + 1)'(cpl_push) -
          (CplPtrW + 1)'(pop_ok);
    end
  end

  // Job in the slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_job_live_q   <= 1'b0;
      track_job_taken_q  <= 1'b0;
      track_job_ahead_q  <= '0;
      track_take_ahead_q <= '0;
    end else if (track_accept) begin
      track_job_live_q   <= 1'b1;
      track_job_taken_q  <= 1'b0;
      track_job_ahead_q  <= track_outstanding_q - (SlotW + 1)'(cpl_push);
      track_take_ahead_q <= track_untaken_q - (SlotW + 1)'(track_job_take);
    end else begin
      if (track_complete) begin
        track_job_live_q <= 1'b0;
      end else if (cpl_push && track_job_ahead_q != '0) begin
        track_job_ahead_q <= track_job_ahead_q - 1'b1;
      end
      if (track_complete) begin
        track_job_taken_q <= 1'b0;
      end else if (track_handed) begin
        track_job_taken_q <= 1'b1;
      end else if (track_job_take && track_take_ahead_q != '0) begin
        track_take_ahead_q <= track_take_ahead_q - 1'b1;
      end
    end
  end

  // Records of the tag in the completion FIFO, bit n set for a record with n
  // records ahead of it
  assign track_record_kept  = pop_ok ? track_record_q >> 1 : track_record_q;
  assign track_record_ahead = CplPtrW'(track_records_q - (CplPtrW + 1)'(pop_ok));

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
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push && track_job_live_q |->
                   (out_jobq_cpl.tag == track_tag_q) == (track_job_ahead_q == '0));

  a_track_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n) track_complete |-> track_job_live_q);

  a_track_take_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_job_take && track_job_live_q && !track_job_taken_q |->
                   (jobq_ingest_job.desc.tag == track_tag_q) == (track_take_ahead_q == '0));

  a_track_take_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_handed |-> track_job_live_q && !track_job_taken_q);

  a_track_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_job_live_q && !track_job_taken_q |-> jobq_ingest_job_valid);

  a_track_record_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_record_q[0] |-> cpl_count_q != '0 && track_head_tag == track_tag_q);

  // Queue counts against the counts kept from the ports
  a_track_jobs_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_count_q == track_outstanding_q &&
                   job_count_q - taken_count == track_untaken_q);

  a_track_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_count_q == track_records_q);

  c_record_behind_same_tag :
  cover property (@(posedge clk) disable iff (!rst_n) track_complete && track_record_kept != '0);

endmodule

bind nyl_jobq nyl_jobq_checker #(
    .Lanes(Lanes)
) u_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .paddr                  (paddr),
    .pwdata                 (pwdata),
    .pstrb                  (pstrb),
    .pready                 (pready),
    .pslverr                (pslverr),
    .irq                    (irq),
    .jobq_ingest_job_valid  (jobq_ingest_job_valid),
    .jobq_ingest_job        (jobq_ingest_job),
    .ingest_jobq_job_ready  (ingest_jobq_job_ready),
    .jobq_abort             (jobq_abort),
    .jobq_code_hdr          (jobq_code_hdr),
    .jobq_ct_wr_valid       (jobq_ct_wr_valid),
    .jobq_ct_wr_addr        (jobq_ct_wr_addr),
    .ct_jobq_clear_busy     (ct_jobq_clear_busy),
    .out_jobq_cpl_valid     (out_jobq_cpl_valid),
    .out_jobq_cpl           (out_jobq_cpl),
    .out_jobq_cpl_slot      (out_jobq_cpl_slot),
    .out_jobq_cpl_late_abort(out_jobq_cpl_late_abort),
    .jobq_out_cpl_ready     (jobq_out_cpl_ready),
    .apb_ready_q            (apb_ready_q),
    .apb_first              (apb_access),
    .apb_error              (apb_error),
    .submit_ok              (submit_ok),
    .ct_data_ok             (ct_data_ok),
    .pop_ok                 (pop_ok),
    .write_abort            (write_abort),
    .write_err_status       (write_err_status),
    .code_busy              (code_busy),
    .err_q                  (err_q),
    .irq_enable_q           (irq_enable_q),
    .slot_valid_q           (u_queue.slot_valid_q),
    .slot_taken_q           (u_queue.slot_taken_q),
    .slot_abort_q           (u_queue.slot_abort_q),
    .slot_fence_q           (u_queue.slot_fence_q),
    .slot_desc_q            (u_queue.slot_desc_q),
    .head_q                 (u_queue.head_q),
    .take_q                 (u_queue.take_q),
    .tail_q                 (u_queue.tail_q),
    .job_count_q            (u_queue.job_count_q),
    .cpl_read_q             (u_queue.cpl_read_q),
    .cpl_write_q            (u_queue.cpl_write_q),
    .cpl_count_q            (u_queue.cpl_count_q)
);
