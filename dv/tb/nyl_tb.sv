// =============================================================================
// nyl_tb.sv
// Top-level testbench of nyl_top
// =============================================================================

module nyl_tb;

  timeunit 1ns; timeprecision 1ps;

  import nyl_tb_pkg::*;

  parameter int LANES = 256;
  parameter bit ED = 1'b1;
  parameter bit SOFT = 1'b1;

  localparam realtime ClockPeriod = 2.6ns;
  localparam logic [255:0] UsedLanes = {256{1'b1}} >> (256 - LANES);

  // ===========================================================================
  // Clock, buses and block
  // ===========================================================================

  logic             clk;
  logic [LANES-1:0] out_data;

  nyl_apb_if apb_if (.clk(clk));
  nyl_axis_if in_if (.clk(clk));
  nyl_axis_if out_if (.clk(clk));
  nyl_ctrl_if ctrl_if (.clk(clk));
  nyl_probe_if probe_if (.clk(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  assign out_if.tdata = 256'(out_data);

`ifndef NYL_NETLIST
  nyl_tb_cover #(.LANES(LANES), .ED(ED)) u_cover (.clk(clk));
`endif

  // A netlist has its build options fixed and takes no parameters
  nyl_top
`ifndef NYL_NETLIST
  #(
      .Lanes        (LANES),
      .EarlyDecision(ED),
      .SoftInput    (SOFT)
  )
`endif
  dut (
      .clk          (clk),
      .rst_n        (ctrl_if.rst_n),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .paddr        (apb_if.paddr),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .prdata       (apb_if.prdata),
      .pready       (apb_if.pready),
      .pslverr      (apb_if.pslverr),
      .s_axis_tvalid(in_if.tvalid),
      .s_axis_tready(in_if.tready),
      .s_axis_tdata (in_if.tdata[LANES-1:0]),
      .s_axis_tlast (in_if.tlast),
      .s_axis_tid   (in_if.tid),
      .m_axis_tvalid(out_if.tvalid),
      .m_axis_tready(out_if.tready),
      .m_axis_tdata (out_data),
      .m_axis_tlast (out_if.tlast),
      .m_axis_tid   (out_if.tid),
      .m_axis_tuser (out_if.tuser),
      .irq          (ctrl_if.irq)
  );

  // Token and completion hand-overs, for timing and job state only
`ifndef NYL_NETLIST
  assign probe_if.core_take     = dut.ingest_core_tok_valid && dut.core_ingest_tok_ready;
  assign probe_if.core_take_tag = dut.ingest_core_tok.job.desc.tag;
  assign probe_if.out_take      = dut.core_out_tok_valid && dut.out_core_tok_ready;
  assign probe_if.out_take_tag  = dut.core_out_tok.job.desc.tag;
  assign probe_if.cpl_push      = dut.out_jobq_cpl_valid && dut.jobq_out_cpl_ready;
  assign probe_if.cpl_push_tag  = dut.out_jobq_cpl.tag;
  assign probe_if.bank_claim    = dut.ingest_banks_claim_valid;
  assign probe_if.bank_release  = dut.out_ingest_release_valid;
`else
  // A netlist has no hand-overs to watch, so the probe stays idle
  assign probe_if.core_take     = 1'b0;
  assign probe_if.core_take_tag = '0;
  assign probe_if.out_take      = 1'b0;
  assign probe_if.out_take_tag  = '0;
  assign probe_if.cpl_push      = 1'b0;
  assign probe_if.cpl_push_tag  = '0;
  assign probe_if.bank_claim    = 1'b0;
  assign probe_if.bank_release  = 1'b0;
`endif

  // ===========================================================================
  // Reset window
  // ===========================================================================

  // The logic leaves reset on the second rising edge after rst_n rises
  logic [1:0] release_edges;
  logic       in_reset;

  always_ff @(posedge clk or negedge ctrl_if.rst_n) begin
    if (!ctrl_if.rst_n) release_edges <= 2'd0;
    else if (release_edges != 2'd3) release_edges <= release_edges + 2'd1;
  end

  assign in_reset = !ctrl_if.rst_n || release_edges < 2'd2;

  // Skip the first edge. From random initial state the synchronized reset can
  // start low with no falling edge, so the block is only reset by that edge.
  logic first_edge_seen;

  initial first_edge_seen = 1'b0;

  always @(posedge clk) begin
    first_edge_seen <= 1'b1;
    if (in_reset && first_edge_seen) begin
      if (in_if.tready !== 1'b0) fail("s_axis_tready set while in reset");
      if (out_if.tvalid !== 1'b0) fail("m_axis_tvalid set while in reset");
      if (ctrl_if.irq !== 1'b0) fail("irq set while in reset");
      if (apb_if.psel && apb_if.penable && apb_if.pready !== 1'b0)
        fail("pready set while in reset");
    end
  end

  // ===========================================================================
  // Output stream rules
  // ===========================================================================

  // A shown beat stays until taken
  property held_beat_p;
    @(posedge clk) disable iff (in_reset)
    out_if.tvalid && !out_if.tready |=> out_if.tvalid && $stable(
        out_if.tdata
    ) && $stable(
        out_if.tlast
    ) && $stable(
        out_if.tid
    ) && $stable(
        out_if.tuser
    );
  endproperty

  held_beat_a :
  assert property (held_beat_p)
  else fail("output beat changed or withdrawn before it was taken");

  // Pass flag only on the TLAST beat
  user_on_last_a :
  assert property (@(posedge clk) disable iff (in_reset) out_if.tvalid && !out_if.tlast |->
                   !out_if.tuser)
  else fail("m_axis_tuser set on a beat before TLAST");

  // Bits above the circulant are never driven
  input_width_a :
  assert property (@(posedge clk) disable iff (in_reset) in_if.tvalid |->
                   (in_if.tdata & ~UsedLanes) == '0)
  else fail("input beat drives lanes above the circulant size");

  // ===========================================================================
  // Cover points at the ports
  // ===========================================================================

  input_full_rate_c :
  cover property (@(posedge clk) disable iff (in_reset) (in_if.tvalid && in_if.tready) [* 16]);

  input_gap_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  in_if.tvalid && in_if.tready && !in_if.tlast ##1 !in_if.tvalid);

  input_held_c :
  cover property (@(posedge clk) disable iff (in_reset) in_if.tvalid && !in_if.tready);

  output_held_c :
  cover property (@(posedge clk) disable iff (in_reset) out_if.tvalid && !out_if.tready);

  output_last_held_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  out_if.tvalid && out_if.tlast && !out_if.tready);

  output_pass_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  out_if.tvalid && out_if.tready && out_if.tlast && out_if.tuser);

  output_fail_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  out_if.tvalid && out_if.tready && out_if.tlast && !out_if.tuser);

`ifndef NYL_NETLIST
  // The interface specification sets no gap between output frames, so this
  // point asks for the next frame after a TLAST beat taken while the next
  // job waits decoded, with the sink ready until its first beat is taken
  logic next_frame_waiting_q;

  always @(posedge clk) begin
    if (in_reset) begin
      next_frame_waiting_q <= 1'b0;
    end else if (out_if.tvalid && out_if.tready && out_if.tlast) begin
      next_frame_waiting_q <= dut.core_out_tok_valid && dut.core_out_tok.loaded &&
          (dut.core_out_tok.status == nyl_pkg::StSuccess ||
           dut.core_out_tok.status == nyl_pkg::StLimit ||
           dut.core_out_tok.status == nyl_pkg::StStall);
    end else if (out_if.tvalid || !out_if.tready) begin
      next_frame_waiting_q <= 1'b0;
    end
  end

  output_back_to_back_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  next_frame_waiting_q && out_if.tvalid && out_if.tready);
`endif

  apb_error_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  apb_if.psel && apb_if.penable && apb_if.pready && apb_if.pslverr);

  apb_wait_c :
  cover property (@(posedge clk) disable iff (in_reset)
                  apb_if.psel && apb_if.penable && !apb_if.pready);

  irq_rise_c :
  cover property (@(posedge clk) disable iff (in_reset) !ctrl_if.irq ##1 ctrl_if.irq);

  // ===========================================================================
  // Fault hooks
  // ===========================================================================

`ifndef NYL_NETLIST
  // Flip between clock edges, so no read or write of the same cycle races it
  always @(negedge clk) begin
    while (fault_requests.size() != 0) begin
      nyl_fault_t request;
      request = fault_requests.pop_front();
      case (request.target)
        FaultBank0: dut.u_banks.fault_flip(0, request.word, request.bit_index);
        FaultBank1: dut.u_banks.fault_flip(1, request.word, request.bit_index);
        FaultSign: dut.u_core.u_cnu.u_sign_mem.fault_flip(request.word, request.bit_index);
        FaultMagnitude: dut.u_core.u_cnu.u_mag_mem.fault_flip(request.word, request.bit_index);
        FaultQFifo: dut.u_core.u_cnu.u_q_fifo.fault_flip(request.word, request.bit_index);
        FaultCopyA: dut.u_code_table.u_copy_a.fault_flip(request.word, request.bit_index);
        default: dut.u_code_table.u_copy_b.fault_flip(request.word, request.bit_index);
      endcase
    end
  end
`else
  // The macros of a netlist are not reached by name, so a fault request fails
  always @(negedge clk) begin
    if (fault_requests.size() != 0) begin
      fail("fault injection needs the RTL build");
      fault_requests.delete();
    end
  end
`endif

  // ===========================================================================
  // Cycle count and watchdog
  // ===========================================================================

  nyl_env env;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!finished && cycle - progress_cycle > stall_limit) begin
      fail($sformatf("watchdog: no progress for %0d cycles", stall_limit));
      if (env != null) env.describe_pending();
      finish_test();
    end
    if (!finished && cycle > cycle_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      if (env != null) env.describe_pending();
      finish_test();
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    longint unsigned limit;
    if ($value$plusargs("STALL_LIMIT=%d", limit)) stall_limit = limit;
    if ($value$plusargs("CYCLE_LIMIT=%d", limit)) cycle_limit = limit;
    // Make a falling edge before the first clock, because an asynchronous
    // reset that starts low raises no event in simulation
    ctrl_if.rst_n = 1'b1;
    #0.1;
    // Start high and fall before the first edge, so the asynchronous reset sees an edge
    ctrl_if.rst_n = 1'b1;
    #0.4;
    ctrl_if.rst_n = 1'b0;
    env = new(ctrl_if, apb_if, in_if, out_if, probe_if, LANES, ED, SOFT);
    env.start();
    repeat (6) @(posedge clk);
    #0.9;
    ctrl_if.rst_n = 1'b1;
    repeat (4) @(posedge clk);
    run_test(env);
    finish_test();
  end

endmodule
