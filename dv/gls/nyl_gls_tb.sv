// =============================================================================
// nyl_gls_tb.sv
// Gate-level reset, register and decode test of nyl_top
// =============================================================================

`timescale 1ns / 1ps

module nyl_gls_tb;

  parameter int LANES = 32;
  parameter bit ED = 1'b1;
  parameter bit SOFT = 1'b1;

  // Taken from the interface specification by make gls
  parameter logic [31:0] ID_VALUE = 'x;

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
  localparam logic [AddrW-1:0] RegJobCfg = 12'h010;
  localparam logic [AddrW-1:0] RegJobLlr0 = 12'h014;
  localparam logic [AddrW-1:0] RegJobLlr1 = 12'h018;
  localparam logic [AddrW-1:0] RegJobThr = 12'h01C;
  localparam logic [AddrW-1:0] RegSubmit = 12'h020;
  localparam logic [AddrW-1:0] RegCplHead0 = 12'h030;
  localparam logic [AddrW-1:0] RegCplHead1 = 12'h034;
  localparam logic [AddrW-1:0] RegCplPop = 12'h038;
  localparam logic [AddrW-1:0] RegCtAddr = 12'h050;
  localparam logic [AddrW-1:0] RegCtData = 12'h054;
  localparam logic [AddrW-1:0] RegCodeCfg = 12'h080;
  localparam logic [AddrW-1:0] RegCodeDeg = 12'h084;

  localparam logic [DataW-1:0] CapabilityValue = DataW'(LANES) | (DataW'(ED) << 16)
                                                 | (DataW'(SOFT) << 17);
  localparam logic [DataW-1:0] LimitsValue = 32'd20 | (32'd152 << 8) | (32'd40 << 16)
                                             | (32'd16 << 24);
  localparam logic [DataW-1:0] CplEmpty = 32'h1 << 17;
  localparam logic [DataW-1:0] CtClearing = 32'h1 << 18;
  localparam int ClearCycles = 3200;
  localparam logic [DataW-1:0] BadAccess = 32'h1 << 7;
  localparam logic [DataW-1:0] IrqError = 32'h1 << 1;

  // One hard-read job with one bit in error, on the all-zero codeword
  localparam logic [TagW-1:0] JobTag = 8'h5A;
  localparam int JobLimit = 10;
  localparam logic [7:0] LlrZero = 8'sd12;
  localparam logic [7:0] LlrOne = -8'sd12;
  localparam int StatusCrcFail = 1;
  localparam int DecodeTimeout = 20000;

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
  // Code
  // ===========================================================================

  localparam int MaxRows = 20;
  localparam int MaxEdges = 800;

  int code_z = 0;
  int code_rows = 0;
  int code_cols = 0;
  int code_degrees[MaxRows];
  int code_edges = 0;
  int edge_column[MaxEdges];
  int edge_shift[MaxEdges];

  // Strings read into a vector are right-aligned
  function automatic logic [7:0] first_char(input logic [8*32-1:0] word);
    for (int index = 31; index >= 0; index--) if (word[8*index+:8] != 8'h0) return word[8*index+:8];
    return 8'h0;
  endfunction

  // The code file of the test cases: key and numbers on each line
  task automatic read_code(input string path);
    int file;
    int count;
    int value[MaxRows];
    reg [8*512-1:0] line;
    reg [8*32-1:0] key;
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(line, file) != 0) begin
      count = $sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                      key, value[0], value[1], value[2], value[3], value[4], value[5], value[6],
                      value[7], value[8], value[9], value[10], value[11], value[12], value[13],
                      value[14], value[15], value[16], value[17], value[18], value[19]);
      if (count < 1 || first_char(key) == "#") continue;
      if (key == "z" && count == 2) code_z = value[0];
      else if (key == "rows" && count == 2) code_rows = value[0];
      else if (key == "cols" && count == 2) code_cols = value[0];
      else if (key == "iteration_length" && count == 2);
      else if (key == "degrees" && count == code_rows + 1)
        for (int row = 0; row < code_rows; row++) code_degrees[row] = value[row];
      else if (key == "edge" && count == 3 && code_edges < MaxEdges) begin
        edge_column[code_edges] = value[0];
        edge_shift[code_edges]  = value[1];
        code_edges++;
      end else fail($sformatf("%s: unparsed line %0s", path, line));
    end
    $fclose(file);
    if (code_z != LANES || code_rows < 4 || code_rows > MaxRows || code_cols <= code_rows)
      fail($sformatf("%s: Z %0d, %0d rows, %0d columns", path, code_z, code_rows, code_cols));
  endtask

  task automatic wait_clearing();
    logic [DataW-1:0] data;
    int cycles;
    cycles = 0;
    do begin
      repeat (100) @(posedge clk);
      cycles += 100;
      apb_read(RegQueueStatus, 1'b0, data);
    end while ((data & CtClearing) != '0 && cycles < ClearCycles + 400);
    expect_value("QUEUE_STATUS after the clearing", data, CplEmpty);
    note($sformatf("code table clearing over after %0d cycles of polling", cycles));
  endtask

  task automatic load_code();
    logic [DataW-1:0] degree_word;
    int edges;
    apb_write(RegCodeCfg, {16'b0, 8'(code_cols), 3'b0, 5'(code_rows)});
    edges = 0;
    for (int word = 0; word < 4; word++) begin
      degree_word = '0;
      for (int k = 0; k < 5; k++) begin
        if (5 * word + k < code_rows) begin
          degree_word[6*k+:6] = 6'(code_degrees[5*word+k]);
          edges += code_degrees[5*word+k];
        end
      end
      apb_write(RegCodeDeg + AddrW'(4 * word), degree_word);
    end
    if (edges != code_edges) fail($sformatf("degrees sum to %0d, %0d edges", edges, code_edges));
    apb_write(RegCtAddr, '0);
    for (int index = 0; index < code_edges; index++)
      apb_write(RegCtData, {16'b0, 8'(edge_shift[index]), 8'(edge_column[index])});
    apb_write(RegCodeCfg, {1'b1, 15'b0, 8'(code_cols), 3'b0, 5'(code_rows)});
  endtask

  // ===========================================================================
  // Streams
  // ===========================================================================

  // Codeword bit 0 is read as a one, every other bit as a zero
  task automatic send_frame();
    for (int column = 0; column < code_cols; column++) begin
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = (column == 0) ? LANES'(1) : '0;
      s_axis_tlast  = column == code_cols - 1;
      s_axis_tid    = JobTag;
      @(posedge clk);
      while (s_axis_tready !== 1'b1) @(posedge clk);
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
  endtask

  int out_beats = 0;
  int out_frames = 0;

  // Every taken beat must be known, zero and carry the job tag
  always @(posedge clk) begin
    if (running && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      if (unknown(DataW'(m_axis_tdata)) || unknown(DataW'({m_axis_tlast, m_axis_tuser}))
          || unknown(DataW'(m_axis_tid)))
        fail($sformatf("output beat %0d has unknown bits: data %h last %b user %b tid %h",
                       out_beats, m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tid));
      else if (m_axis_tdata != '0 || m_axis_tid != JobTag || m_axis_tuser != 1'b0
               || m_axis_tlast != (out_beats == code_cols - code_rows - 1))
        fail($sformatf("output beat %0d: data %h last %b user %b tid %h", out_beats,
                       m_axis_tdata, m_axis_tlast, m_axis_tuser, m_axis_tid));
      out_beats++;
      if (m_axis_tlast === 1'b1) out_frames++;
    end
  end

  task automatic run_job();
    logic [DataW-1:0] data;
    int waited;
    apb_write(RegJobCfg, {12'b0, 4'd0, 8'(JobLimit), 1'b0, 3'd1, 2'd1, 2'd0});
    apb_write(RegJobLlr0, {16'b0, LlrOne, LlrZero});
    apb_write(RegJobLlr1, '0);
    apb_write(RegJobThr, '0);
    apb_write(RegSubmit, {24'b0, JobTag});
    send_frame();
    note("frame sent");

    waited = 0;
    data   = '0;
    while (data[31] !== 1'b1 && waited < DecodeTimeout) begin
      repeat (16) @(posedge clk);
      waited += 16;
      apb_read(RegCplHead0, 1'b0, data);
    end
    if (data[31] !== 1'b1) begin
      fail("no completion record");
      return;
    end
    note($sformatf("completion 0x%h after %0d cycles", data, waited));
    if (data[7:0] != JobTag || data[10:8] != StatusCrcFail || data[14:12] != 0
        || data[23:16] == 0 || data[23:16] > JobLimit)
      fail($sformatf("CPL_HEAD0 0x%h, expected tag %h, CRC_FAIL in 1 to %0d iterations", data,
                     JobTag, JobLimit));
    apb_read(RegCplHead1, 1'b0, data);
    expect_value("CPL_HEAD1", data, '0);
    apb_write(RegCplPop, '0);
    repeat (4) @(posedge clk);
    if (out_frames != 1 || out_beats != code_cols - code_rows)
      fail($sformatf("%0d output frames, %0d beats", out_frames, out_beats));
    apb_read(RegQueueStatus, 1'b0, data);
    expect_value("QUEUE_STATUS after the job", data, CplEmpty);
    apb_read(RegErrStatus, 1'b0, data);
    expect_value("ERR_STATUS after the job", data, '0);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  string code_path;
  bit    decode;

  initial begin
    logic [DataW-1:0] data;
    string            idle_unknown;

    decode = $test$plusargs("DECODE");
    if (decode && !$value$plusargs("CODE=%s", code_path)) fail("no code file given (+CODE)");

    if (unknown(ID_VALUE)) fail("no expected ID value given");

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
    expect_value("ID", data, ID_VALUE);
    apb_read(RegCapability, 1'b0, data);
    expect_value("CAPABILITY", data, CapabilityValue);
    apb_read(RegLimits, 1'b0, data);
    expect_value("LIMITS", data, LimitsValue);

    // Queues empty, no error, no interrupt cause, code table clearing
    apb_read(RegQueueStatus, 1'b0, data);
    expect_value("QUEUE_STATUS", data, CplEmpty | CtClearing);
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
    expect_control_known("after the registers");

    // One decode, from unknown memory contents under NYL_MACRO_X_START. The
    // code table refuses CT_DATA writes until its clearing after reset ends.
    if (decode) begin
      wait_clearing();
      read_code(code_path);
      note("loading the code");
      load_code();
      note("running the job");
      run_job();
      expect_control_known("end of test");
    end

    // Data outputs qualified by a known low valid or by the access phase may
    // stay unknown, and are listed for the record only
    idle_unknown = "";
    if (unknown(prdata)) idle_unknown = {idle_unknown, " prdata"};
    if (unknown(DataW'(m_axis_tdata))) idle_unknown = {idle_unknown, " m_axis_tdata"};
    if (unknown(DataW'(m_axis_tlast))) idle_unknown = {idle_unknown, " m_axis_tlast"};
    if (unknown(DataW'(m_axis_tid))) idle_unknown = {idle_unknown, " m_axis_tid"};
    if (unknown(DataW'(m_axis_tuser))) idle_unknown = {idle_unknown, " m_axis_tuser"};
    if (idle_unknown == "") idle_unknown = " none";
    note({"unknown while idle:", idle_unknown});

    if (errors == 0) begin
      if (decode) $display("GLS PASS reset, registers and decode");
      else $display("GLS PASS reset and registers");
    end else begin
      $display("GLS FAIL: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("GLS FAIL: time-out");
    $finish;
  end

endmodule
