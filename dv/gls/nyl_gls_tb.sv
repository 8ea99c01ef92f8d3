// =============================================================================
// nyl_gls_tb.sv
// Gate-level reset and register test of nyl_top
// =============================================================================

`timescale 1ns / 1ps

module nyl_gls_tb;

  parameter int LANES = 32;
  parameter bit ED = 1'b1;
  parameter bit SOFT = 1'b1;

  localparam int AddrW = 12;
  localparam int DataW = 32;
  localparam int TagW = 8;
  localparam real HalfPeriod = 1.302;

  localparam logic [AddrW-1:0] RegId = 12'h000;
  localparam logic [AddrW-1:0] RegCapability = 12'h004;
  localparam logic [AddrW-1:0] RegLimits = 12'h008;
  localparam logic [AddrW-1:0] RegUnmapped = 12'h00C;
  localparam logic [AddrW-1:0] RegQueueStatus = 12'h024;
  localparam logic [AddrW-1:0] RegIrqStatus = 12'h040;
  localparam logic [AddrW-1:0] RegIrqEnable = 12'h044;
  localparam logic [AddrW-1:0] RegErrStatus = 12'h048;

  localparam logic [DataW-1:0] IdValue = 32'h4E59_4C01;
  localparam logic [DataW-1:0] CapabilityValue = DataW'(LANES) | (DataW'(ED) << 16)
                                                 | (DataW'(SOFT) << 17);
  localparam logic [DataW-1:0] LimitsValue = 32'd20 | (32'd152 << 8) | (32'd40 << 16)
                                             | (32'd16 << 24);
  localparam logic [DataW-1:0] CplEmpty = 32'h1 << 17;
  localparam logic [DataW-1:0] BadAccess = 32'h1 << 7;
  localparam logic [DataW-1:0] IrqError = 32'h1 << 1;

  // ===========================================================================
  // Block
  // ===========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [    AddrW-1:0] paddr;
  logic [    DataW-1:0] pwdata;
  logic [  DataW/8-1:0] pstrb;
  logic [          2:0] pprot;
  logic [    DataW-1:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 s_axis_tvalid;
  logic                 s_axis_tready;
  logic [    LANES-1:0] s_axis_tdata;
  logic                 s_axis_tlast;
  logic [     TagW-1:0] s_axis_tid;
  logic                 m_axis_tvalid;
  logic                 m_axis_tready;
  logic [    LANES-1:0] m_axis_tdata;
  logic                 m_axis_tlast;
  logic [     TagW-1:0] m_axis_tid;
  logic                 m_axis_tuser;
  logic                 irq;

  nyl_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tid   (s_axis_tid),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tid   (m_axis_tid),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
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

  task automatic fail(input string message);
    errors++;
    $display("%0t ERROR %s", $time, message);
  endtask

  // Icarus returns 1 from $isunknown for some known vectors, so the reduction
  // operator is used instead
  function automatic bit unknown(input logic [DataW-1:0] value);
    return (^value) === 1'bx;
  endfunction

  task automatic expect_value(input string name, input logic [DataW-1:0] value,
                              input logic [DataW-1:0] expected);
    if (value !== expected) begin
      fail($sformatf("%s is %h, expected %h", name, value, expected));
    end
  endtask

  // The handshake and interrupt outputs, each of which must be 0 or 1
  task automatic expect_control_known(input string when);
    if (unknown(DataW'({pready, pslverr, s_axis_tready, m_axis_tvalid, irq}))) begin
      fail($sformatf("%s: unknown control output: pready %b pslverr %b s_axis_tready %b \
m_axis_tvalid %b irq %b", when, pready, pslverr, s_axis_tready, m_axis_tvalid, irq));
    end
  endtask

  always @(posedge clk) begin
    if (running) expect_control_known("running");
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  localparam int ApbTimeout = 16;

  // Inputs change half a period away from the sampling edge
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
    @(posedge clk);
    while (pready !== 1'b1 && waited < ApbTimeout) begin
      if (pready !== 1'b0) fail($sformatf("pready is %b in an access phase", pready));
      waited++;
      @(posedge clk);
    end
    if (waited == ApbTimeout) fail($sformatf("no pready for offset %h", address));
    read_data = prdata;
    error     = pslverr;
    if (unknown(DataW'(pslverr))) fail($sformatf("pslverr unknown for offset %h", address));
    if (!write && unknown(prdata)) fail($sformatf("prdata unknown for offset %h", address));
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

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    logic [DataW-1:0] data;

    // Every input is driven from the start, the netlist state is unknown
    rst_n         = 1'b0;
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
    m_axis_tready = 1'b1;

    // In reset
    repeat (4) @(posedge clk);
    expect_control_known("in reset");
    expect_value("pready in reset", DataW'(pready), '0);
    expect_value("s_axis_tready in reset", DataW'(s_axis_tready), '0);
    expect_value("m_axis_tvalid in reset", DataW'(m_axis_tvalid), '0);
    expect_value("irq in reset", DataW'(irq), '0);

    // Out of reset, through the two synchronizer flops
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    expect_control_known("after reset");
    running = 1'b1;
    repeat (16) @(posedge clk);

    // Identification and limits
    apb_read(RegId, 1'b0, data);
    expect_value("ID", data, IdValue);
    apb_read(RegCapability, 1'b0, data);
    expect_value("CAPABILITY", data, CapabilityValue);
    apb_read(RegLimits, 1'b0, data);
    expect_value("LIMITS", data, LimitsValue);

    // Queues empty, no error, no interrupt cause
    apb_read(RegQueueStatus, 1'b0, data);
    expect_value("QUEUE_STATUS", data, CplEmpty);
    apb_read(RegErrStatus, 1'b0, data);
    expect_value("ERR_STATUS", data, '0);
    apb_read(RegIrqStatus, 1'b0, data);
    expect_value("IRQ_STATUS", data, '0);

    // A bad access raises the error cause, which the enable routes to irq
    apb_read(RegUnmapped, 1'b1, data);
    apb_read(RegErrStatus, 1'b0, data);
    expect_value("ERR_STATUS after bad access", data, BadAccess);
    apb_read(RegIrqStatus, 1'b0, data);
    expect_value("IRQ_STATUS after bad access", data, IrqError);
    expect_value("irq before enable", DataW'(irq), '0);
    apb_write(RegIrqEnable, IrqError);
    apb_read(RegIrqEnable, 1'b0, data);
    expect_value("IRQ_ENABLE", data, IrqError);
    repeat (2) @(posedge clk);
    expect_value("irq enabled", DataW'(irq), 1);

    // Write one to clear
    apb_write(RegErrStatus, BadAccess);
    apb_read(RegErrStatus, 1'b0, data);
    expect_value("ERR_STATUS after clear", data, '0);
    repeat (2) @(posedge clk);
    expect_value("irq after clear", DataW'(irq), '0);
    expect_control_known("end of test");

    if (errors == 0) begin
      $display("GLS PASS registers");
    end else begin
      $display("GLS FAIL registers: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #100000;
    $display("GLS FAIL registers: time-out");
    $finish;
  end

endmodule
