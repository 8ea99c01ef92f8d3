// =============================================================================
// nyl_trk_tb.sv
// Top-level testbench of nyl_trk_top
// =============================================================================

module nyl_trk_tb;

  timeunit 1ns; timeprecision 1ps;

  import nyl_trk_pkg::*;
  import nyl_trk_model_pkg::*;
  import nyl_trk_tb_pkg::*;

  localparam realtime ClockPeriod = 2.6ns;

  // ===========================================================================
  // Clock, buses and engine
  // ===========================================================================

  logic clk;

  nyl_trk_apb_if apb_if (.clk(clk));
  nyl_trk_axis_if in_if (.clk(clk));
  nyl_trk_lkp_if lkp_if (.clk(clk));
  nyl_trk_ctrl_if ctrl_if (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

`ifndef NYL_NETLIST
  nyl_trk_tb_cover u_cover (.clk(clk));
`endif

  nyl_trk_top u_dut (
      .clk           (clk),
      .rst_n         (ctrl_if.rst_n),
      .psel          (apb_if.psel),
      .penable       (apb_if.penable),
      .pwrite        (apb_if.pwrite),
      .paddr         (apb_if.paddr),
      .pwdata        (apb_if.pwdata),
      .pstrb         (apb_if.pstrb),
      .pprot         (apb_if.pprot),
      .prdata        (apb_if.prdata),
      .pready        (apb_if.pready),
      .pslverr       (apb_if.pslverr),
      .s_axis_tvalid (in_if.tvalid),
      .s_axis_tready (in_if.tready),
      .s_axis_tdata  (in_if.tdata),
      .s_axis_tlast  (in_if.tlast),
      .s_axis_tid    (in_if.tid),
      .lkp_valid     (lkp_if.valid),
      .lkp_ready     (lkp_if.ready),
      .lkp_ctx       (lkp_if.ctx),
      .lkp_rsp_valid (lkp_if.rsp_valid),
      .lkp_rsp_offset(lkp_if.rsp_offset),
      .lkp_rsp_error (lkp_if.rsp_error),
      .irq           (ctrl_if.irq)
  );

  // ===========================================================================
  // Reset window
  // ===========================================================================

  // The logic leaves reset on the second rising edge after rst_n rises
  logic [1:0] release_edges;

  always_ff @(posedge clk or negedge ctrl_if.rst_n) begin
    if (!ctrl_if.rst_n) release_edges <= 2'd0;
    else if (release_edges != 2'd3) release_edges <= release_edges + 2'd1;
  end

  logic in_reset;

  assign in_reset = !ctrl_if.rst_n || release_edges < 2'd2;
  assign ctrl_if.in_reset = in_reset;

  // From random initial state the synchronizer can start released, so the
  // first edge is skipped
  logic first_edge_seen;

  initial first_edge_seen = 1'b0;

  always @(posedge clk) begin
    first_edge_seen <= 1'b1;
    if (in_reset && first_edge_seen) begin
      if (in_if.tready !== 1'b0) fail("s_axis_tready set while in reset");
      if (lkp_if.ready !== 1'b0) fail("lkp_ready set while in reset");
      if (lkp_if.rsp_valid !== 1'b0) fail("lkp_rsp_valid set while in reset");
      if (ctrl_if.irq !== 1'b0) fail("irq set while in reset");
      if (apb_if.psel && apb_if.penable && apb_if.pready !== 1'b0)
        fail("pready set while in reset");
    end
  end

  // ===========================================================================
  // Port monitor
  // ===========================================================================

  // Every event is stamped with the cycle in which it was sampled, which is
  // the value of cycle seen by any process woken by the same edge
  logic       apb_access_q;
  logic [1:0] apb_phase;

  always @(posedge clk) begin
    if (in_reset) begin
      apb_phase <= 2'd0;
      reset_cycles++;
    end else begin
      // APB phases: setup, first access, later access
      if (apb_if.psel && apb_phase == 2'd0) begin
        apb_phase <= 2'd1;
      end else if (apb_if.psel && apb_if.penable && apb_phase == 2'd1) begin
        apb_phase <= apb_if.pready ? 2'd0 : 2'd2;
        if (apb_if.pready) fail("APB transfer completed without its wait state");
        if (apb_if.pwrite && apb_if.paddr == TrkRegAbort && apb_if.pstrb == 4'hF)
          abort_cycles.push_back(cycle);
        if (apb_if.pwrite && apb_if.paddr == TrkRegCtxCmd && apb_if.pstrb == 4'hF)
          ctx_cmd_cycles.push_back(cycle);
      end else if (apb_if.psel && apb_if.penable && apb_if.pready) begin
        apb_phase <= 2'd0;
      end
      if (apb_if.pslverr && !(apb_if.psel && apb_if.penable && apb_if.pready))
        fail("pslverr set outside the last cycle of a transfer");
      if (apb_if.pready && !(apb_if.psel && apb_if.penable))
        note("pready high with no transfer in its access phase");
    end

    // Input beats
    if (!in_reset && in_if.tvalid && in_if.tready) begin
      if (beat_of_frame == 0) first_beat_cycles.push_back(cycle);
      beat_of_frame = in_if.tlast ? 0 : beat_of_frame + 1;
      if (in_if.tlast) tlast_cycles.push_back(cycle);
    end
    if (in_reset) beat_of_frame = 0;
    if (!in_reset && !in_if.tready) tready_low_cycles++;
    if (!in_reset && in_if.tvalid && !in_if.tready) tready_held_cycles++;

`ifndef NYL_NETLIST
    // Internal hand-overs of the microarchitecture specification
    if (!in_reset && u_dut.est_regs_cpl_valid) begin
      push_log_t push;
      push.cycle = cycle;
      push.tag = u_dut.est_regs_cpl.tag;
      push.status = u_dut.est_regs_cpl.status;
      push_log.push_back(push);
    end
    if (!in_reset && u_dut.hist_regs_unknown) unknown_cycles.push_back(cycle);
    if (!in_reset && u_dut.hist_est_page_valid && u_dut.est_hist_page_ready)
      page_take_cycles.push_back(cycle);
    if (!in_reset && u_dut.est_hist_page_release) page_release_cycles.push_back(cycle);
    if (!in_reset && u_dut.est_ctx_rd_valid && u_dut.ctx_est_rd_ready)
      grant_cycles.push_back(cycle);
    if (!in_reset && u_dut.regs_ctx_cmd_valid) command_cycles.push_back(cycle);
    if (!in_reset && u_dut.ctx_regs_cmd_done) done_cycles.push_back(cycle);
    if (!in_reset && u_dut.est_ctx_wr_valid) begin
      write_log_t write;
      write.cycle = cycle;
      write.ctx = u_dut.est_ctx_wr_ctx;
      write.word = u_dut.est_ctx_wr_word;
      est_write_log.push_back(write);
    end
`endif

    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================

  // Words that have landed in the table, taken at its write port
  typedef struct {
    longint unsigned cycle;
    int unsigned     ctx;
    bit              error;
    nyl_trk_dac_t    offset;
  } lookup_t;

  lookup_t lookups[$];

`ifndef NYL_NETLIST
  // Read port users of the microarchitecture specification, section 3.4
  logic estimator_grant;
  logic apb_read_pending;
  logic apb_read_pending_q;
  logic first_out_of_reset;
  logic in_reset_q;

  assign first_out_of_reset = in_reset_q && !in_reset;

  assign estimator_grant = u_dut.est_ctx_rd_valid && u_dut.ctx_est_rd_ready;
  assign apb_read_pending = apb_read_pending_q ||
      (u_dut.regs_ctx_cmd_valid && !u_dut.regs_ctx_cmd.write);

  always @(posedge clk) begin
    in_reset_q <= in_reset;
    if (in_reset || u_dut.ctx_regs_cmd_done) apb_read_pending_q <= 1'b0;
    else if (u_dut.regs_ctx_cmd_valid && !u_dut.regs_ctx_cmd.write) apb_read_pending_q <= 1'b1;
  end
`endif

  always @(posedge clk) begin
    if (in_reset) begin
      lookups.delete();
      foreach (landed_valid[ctx]) landed_valid[ctx] = 1'b0;
    end else begin
`ifndef NYL_NETLIST
      // Writes of this cycle are seen by the lookups of this cycle
      if (u_dut.u_ctx.u_table.wr_en) begin
        int unsigned ctx;
        ctx = int'(u_dut.u_ctx.u_table.wr_addr);
        table_write_log.push_back('{cycle: cycle, ctx: ctx,
                                    word: nyl_trk_ctx_t'(u_dut.u_ctx.u_table.wr_data)});
        landed_word[ctx]  = nyl_trk_ctx_t'(u_dut.u_ctx.u_table.wr_data);
        landed_known[ctx] = 1'b1;
        landed_valid[ctx] = 1'b1;
        landed_perr[ctx]  = 1'b0;
        table_writes++;
      end
`endif

      // Response of a lookup three cycles back
      if (lookups.size() != 0 && lookups[0].cycle + TrkLookupLat == cycle) begin
        lookup_t expected;
        expected = lookups.pop_front();
        lookup_count++;
        if (lkp_if.rsp_valid !== 1'b1) begin
          fail($sformatf("lookup of context %0d accepted in cycle %0d has no response in cycle %0d",
                         expected.ctx, expected.cycle, cycle));
`ifdef NYL_NETLIST
        // The write that a lookup meets is not seen, so results are
        // checked after the test against the offsets the context took
        end else begin
          lookup_seen(expected.ctx, expected.cycle, lkp_if.rsp_error, lkp_if.rsp_offset);
          if (lkp_if.rsp_error) lookup_errors++;
`else
        end else if ({lkp_if.rsp_error, lkp_if.rsp_offset} !== {expected.error, expected.offset})
        begin
          fail($sformatf("lookup of context %0d in cycle %0d: error %0b offset %0d, expected %0b %0d",
                         expected.ctx, expected.cycle, lkp_if.rsp_error, $signed(lkp_if.rsp_offset),
                         expected.error, expected.offset));
        end else if (lkp_if.rsp_error) begin
          lookup_errors++;
`endif
        end
      end else if (lkp_if.rsp_valid === 1'b1) begin
        fail($sformatf("lookup response in cycle %0d without a lookup three cycles back", cycle));
      end

      // Accepted in this cycle, after the writes landed in it
      if (lkp_if.valid && lkp_if.ready) begin
        lookup_t lookup;
        lookup.cycle = cycle;
        lookup.ctx = int'(lkp_if.ctx);
        lookup.error = !landed_valid[lookup.ctx] || landed_perr[lookup.ctx];
        lookup.offset = lookup.error ? '0 : nyl_trk_round_offset(landed_word[lookup.ctx].offset);
        lookups.push_back(lookup);
      end
      if (lkp_if.valid && lkp_if.ready && lookup_logging)
        accept_log.push_back('{cycle: cycle, ctx: int'(lkp_if.ctx)});
      if (lkp_if.valid && !lkp_if.ready) lookup_stalls++;
      if (!lkp_if.ready) lookup_ready_low++;

`ifndef NYL_NETLIST
      // The port is taken only by an estimator grant or an APB read command
      if (estimator_grant && lkp_if.ready)
        fail($sformatf("lkp_ready high in cycle %0d of an estimator read grant", cycle));
      // A flop cannot rise before the second cycle out of reset
      if (!lkp_if.ready && !estimator_grant && !apb_read_pending && !first_out_of_reset)
        fail($sformatf("lkp_ready low in cycle %0d with no estimator or APB read", cycle));
`endif

      // Driver: a request is held until taken
      if (lkp_drive && (!lkp_if.valid || lkp_if.ready)) begin
        if (lkp_percent != 0 && $urandom_range(99) < lkp_percent) begin
          lkp_if.valid <= 1'b1;
          lkp_if.ctx   <= 8'(lkp_contexts[$urandom_range(lkp_contexts.size() - 1)]);
        end else begin
          lkp_if.valid <= 1'b0;
          lkp_if.ctx   <= 8'($urandom);
        end
      end
    end
  end

`ifndef NYL_NETLIST
  // ===========================================================================
  // Fault hooks
  // ===========================================================================

  // Flip between clock edges, so no read or write of the same cycle races it
  always @(negedge clk) begin
    while (fault_requests.size() != 0) begin
      fault_t request;
      request = fault_requests.pop_front();
      u_dut.u_ctx.u_table.fault_flip(request.ctx, request.bit_index);
      landed_perr[request.ctx] = 1'b1;
      if (request.bit_index < TrkCtxWordW) begin
        landed_word[request.ctx][request.bit_index] = !landed_word[request.ctx][request.bit_index];
      end
    end
  end
`endif

`ifndef NYL_NETLIST
  // The flop array starts with one random value in every word under this
  // simulator, so each stored bit is flipped at random before reset ends, to
  // give the table the mixed contents of an unwritten memory in both builds
  initial begin
    nyl_trk_random contents;
    int unsigned contents_seed;
    if (!$value$plusargs("SEED=%d", contents_seed)) contents_seed = 1;
    contents = new(contents_seed ^ 32'h5EED_C0DE);
    @(negedge clk);
    for (int unsigned ctx = 0; ctx < TrkContexts; ctx++) begin
      for (int unsigned bit_index = 0; bit_index <= TrkCtxWordW; bit_index++) begin
        if ((contents.next() & 32'd1) != 0) u_dut.u_ctx.u_table.fault_flip(ctx, bit_index);
      end
    end
  end
`endif

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  always @(posedge clk) begin
    if (!finished && cycle - progress_cycle > stall_limit) begin
      fail($sformatf("watchdog: no progress for %0d cycles", stall_limit));
      finish_test();
    end
    if (!finished && cycle > cycle_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      finish_test();
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  nyl_trk_env env;

  // Waves with +DUMP=<file> in a build with tracing
  initial begin
    string dump_file;
    if ($value$plusargs("DUMP=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, nyl_trk_tb);
    end
  end

  initial begin
    longint unsigned limit;
    if ($value$plusargs("STALL_LIMIT=%d", limit)) stall_limit = limit;
    if ($value$plusargs("CYCLE_LIMIT=%d", limit)) cycle_limit = limit;
    lkp_if.valid = 1'b0;
    lkp_if.ctx = '0;
    // Start high and fall before the first edge, because an asynchronous
    // reset that starts low raises no event in simulation
    ctrl_if.rst_n = 1'b1;
    #0.4;
    ctrl_if.rst_n = 1'b0;
    env = new(ctrl_if, apb_if, in_if, lkp_if);
    env.start();
    repeat (6) @(posedge clk);
    #0.9;
    ctrl_if.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    run_test(env);
`ifdef NYL_NETLIST
    check_lookups();
`endif
    finish_test();
  end

endmodule
