// =============================================================================
// nyl_trk_tb_cover.sv
// Test plan cover points of the tracking engine testbench
// =============================================================================

module nyl_trk_tb_cover
  import nyl_trk_pkg::*;
(
    input logic clk
);

  // ===========================================================================
  // Observed signals
  // ===========================================================================

  // Ports of nyl_trk_top and the unit interfaces of the microarchitecture
  // specification, section 3, reached by name from the top
  logic                 in_reset;
  logic                 tvalid;
  logic                 tready;
  logic                 tlast;
  logic [TrkTagW-1:0]   tid;
  logic                 lkp_valid;
  logic                 lkp_ready;
  logic [TrkCtxW-1:0]   lkp_ctx;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic                 pready;
  logic [TrkApbAddrW-1:0] paddr;

  logic                 offer_valid;
  nyl_trk_offer_t       offer;
  logic                 offer_take;
  logic                 unknown;
  logic                 abort;
  logic                 page_valid;
  logic                 page_ready;
  nyl_trk_page_t        page;
  logic                 cpl_room;
  logic                 cpl_valid;
  nyl_trk_cpl_t         cpl;
  logic                 hold;
  logic [TrkCtxW-1:0]   hold_ctx;
  logic                 cmd_valid;
  nyl_trk_ctx_cmd_t     cmd;
  logic                 table_rd_en;
  logic                 table_wr_en;
  logic [TrkCtxW-1:0]   table_rd_addr;
  logic [TrkCtxW-1:0]   table_wr_addr;

  assign in_reset = nyl_trk_tb.in_reset;
  assign tvalid = nyl_trk_tb.u_dut.s_axis_tvalid;
  assign tready = nyl_trk_tb.u_dut.s_axis_tready;
  assign tlast = nyl_trk_tb.u_dut.s_axis_tlast;
  assign tid = nyl_trk_tb.u_dut.s_axis_tid;
  assign lkp_valid = nyl_trk_tb.u_dut.lkp_valid;
  assign lkp_ready = nyl_trk_tb.u_dut.lkp_ready;
  assign lkp_ctx = nyl_trk_tb.u_dut.lkp_ctx;
  assign psel = nyl_trk_tb.u_dut.psel;
  assign penable = nyl_trk_tb.u_dut.penable;
  assign pwrite = nyl_trk_tb.u_dut.pwrite;
  assign pready = nyl_trk_tb.u_dut.pready;
  assign paddr = nyl_trk_tb.u_dut.paddr;

  assign offer_valid = nyl_trk_tb.u_dut.regs_hist_offer_valid;
  assign offer = nyl_trk_tb.u_dut.regs_hist_offer;
  assign offer_take = nyl_trk_tb.u_dut.hist_regs_offer_take;
  assign unknown = nyl_trk_tb.u_dut.hist_regs_unknown;
  assign abort = nyl_trk_tb.u_dut.regs_units_abort;
  assign page_valid = nyl_trk_tb.u_dut.hist_est_page_valid;
  assign page_ready = nyl_trk_tb.u_dut.est_hist_page_ready;
  assign page = nyl_trk_tb.u_dut.hist_est_page;
  assign cpl_room = nyl_trk_tb.u_dut.regs_est_cpl_room;
  assign cpl_valid = nyl_trk_tb.u_dut.est_regs_cpl_valid;
  assign cpl = nyl_trk_tb.u_dut.est_regs_cpl;
  assign hold = nyl_trk_tb.u_dut.est_ctx_hold;
  assign hold_ctx = nyl_trk_tb.u_dut.est_ctx_hold_ctx;
  assign cmd_valid = nyl_trk_tb.u_dut.regs_ctx_cmd_valid;
  assign cmd = nyl_trk_tb.u_dut.regs_ctx_cmd;
  assign table_rd_en = nyl_trk_tb.u_dut.u_ctx.u_table.rd_en;
  assign table_wr_en = nyl_trk_tb.u_dut.u_ctx.u_table.wr_en;
  assign table_rd_addr = nyl_trk_tb.u_dut.u_ctx.u_table.rd_addr;
  assign table_wr_addr = nyl_trk_tb.u_dut.u_ctx.u_table.wr_addr;

  // ===========================================================================
  // Frame lengths at the input
  // ===========================================================================

  // Length of the offered job's frame, taken at its first beat
  logic        in_frame_q;
  logic        own_frame_q;
  int unsigned beats_q;
  int unsigned length_q;
  logic        short_frame;
  logic        long_frame;

  always_comb begin
    short_frame = 1'b0;
    long_frame  = 1'b0;
    if (tvalid && tready && in_frame_q && own_frame_q) begin
      short_frame = tlast && beats_q + 1 < length_q;
      long_frame  = !tlast && beats_q + 1 == length_q;
    end
  end

  always @(posedge clk) begin
    if (in_reset || abort) begin
      in_frame_q <= 1'b0;
      own_frame_q <= 1'b0;
      beats_q <= 0;
    end else if (tvalid && tready) begin
      if (!in_frame_q) begin
        own_frame_q <= offer_valid && tid == offer.job.tag;
        length_q <= int'(offer.job.cols) * (1 + int'(offer.job.planes));
        beats_q <= 1;
        in_frame_q <= !tlast;
      end else begin
        beats_q <= beats_q + 1;
        in_frame_q <= !tlast;
      end
    end
  end

  logic abort_one_beat;

  assign abort_one_beat = abort && tvalid && tready && tlast && !in_frame_q && offer_valid &&
      tid == offer.job.tag;

  // A lookup or table read of the context written in the same cycle
  logic forwarded_read;
  logic pop_access;

  // First access cycle, the one with pready low
  assign pop_access = psel && penable && !pready && pwrite && paddr == TrkRegCplPop;

  assign forwarded_read = table_wr_en && (table_rd_en && table_rd_addr == table_wr_addr ||
                                          lkp_valid && lkp_ready && lkp_ctx == table_wr_addr);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // One property per value, because the simulator merges the instances of a
  // cover in a generate loop into one coverage point
  status_updated_c :
  cover property (@(posedge clk) disable iff (in_reset) cpl_valid && cpl.status == TrkUpdated);

  status_clean_c :
  cover property (@(posedge clk) disable iff (in_reset) cpl_valid && cpl.status == TrkClean);

  status_one_sided_c :
  cover property (@(posedge clk) disable iff (in_reset) cpl_valid && cpl.status == TrkOneSided);

  status_no_update_c :
  cover property (@(posedge clk) disable iff (in_reset) cpl_valid && cpl.status == TrkNoUpdate);

  status_no_context_c :
  cover property (@(posedge clk) disable iff (in_reset) cpl_valid && cpl.status == TrkNoContext);

  status_input_error_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  cpl_valid && cpl.status == TrkInputError);

  status_parity_error_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  cpl_valid && cpl.status == TrkParityError);

  status_aborted_c :
  cover property (@(posedge clk) disable iff (in_reset) cpl_valid && cpl.status == TrkAborted);

  planes_1_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  page_valid && page_ready && page.job.planes == 2'd1);

  planes_2_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  page_valid && page_ready && page.job.planes == 2'd2);

  planes_3_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  page_valid && page_ready && page.job.planes == 2'd3);

  // Abort at each phase of a job
  abort_queued_c :
  cover property (@(posedge clk) disable iff (in_reset) abort && offer_valid && !offer_take);

  abort_counting_c :
  cover property (@(posedge clk) disable iff (in_reset) abort && in_frame_q);

  abort_waiting_c :
  cover property (@(posedge clk) disable iff (in_reset) abort && page_valid && !page_ready);

  abort_estimating_c :
  cover property (@(posedge clk) disable iff (in_reset) abort && hold);

  held_write_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  cmd_valid && cmd.write && hold && hold_ctx == cmd.ctx);

  forwarded_read_c :
  cover property (@(posedge clk) disable iff (in_reset) forwarded_read);

  lookup_stall_c :
  cover property (@(posedge clk) disable iff (in_reset) lkp_valid && !lkp_ready);

  completion_full_c :
  cover property (@(posedge clk) disable iff (in_reset) !cpl_room && page_valid);

  // Setup right after the last cycle of a transfer
  apb_back_to_back_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  psel && penable && pready ##1 psel && !penable);

  // Pop whose checks fall in the cycle of a push
  pop_push_c :
  cover property (@(posedge clk) disable iff (in_reset) pop_access && cpl_valid);

  wrong_tag_c :
  cover property (@(posedge clk) disable iff (in_reset) unknown);

  short_frame_c :
  cover property (@(posedge clk) disable iff (in_reset) short_frame);

  long_frame_c :
  cover property (@(posedge clk) disable iff (in_reset) long_frame);

  // One-beat frame of the offered job, taken in the abort cycle
  abort_one_beat_c :
  cover property (@(posedge clk) disable iff (in_reset) abort_one_beat);

  // ===========================================================================
  // Hit counts
  // ===========================================================================

  // The simulator gives no coverage at run time, so each point is also counted
  // and printed at the end of the run
  localparam int Points = 19;
  localparam string PointNames[Points] = '{
      "status_updated", "status_clean", "status_one_sided", "status_no_update",
      "status_no_context", "status_input_error", "status_parity_error", "status_aborted",
      "planes_1", "planes_2", "planes_3",
      "abort_queued", "abort_counting", "abort_waiting", "abort_estimating",
      "held_write", "forwarded_read", "lookup_stall", "completion_full"
  };
  int hits[Points];
  int pop_push_hits;
  int back_to_back_hits;
  logic apb_done_q;
  int wrong_tag_hits;
  int short_frame_hits;
  int long_frame_hits;
  int abort_one_beat_hits;

  always @(posedge clk) begin
    apb_done_q <= !in_reset && psel && penable && pready;
    if (!in_reset) begin
      if (cpl_valid) hits[int'(cpl.status)]++;
      if (page_valid && page_ready && page.job.planes != 0) hits[7+int'(page.job.planes)]++;
      if (abort && offer_valid && !offer_take) hits[11]++;
      if (abort && in_frame_q) hits[12]++;
      if (abort && page_valid && !page_ready) hits[13]++;
      if (abort && hold) hits[14]++;
      if (cmd_valid && cmd.write && hold && hold_ctx == cmd.ctx) hits[15]++;
      if (forwarded_read) hits[16]++;
      if (lkp_valid && !lkp_ready) hits[17]++;
      if (!cpl_room && page_valid) hits[18]++;
      if (pop_access && cpl_valid) pop_push_hits++;
      if (apb_done_q && psel && !penable) back_to_back_hits++;
      if (unknown) wrong_tag_hits++;
      if (short_frame) short_frame_hits++;
      if (long_frame) long_frame_hits++;
      if (abort_one_beat) abort_one_beat_hits++;
    end
  end

  final begin
    string text;
    text = "COVER";
    for (int point = 0; point < Points; point++)
    text = {text, $sformatf(" %s=%0d", PointNames[point], hits[point])};
    text = {text, $sformatf(" apb_back_to_back=%0d pop_push=%0d wrong_tag=%0d", back_to_back_hits,
                            pop_push_hits, wrong_tag_hits)};
    text = {text, $sformatf(" short_frame=%0d long_frame=%0d", short_frame_hits,
                            long_frame_hits)};
    text = {text, $sformatf(" abort_one_beat=%0d", abort_one_beat_hits)};
    $display("%s", text);
  end

endmodule
