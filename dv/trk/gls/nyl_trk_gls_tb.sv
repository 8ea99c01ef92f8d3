// =============================================================================
// nyl_trk_gls_tb.sv
// Gate-level reset, register and job test of nyl_trk_top
// =============================================================================

`timescale 1ns / 1ps

module nyl_trk_gls_tb;

  // Taken from the interface specification by make gls-trk
  parameter logic [31:0] ID_VALUE = 'x;

  localparam int AddrW = 12;
  localparam int DataW = 32;
  localparam int Lanes = 256;
  localparam int TagW = 8;
  localparam int CtxW = 8;
  localparam int DacW = 8;
  localparam real HalfPeriod = 1.302;

  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegCapability = 12'h004;
  localparam logic [AddrW-1:0] RegJobCfg = 12'h010;
  localparam logic [AddrW-1:0] RegJobLevel = 12'h014;
  localparam logic [AddrW-1:0] RegJobSoft0 = 12'h018;
  localparam logic [AddrW-1:0] RegJobSoft1 = 12'h01C;
  localparam logic [AddrW-1:0] RegSubmit = 12'h020;
  localparam logic [AddrW-1:0] RegQueueStatus = 12'h024;
  localparam logic [AddrW-1:0] RegUnmapped = 12'h02C;
  localparam logic [AddrW-1:0] RegCplHead0 = 12'h030;
  localparam logic [AddrW-1:0] RegCplHead1 = 12'h034;
  localparam logic [AddrW-1:0] RegCplHead2 = 12'h038;
  localparam logic [AddrW-1:0] RegCplPop = 12'h03C;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h040;
  localparam logic [AddrW-1:0] RegIrqEnable = 12'h044;
  localparam logic [AddrW-1:0] RegErrStatus = 12'h048;
  localparam logic [AddrW-1:0] RegCtxCmd = 12'h050;
  localparam logic [AddrW-1:0] RegCtxStatus = 12'h054;
  localparam logic [AddrW-1:0] RegCtxWdata0 = 12'h058;
  localparam logic [AddrW-1:0] RegCtxWdata1 = 12'h05C;
  localparam logic [AddrW-1:0] RegCtxRdata0 = 12'h060;
  localparam logic [AddrW-1:0] RegCtxRdata1 = 12'h064;

  // 256 contexts, queues of 8, 3 planes, 152 columns
  localparam logic [DataW-1:0] CapabilityValue = 32'h9838_8100;
  localparam logic [DataW-1:0] CplEmpty = 32'h1 << 17;
  localparam logic [DataW-1:0] BadAccess = 32'h1 << 3;
  localparam logic [DataW-1:0] IrqCplReady = 32'h1 << 0;
  localparam logic [DataW-1:0] IrqError = 32'h1 << 1;

  // ===========================================================================
  // Job
  // ===========================================================================

  // The hard-read page and context of the first worked example of the
  // algorithm specification. 63 full columns and 140 cells of column 63 are
  // decoded 1, so n1 = 16,268 and n0 = 16,500. Plane 0 reads every cell on its
  // decoded side except 41 ones in column 0 (e01) and 9 zeros in column 100
  // (e10).
  localparam int JobCols = 128;
  localparam int OnesColumns = 63;
  localparam int OnesLast = 140;
  localparam int E01Column = 0;
  localparam int E01Cells = 41;
  localparam int E10Column = 100;
  localparam int E10Cells = 9;
  localparam logic [CtxW-1:0] JobCtx = 8'h2A;
  localparam logic [CtxW-1:0] BlankCtx = 8'h2B;
  localparam logic [TagW-1:0] JobTag = 8'h5A;
  localparam logic [7:0] ReadOffset = -8'sd3;
  localparam logic [7:0] MinErr = 8'd4;

  // lower -100, upper 100, offset -40 (Q8.4), gain 1, sigma 256, max_step 128
  localparam logic [DataW-1:0] CtxWord0 = 32'h1FD8_649C;
  localparam logic [DataW-1:0] CtxWord1 = 32'h0002_0100;

  // UPDATED, e10 9, e01 41, estimate 59, new offset -14 and one page
  localparam logic [DataW-1:0] CplWord0 = {1'b1, 12'b0, 3'd0, JobCtx, JobTag};
  localparam logic [DataW-1:0] CplWord1 = {16'd41, 16'd9};
  localparam logic [DataW-1:0] CplWord2 = {4'b0, 12'hFF2, 4'b0, 12'd59};
  localparam logic [DataW-1:0] CtxNew0 = 32'h1FF2_649C;
  localparam logic [DataW-1:0] CtxNew1 = 32'h0006_0100;

  // Offsets rounded to a DAC step, a half rounded up
  localparam logic [DacW-1:0] LookupBefore = -8'sd2;
  localparam logic [DacW-1:0] LookupAfter = -8'sd1;

  localparam int CplTimeout = 400;
  localparam int CtxTimeout = 64;

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [AddrW-1:0] paddr;
  logic [DataW-1:0] pwdata;
  logic [      3:0] pstrb;
  logic [      2:0] pprot;
  logic [DataW-1:0] prdata;
  logic             pready;
  logic             pslverr;
  logic             s_axis_tvalid;
  logic             s_axis_tready;
  logic [Lanes-1:0] s_axis_tdata;
  logic             s_axis_tlast;
  logic [ TagW-1:0] s_axis_tid;
  logic             lkp_valid;
  logic             lkp_ready;
  logic [ CtxW-1:0] lkp_ctx;
  logic             lkp_rsp_valid;
  logic [ DacW-1:0] lkp_rsp_offset;
  logic             lkp_rsp_error;
  logic             irq;

  nyl_trk_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tlast  (s_axis_tlast),
      .s_axis_tid    (s_axis_tid),
      .lkp_valid     (lkp_valid),
      .lkp_ready     (lkp_ready),
      .lkp_ctx       (lkp_ctx),
      .lkp_rsp_valid (lkp_rsp_valid),
      .lkp_rsp_offset(lkp_rsp_offset),
      .lkp_rsp_error (lkp_rsp_error),
      .irq           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int   errors = 0;
  logic running = 1'b0;

  localparam int MaxErrors = 20;

  task automatic fail(input string message);
    errors++;
    $display("%0t ERROR %s", $time, message);
    if (errors == MaxErrors) begin
      $display("GLS FAIL: stopped after %0d errors", errors);
      $finish;
    end
  endtask

  task automatic note(input string message);
    $display("%0t NOTE %s", $time, message);
  endtask

  // Icarus returns 1 from $isunknown for some known vectors, so the reduction
  // operator is used instead
  function automatic bit unknown(input logic [Lanes-1:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic expect_value(input string name, input logic [DataW-1:0] value,
                              input logic [DataW-1:0] expected);
    if (value !== expected) fail($sformatf("%s is %h, expected %h", name, value, expected));
  endtask

  // The handshake, response and interrupt outputs, each of which must be 0 or 1
  function automatic bit control_unknown();
    return unknown(Lanes'({pready, pslverr, s_axis_tready, lkp_ready, lkp_rsp_valid, irq}));
  endfunction

  task automatic expect_control_known(input string when);
    if (control_unknown()) begin
      fail($sformatf("%s: unknown control output: pready %b pslverr %b s_axis_tready %b \
lkp_ready %b lkp_rsp_valid %b irq %b", when, pready, pslverr, s_axis_tready, lkp_ready,
                     lkp_rsp_valid, irq));
    end
  endtask

  // Sampled half a period after the edge that drives them
  int unknown_cycles = 0;

  always @(negedge clk) begin
    if (running && control_unknown()) begin
      unknown_cycles++;
      expect_control_known("running");
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  localparam int ApbTimeout = 16;

  // Inputs change and outputs are sampled half a period away from the edges
  task automatic apb_transfer(input logic write, input logic [AddrW-1:0] address,
                              input logic [DataW-1:0] data, output logic [DataW-1:0] read_data,
                              output logic error);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = '1;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waited < ApbTimeout) begin
      if (pready !== 1'b0) fail($sformatf("pready is %b in an access phase", pready));
      waited++;
      @(negedge clk);
    end
    if (waited == ApbTimeout) fail($sformatf("no pready for offset %h", address));
    read_data = prdata;
    error     = pslverr;
    if (unknown(Lanes'(pslverr))) fail($sformatf("pslverr unknown for offset %h", address));
    if (!write && unknown(Lanes'(prdata))) fail($sformatf("prdata unknown for offset %h", address));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(input logic [AddrW-1:0] address, input logic expected_error,
                          output logic [DataW-1:0] data);
    logic error;
    apb_transfer(1'b0, address, '0, data, error);
    if (error !== expected_error) begin
      fail($sformatf("read of %h: pslverr %b, expected %b", address, error, expected_error));
    end
  endtask

  task automatic apb_write(input logic [AddrW-1:0] address, input logic [DataW-1:0] data);
    logic [DataW-1:0] unused;
    logic             error;
    apb_transfer(1'b1, address, data, unused, error);
    if (error !== 1'b0) fail($sformatf("write of %h to %h: pslverr set", data, address));
  endtask

  task automatic expect_register(input string name, input logic [AddrW-1:0] address,
                                 input logic [DataW-1:0] expected);
    logic [DataW-1:0] data;
    apb_read(address, 1'b0, data);
    expect_value(name, data, expected);
  endtask

  // ===========================================================================
  // Contexts and lookups
  // ===========================================================================

  task automatic ctx_wait();
    logic [DataW-1:0] data;
    int               waited;
    waited = 0;
    data   = 32'h1;
    while (data[0] !== 1'b0 && waited < CtxTimeout) begin
      apb_read(RegCtxStatus, 1'b0, data);
      waited++;
    end
    if (data[0] !== 1'b0) fail($sformatf("context command still busy, CTX_STATUS %h", data));
  endtask

  task automatic ctx_write(input logic [CtxW-1:0] ctx, input logic [DataW-1:0] word0,
                           input logic [DataW-1:0] word1);
    apb_write(RegCtxWdata0, word0);
    apb_write(RegCtxWdata1, word1);
    apb_write(RegCtxCmd, {23'b0, 1'b1, ctx});
    ctx_wait();
  endtask

  task automatic ctx_expect(input logic [CtxW-1:0] ctx, input logic [DataW-1:0] word0,
                            input logic [DataW-1:0] word1);
    apb_write(RegCtxCmd, {23'b0, 1'b0, ctx});
    ctx_wait();
    expect_register("CTX_STATUS", RegCtxStatus, {16'b0, ctx, 8'b0});
    expect_register("CTX_RDATA0", RegCtxRdata0, word0);
    expect_register("CTX_RDATA1", RegCtxRdata1, word1);
  endtask

  // A lookup accepted at one edge is answered in the cycle after the second
  // edge that follows, and in no cycle before it
  task automatic lookup(input logic [CtxW-1:0] ctx, input logic expected_error,
                        input logic [DacW-1:0] expected_offset);
    int waited;
    @(negedge clk);
    lkp_valid = 1'b1;
    lkp_ctx   = ctx;
    waited    = 0;
    while (lkp_ready !== 1'b1 && waited < ApbTimeout) begin
      waited++;
      @(negedge clk);
    end
    if (lkp_ready !== 1'b1) fail($sformatf("lookup of context %h not taken", ctx));
    @(negedge clk);
    lkp_valid = 1'b0;
    lkp_ctx   = '0;
    for (int cycle = 1; cycle < 3; cycle++) begin
      if (lkp_rsp_valid !== 1'b0) fail($sformatf("lookup response %0d cycles early", 3 - cycle));
      @(negedge clk);
    end
    if (lkp_rsp_valid !== 1'b1) begin
      fail($sformatf("no lookup response for context %h", ctx));
    end else if (lkp_rsp_error !== expected_error || lkp_rsp_offset !== expected_offset) begin
      fail($sformatf("lookup of context %h: error %b offset %h, expected %b %h", ctx,
                     lkp_rsp_error, lkp_rsp_offset, expected_error, expected_offset));
    end
  endtask

  // ===========================================================================
  // Input frame
  // ===========================================================================

  function automatic logic [Lanes-1:0] decoded_column(input int column);
    if (column < OnesColumns) return '1;
    if (column == OnesColumns) return (Lanes'(1) << OnesLast) - 1;
    return '0;
  endfunction

  // Plane 0 is set where a cell reads below the hard level
  function automatic logic [Lanes-1:0] plane_column(input int column);
    logic [Lanes-1:0] plane;
    plane = decoded_column(column);
    if (column == E01Column) plane &= ~((Lanes'(1) << E01Cells) - 1);
    if (column == E10Column) plane |= (Lanes'(1) << E10Cells) - 1;
    return plane;
  endfunction

  // A beat driven at a negedge that sees tready high is taken at the next
  // edge, and while tready is low the beat before stays on the bus untaken
  task automatic send_frame();
    for (int column = 0; column < JobCols; column++) begin
      @(negedge clk);
      while (s_axis_tready !== 1'b1) @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = decoded_column(column);
      s_axis_tlast  = 1'b0;
      s_axis_tid    = JobTag;
      @(negedge clk);
      while (s_axis_tready !== 1'b1) @(negedge clk);
      s_axis_tdata = plane_column(column);
      s_axis_tlast = column == JobCols - 1;
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
    s_axis_tdata  = '0;
  endtask

  task automatic run_job();
    logic [DataW-1:0] data;
    int               waited;

    apb_write(RegJobCfg, {8'b0, 8'(JobCols), 3'b0, 1'b1, 2'b0, 2'd1, JobCtx});
    apb_write(RegJobLevel, {16'b0, MinErr, ReadOffset});
    apb_write(RegJobSoft0, '0);
    apb_write(RegJobSoft1, '0);
    apb_write(RegSubmit, {24'b0, JobTag});
    expect_register("QUEUE_STATUS after submit", RegQueueStatus, CplEmpty | 32'h1);

    send_frame();
    note("frame sent");

    waited = 0;
    data   = '0;
    while (data[31] !== 1'b1 && waited < CplTimeout) begin
      apb_read(RegCplHead0, 1'b0, data);
      waited++;
    end
    if (data[31] !== 1'b1) begin
      fail("no completion record");
      return;
    end
    note($sformatf("completion %h after %0d polls", data, waited));
    expect_value("CPL_HEAD0", data, CplWord0);
    expect_register("CPL_HEAD1", RegCplHead1, CplWord1);
    expect_register("CPL_HEAD2", RegCplHead2, CplWord2);
    expect_register("QUEUE_STATUS with a record", RegQueueStatus, 32'h100);
    expect_register("IRQ_STATUS with a record", RegIrqStatus, IrqCplReady);

    // The completion cause reaches irq once enabled
    apb_write(RegIrqEnable, IrqCplReady);
    repeat (2) @(negedge clk);
    expect_value("irq with a record", Lanes'(irq), 1);
    apb_write(RegCplPop, '0);
    repeat (2) @(negedge clk);
    expect_value("irq after the pop", Lanes'(irq), 0);
    apb_write(RegIrqEnable, '0);
    expect_register("QUEUE_STATUS after the pop", RegQueueStatus, CplEmpty);
    expect_register("CPL_HEAD0 after the pop", RegCplHead0, '0);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    logic [DataW-1:0] data;
    string            idle_unknown;

    if (unknown(Lanes'(ID_VALUE))) fail("no expected ID value given");

    // Every input is driven from the start, the netlist state is unknown. The
    // reset falls after time zero, because a reset that starts low raises no
    // event for the flops to see.
    rst_n         = 1'b1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
    s_axis_tid    = '0;
    lkp_valid     = 1'b0;
    lkp_ctx       = '0;
    #0.4;
    rst_n = 1'b0;

    // In reset
    repeat (4) @(negedge clk);
    expect_control_known("in reset");
    expect_value("pready in reset", Lanes'(pready), '0);
    expect_value("s_axis_tready in reset", Lanes'(s_axis_tready), '0);
    expect_value("lkp_ready in reset", Lanes'(lkp_ready), '0);
    expect_value("lkp_rsp_valid in reset", Lanes'(lkp_rsp_valid), '0);
    expect_value("irq in reset", Lanes'(irq), '0);

    // Every control output is checked in every cycle from here on, through
    // the release of the two synchronizer flops
    running = 1'b1;
    rst_n   = 1'b1;
    repeat (2) @(negedge clk);
    expect_control_known("after reset");
    expect_value("pready after reset", Lanes'(pready), '0);
    expect_value("lkp_rsp_valid after reset", Lanes'(lkp_rsp_valid), '0);
    expect_value("irq after reset", Lanes'(irq), '0);
    repeat (8) @(negedge clk);
    expect_value("lkp_ready out of reset", Lanes'(lkp_ready), 1);
    expect_value("s_axis_tready with no job", Lanes'(s_axis_tready), '0);

    // Identification, queues, errors
    expect_register("ID", RegId, ID_VALUE);
    expect_register("CAPABILITY", RegCapability, CapabilityValue);
    expect_register("QUEUE_STATUS", RegQueueStatus, CplEmpty);
    expect_register("ERR_STATUS", RegErrStatus, '0);
    expect_register("IRQ_STATUS", RegIrqStatus, '0);
    expect_register("IRQ_ENABLE", RegIrqEnable, '0);
    expect_register("CPL_HEAD0", RegCplHead0, '0);
    expect_register("CTX_STATUS", RegCtxStatus, '0);

    // A bad access raises the error cause, which the enable routes to irq
    apb_read(RegUnmapped, 1'b1, data);
    expect_register("ERR_STATUS after bad access", RegErrStatus, BadAccess);
    expect_register("IRQ_STATUS after bad access", RegIrqStatus, IrqError);
    expect_value("irq before enable", Lanes'(irq), '0);
    apb_write(RegIrqEnable, IrqError);
    expect_register("IRQ_ENABLE", RegIrqEnable, IrqError);
    expect_value("irq enabled", Lanes'(irq), 1);
    apb_write(RegErrStatus, BadAccess);
    expect_register("ERR_STATUS after clear", RegErrStatus, '0);
    expect_value("irq after clear", Lanes'(irq), '0);
    apb_write(RegIrqEnable, '0);

    // A context that was never written fails its lookup, whatever the macro holds
    note("context and lookups");
    lookup(BlankCtx, 1'b1, '0);
    ctx_write(JobCtx, CtxWord0, CtxWord1);
    ctx_expect(JobCtx, CtxWord0, CtxWord1);
    lookup(JobCtx, 1'b0, LookupBefore);

    note("running the job");
    run_job();
    ctx_expect(JobCtx, CtxNew0, CtxNew1);
    lookup(JobCtx, 1'b0, LookupAfter);
    expect_register("ERR_STATUS after the job", RegErrStatus, '0);
    expect_control_known("end of test");

    // Data outputs qualified by a known low valid or by the access phase may
    // stay unknown, and are listed for the record only
    idle_unknown = "";
    if (unknown(Lanes'(prdata))) idle_unknown = {idle_unknown, " prdata"};
    if (unknown(Lanes'(lkp_rsp_offset))) idle_unknown = {idle_unknown, " lkp_rsp_offset"};
    if (unknown(Lanes'(lkp_rsp_error))) idle_unknown = {idle_unknown, " lkp_rsp_error"};
    if (idle_unknown == "") idle_unknown = " none";
    note({"unknown while idle:", idle_unknown});

    if (errors == 0 && unknown_cycles == 0) begin
      $display("GLS PASS reset, registers, context and job");
    end else begin
      $display("GLS FAIL: %0d errors, %0d cycles with an unknown control output", errors,
               unknown_cycles);
    end
    $finish;
  end

  initial begin
    #100000;
    $display("GLS FAIL: time-out");
    $finish;
  end

endmodule
