// =============================================================================
// nyl_trk_est_tb.sv
// Estimator unit testbench against the model
// =============================================================================

module nyl_trk_est_tb;

  import nyl_trk_pkg::*;
  import nyl_trk_model_pkg::*;

  localparam int unsigned CplDepth = TrkCplDepth;
  localparam int unsigned RspLatency = 2;
  localparam int unsigned Timeout = 2000;

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned seed;
  int unsigned jobs;
  int unsigned pop_percent;
  int unsigned stall_percent;
  int unsigned abort_per_mille;
  int unsigned gap_percent;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic               hist_est_page_valid;
  nyl_trk_page_t      hist_est_page;
  logic               est_hist_page_ready;
  logic               est_hist_page_release;
  logic               regs_units_abort;
  logic               regs_est_cpl_room;
  logic               est_regs_cpl_reserve;
  logic               est_regs_cpl_valid;
  nyl_trk_cpl_t       est_regs_cpl;
  logic               est_ctx_rd_valid;
  logic [TrkCtxW-1:0] est_ctx_rd_ctx;
  logic               ctx_est_rd_ready;
  logic               ctx_est_rsp_valid;
  nyl_trk_ctx_rsp_t   ctx_est_rsp;
  logic               est_ctx_wr_valid;
  logic [TrkCtxW-1:0] est_ctx_wr_ctx;
  nyl_trk_ctx_t       est_ctx_wr_word;
  logic               est_ctx_hold;
  logic [TrkCtxW-1:0] est_ctx_hold_ctx;

  nyl_trk_est u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hist_est_page_valid (hist_est_page_valid),
      .hist_est_page       (hist_est_page),
      .est_hist_page_ready (est_hist_page_ready),
      .est_hist_page_release(est_hist_page_release),
      .regs_units_abort    (regs_units_abort),
      .regs_est_cpl_room   (regs_est_cpl_room),
      .est_regs_cpl_reserve(est_regs_cpl_reserve),
      .est_regs_cpl_valid  (est_regs_cpl_valid),
      .est_regs_cpl        (est_regs_cpl),
      .est_ctx_rd_valid    (est_ctx_rd_valid),
      .est_ctx_rd_ctx      (est_ctx_rd_ctx),
      .ctx_est_rd_ready    (ctx_est_rd_ready),
      .ctx_est_rsp_valid   (ctx_est_rsp_valid),
      .ctx_est_rsp         (ctx_est_rsp),
      .est_ctx_wr_valid    (est_ctx_wr_valid),
      .est_ctx_wr_ctx      (est_ctx_wr_ctx),
      .est_ctx_wr_word     (est_ctx_wr_word),
      .est_ctx_hold        (est_ctx_hold),
      .est_ctx_hold_ctx    (est_ctx_hold_ctx)
  );

  // ===========================================================================
  // Context table stand-in
  // ===========================================================================

  nyl_trk_ctx_t     table_word [TrkContexts];
  bit               table_valid[TrkContexts];
  bit               table_perr [TrkContexts];
  nyl_trk_ctx_rsp_t rsp_pipe   [RspLatency];
  bit               rsp_live   [RspLatency];
  logic             stall_q;

  assign ctx_est_rd_ready  = ~stall_q;
  assign ctx_est_rsp_valid = rsp_live[RspLatency-1];
  assign ctx_est_rsp       = rsp_pipe[RspLatency-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_q <= 1'b0;
      foreach (rsp_live[i]) rsp_live[i] <= 1'b0;
    end else begin
      stall_q <= ($urandom_range(99) < stall_percent);
      rsp_live[0] <= est_ctx_rd_valid & ctx_est_rd_ready;
      rsp_pipe[0] <= '{word: table_word[est_ctx_rd_ctx], valid: table_valid[est_ctx_rd_ctx],
                       perr: table_perr[est_ctx_rd_ctx]};
      for (int i = 1; i < RspLatency; i++) begin
        rsp_live[i] <= rsp_live[i-1];
        rsp_pipe[i] <= rsp_pipe[i-1];
      end
    end
  end

  // ===========================================================================
  // Completion queue stand-in
  // ===========================================================================

  int unsigned records;
  int unsigned reservations;

  always @(posedge clk) begin
    if (!rst_n) begin
      records <= 0;
      reservations <= 0;
      regs_est_cpl_room <= 1'b0;
    end else begin
      automatic int unsigned next_records = records;
      automatic int unsigned next_reservations = reservations;
      if (est_regs_cpl_reserve) next_reservations++;
      if (est_regs_cpl_valid) begin
        next_reservations--;
        next_records++;
      end
      if (records > 0 && $urandom_range(99) < pop_percent) next_records--;
      records <= next_records;
      reservations <= next_reservations;
      regs_est_cpl_room <= (next_records + next_reservations) < CplDepth;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      regs_units_abort <= 1'b0;
    end else begin
      regs_units_abort <= ($urandom_range(999) < abort_per_mille);
    end
  end

  // ===========================================================================
  // Page source
  // ===========================================================================

  // A taken page stays on hist_est_page, held, until the estimator releases
  // it, as the input unit's slot 0 does
  nyl_trk_page_t pages[$];
  logic          gap_q;
  logic          held_q;

  assign hist_est_page_valid = rst_n && pages.size() > 0 && !gap_q && !held_q;
  assign hist_est_page       = (pages.size() > 0) ? pages[0] : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_q  <= 1'b0;
      held_q <= 1'b0;
    end else begin
      if (held_q && est_hist_page_release) begin
        void'(pages.pop_front());
        held_q <= 1'b0;
        gap_q  <= ($urandom_range(99) < gap_percent);
      end else if (hist_est_page_valid && est_hist_page_ready) begin
        held_q <= 1'b1;
      end else if (gap_q) begin
        gap_q <= ($urandom_range(99) < gap_percent);
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  nyl_trk_estimator model;
  nyl_trk_page_t    job_page;
  nyl_trk_ctx_rsp_t job_rsp;
  bit               job_open;
  bit               job_aborted;
  bit               job_waited;
  int unsigned      job_cycles;
  int unsigned      checked;
  int unsigned      errors;
  int unsigned      status_count[8];
  int unsigned      max_cycles[4];
  int unsigned      fitted;
  int unsigned      degenerate;
  int unsigned      saturated;

  function automatic string cpl_text(nyl_trk_cpl_t cpl);
    return $sformatf("tag %0d ctx %0d status %0d e10 %0d e01 %0d estimate %0d offset %0d",
                     cpl.tag, cpl.ctx, cpl.status, cpl.e10, cpl.e01,
                     int'($signed(cpl.estimate)), int'($signed(cpl.offset)));
  endfunction

  task automatic fail(string text);
    errors++;
    if (errors <= 10) $display("nyl_trk_est_tb: ERROR %s", text);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (est_regs_cpl_valid) begin
        nyl_trk_cpl_t expected;
        nyl_trk_ctx_t word;
        bit write;
        if (!job_open) fail("record without a page");
        write = 1'b0;
        word = '0;
        if (job_aborted) begin
          expected = '0;
          expected.tag = job_page.job.tag;
          expected.ctx = job_page.job.ctx;
          expected.status = TrkAborted;
        end else begin
          model.run(job_page, job_rsp, expected, word, write);
          if (model.fitted) fitted++;
          if (!model.fitted && !model.clean && !model.one_sided &&
              (model.used10.sum() with (int'(item)) > 1 ||
               model.used01.sum() with (int'(item)) > 1)) begin
            degenerate++;
          end
          if (model.estimate == 12'sh7FF || model.estimate == 12'sh800) saturated++;
        end
        if (est_regs_cpl !== expected) begin
          fail($sformatf("record %s, expected %s", cpl_text(est_regs_cpl), cpl_text(expected)));
        end
        if (est_ctx_wr_valid !== write) begin
          fail($sformatf("context write %0b, expected %0b (%s)", est_ctx_wr_valid, write,
                         cpl_text(expected)));
        end else if (write && (est_ctx_wr_word !== word || est_ctx_wr_ctx !== job_page.job.ctx)) begin
          fail($sformatf("context word %h, expected %h", est_ctx_wr_word, word));
        end
        if (write) begin
          table_word[est_ctx_wr_ctx] = est_ctx_wr_word;
          table_valid[est_ctx_wr_ctx] = 1'b1;
          table_perr[est_ctx_wr_ctx] = 1'b0;
        end
        if (!job_waited && !job_aborted && !job_page.input_error) begin
          if (job_cycles > max_cycles[job_page.job.planes]) begin
            max_cycles[job_page.job.planes] = job_cycles;
          end
        end
        status_count[est_regs_cpl.status]++;
        checked++;
        job_open = 1'b0;
      end else if (est_ctx_wr_valid) begin
        fail("context write without a record");
      end

      if (job_open) begin
        job_cycles++;
        if (regs_units_abort) job_aborted = 1'b1;
        if (!regs_est_cpl_room || stall_q) job_waited = 1'b1;
        if (ctx_est_rsp_valid) job_rsp = ctx_est_rsp;
        if (job_cycles > Timeout) begin
          fail("job never completed");
          $finish;
        end
      end

      if (hist_est_page_valid && est_hist_page_ready) begin
        job_open = 1'b1;
        job_page = hist_est_page;
        job_rsp = '0;
        job_aborted = hist_est_page.aborted | regs_units_abort;
        job_waited = !regs_est_cpl_room;
        job_cycles = 0;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic nyl_trk_ctx_t random_word();
    nyl_trk_ctx_t word;
    word.lower = nyl_trk_dac_t'(-$urandom_range(120, 20));
    word.upper = nyl_trk_dac_t'($urandom_range(120, 20));
    if ($urandom_range(19) == 0) word.lower = nyl_trk_dac_t'($urandom());
    if ($urandom_range(19) == 0) word.upper = nyl_trk_dac_t'($urandom());
    word.offset = nyl_trk_offset_t'($signed($urandom_range(1600)) - 800);
    word.gain = TrkGainW'($urandom_range(3));
    if ($urandom_range(4) == 0) word.gain = TrkGainW'($urandom());
    word.sigma = TrkSigmaW'($urandom_range(320, 200));
    if ($urandom_range(9) == 0) word.sigma = TrkSigmaW'($urandom());
    word.max_step = ($urandom_range(3) == 0) ? TrkStepW'($urandom()) : TrkStepW'(128);
    word.pages = ($urandom_range(9) == 0) ? '1 : TrkPagesW'($urandom());
    return word;
  endfunction

  function automatic int clip_count(real value, int unsigned limit);
    if (value < 0.0) return 0;
    if (value > real'(limit)) return int'(limit);
    return int'($floor(value + 0.5));
  endfunction

  function automatic nyl_trk_page_t random_page();
    nyl_trk_page_t page;
    int            offsets[TrkLevels];
    real           spread;
    real           half_gap;
    real           drift;
    real           ones;
    bit            extreme;

    page = '0;
    page.job.tag = TrkTagW'($urandom());
    page.job.ctx = TrkCtxW'($urandom_range(15));
    page.job.planes = TrkPlanesW'($urandom_range(3, 1));
    page.job.cols = TrkColW'($urandom_range(152, 1));
    page.job.update = ($urandom_range(9) != 0);
    page.job.read_offset = nyl_trk_dac_t'($signed($urandom_range(80)) - 40);
    page.job.min_err = ($urandom_range(3) == 0) ? TrkMinErrW'($urandom_range(255, 1)) : 8'd4;
    extreme = ($urandom_range(7) == 0);

    // Ascending level offsets
    if (extreme) begin
      int values[$];
      while (values.size() < TrkLevels - 1) begin
        int value = $signed($urandom_range(255)) - 128;
        if (value != 0 && !(value inside {values})) values.push_back(value);
      end
      values.push_back(0);
      values.sort();
      foreach (offsets[j]) offsets[j] = values[j];
    end else begin
      int step = $urandom_range(9, 3);
      foreach (offsets[j]) offsets[j] = (j - TrkHardLevel) * step;
    end
    for (int j = 0; j < TrkLevels; j++) begin
      if (j < TrkHardLevel) page.job.soft_offset[j] = nyl_trk_dac_t'(offsets[j] - offsets[TrkHardLevel]);
      if (j > TrkHardLevel) page.job.soft_offset[j-1] = nyl_trk_dac_t'(offsets[j] - offsets[TrkHardLevel]);
    end

    // Counts of the page model, with jitter
    spread = 16.0 * (0.8 + 0.45 * real'($urandom_range(1000)) / 1000.0);
    half_gap = spread * (2.0 + 2.0 * real'($urandom_range(1000)) / 1000.0);
    drift = spread * (real'($urandom_range(3000)) / 1000.0 - 1.5);
    ones = 0.5;
    case ($urandom_range(9))
      0: ones = 1.0;
      1: ones = 0.0;
      2: ones = 0.9;
      3: ones = 0.1;
      default: ;
    endcase
    page.n1 = nyl_trk_count_t'(clip_count(32768.0 * ones + real'($signed($urandom_range(400)) - 200), 38912));
    page.n0 = nyl_trk_count_t'(clip_count(32768.0 - real'(page.n1), 38912));
    if (extreme && $urandom_range(1) == 0) begin
      page.n0 = nyl_trk_count_t'($urandom());
      page.n1 = nyl_trk_count_t'($urandom());
    end
    for (int j = 0; j < TrkLevels; j++) begin
      real t;
      real jitter;
      if (!nyl_trk_level_used(int'(page.job.planes), j)) continue;
      t = real'(nyl_trk_level_offset(page.job, j));
      jitter = real'($signed($urandom_range(200)) - 100) / 100.0;
      page.e10[j] = nyl_trk_count_t'(clip_count(real'(page.n0) * nyl_trk_q((drift + half_gap - t) / spread)
                                     * (1.0 + 0.3 * jitter), page.n0));
      page.e01[j] = nyl_trk_count_t'(clip_count(real'(page.n1) * nyl_trk_q((t - drift + half_gap) / spread)
                                     * (1.0 - 0.3 * jitter), page.n1));
      if (extreme && $urandom_range(3) == 0) begin
        page.e10[j] = nyl_trk_count_t'($urandom_range(page.n0));
        page.e01[j] = nyl_trk_count_t'($urandom_range(page.n1));
      end
    end
    page.input_error = ($urandom_range(39) == 0);
    page.aborted = ($urandom_range(39) == 0);
    if (page.input_error) begin
      page.n0 = '0;
      page.n1 = '0;
      page.e10 = '0;
      page.e01 = '0;
    end
    return page;
  endfunction

  // Hand-worked examples of the algorithm specification, section 8
  task automatic directed();
    nyl_trk_page_t page;
    nyl_trk_ctx_t  word;

    word = '{pages: 14'd7, max_step: 8'd128, sigma: 10'd256, gain: 3'd1, offset: -12'sd40,
             upper: 8'sd100, lower: -8'sd100};
    foreach (table_word[c]) begin
      table_word[c] = word;
      table_valid[c] = 1'b1;
      table_perr[c] = 1'b0;
    end

    page = '0;
    page.job.tag = 8'd1;
    page.job.ctx = 8'd1;
    page.job.planes = 2'd1;
    page.job.update = 1'b1;
    page.job.read_offset = -8'sd3;
    page.job.min_err = 8'd4;
    page.n0 = 16'd16500;
    page.n1 = 16'd16268;
    page.e10[3] = 16'd9;
    page.e01[3] = 16'd41;
    pages.push_back(page);
    expect_record(8'd1, TrkUpdated, 12'sd59, -12'sd14);

    page = '0;
    page.job.tag = 8'd2;
    page.job.ctx = 8'd2;
    page.job.planes = 2'd3;
    page.job.update = 1'b1;
    page.job.read_offset = 8'sd6;
    page.job.min_err = 8'd4;
    page.job.soft_offset = {8'sd19, 8'sd13, 8'sd6, -8'sd6, -8'sd13, -8'sd19};
    page.n0 = 16'd16390;
    page.n1 = 16'd16378;
    page.e10 = {16'd290, 16'd130, 16'd47, 16'd18, 16'd6, 16'd3, 16'd2};
    page.e01 = {16'd0, 16'd1, 16'd5, 16'd14, 16'd37, 16'd95, 16'd210};
    table_word[2].offset = 12'sd100;
    pages.push_back(page);
    expect_record(8'd2, TrkUpdated, -12'sd13, 12'sd92);

    page = '0;
    page.job.tag = 8'd3;
    page.job.ctx = 8'd3;
    page.job.planes = 2'd1;
    page.job.update = 1'b1;
    page.job.read_offset = 8'sd19;
    page.job.min_err = 8'd4;
    page.n0 = 16'd16384;
    page.n1 = 16'd16384;
    page.e01[3] = 16'd2100;
    table_word[3].offset = 12'sd300;
    pages.push_back(page);
    expect_record(8'd3, TrkOneSided, 12'sd128, 12'sd366);
  endtask

  task automatic expect_record(logic [TrkTagW-1:0] tag, nyl_trk_status_e status,
                               nyl_trk_offset_t estimate, nyl_trk_offset_t offset);
    int unsigned waited;
    waited = 0;
    while (!(est_regs_cpl_valid && est_regs_cpl.tag == tag)) begin
      @(posedge clk);
      waited++;
      if (waited > Timeout) begin
        fail($sformatf("worked example %0d never completed", tag));
        return;
      end
    end
    if (est_regs_cpl.status != status || est_regs_cpl.estimate != estimate ||
        est_regs_cpl.offset != offset) begin
      fail($sformatf("worked example %0d: %s", tag, cpl_text(est_regs_cpl)));
    end
    @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 2000;
    if (!$value$plusargs("pop=%d", pop_percent)) pop_percent = 30;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 10;
    if (!$value$plusargs("abort=%d", abort_per_mille)) abort_per_mille = 2;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 30;
    void'($urandom(seed));
    model = new();
    checked = 0;
    errors = 0;
    fitted = 0;
    degenerate = 0;
    saturated = 0;
    job_open = 1'b0;

    // Directed examples without stalls or aborts
    begin
      automatic int unsigned saved_stall = stall_percent;
      automatic int unsigned saved_abort = abort_per_mille;
      automatic int unsigned saved_pop = pop_percent;
      stall_percent = 0;
      abort_per_mille = 0;
      pop_percent = 100;
      rst_n = 1'b0;
      repeat (4) @(posedge clk);
      rst_n = 1'b1;
      directed();
      stall_percent = saved_stall;
      abort_per_mille = saved_abort;
      pop_percent = saved_pop;
    end

    // Random pages
    foreach (table_word[c]) begin
      table_word[c] = random_word();
      table_valid[c] = ($urandom_range(19) != 0);
      table_perr[c] = ($urandom_range(29) == 0);
    end
    for (int n = 0; n < jobs; n++) begin
      while (pages.size() > 4) @(posedge clk);
      pages.push_back(random_page());
      if ($urandom_range(49) == 0) begin
        int unsigned c = $urandom_range(15);
        table_word[c] = random_word();
        table_valid[c] = ($urandom_range(9) != 0);
        table_perr[c] = ($urandom_range(9) == 0);
      end
    end
    while (pages.size() > 0 || job_open) @(posedge clk);
    repeat (10) @(posedge clk);

    $display("nyl_trk_est_tb: %0d records, statuses %p", checked, status_count);
    $display("nyl_trk_est_tb: %0d fitted, %0d degenerate fits, %0d saturated estimates",
             fitted, degenerate, saturated);
    $display("nyl_trk_est_tb: cycles from take to push without waits, P = 1, 2, 3: %0d %0d %0d",
             max_cycles[1], max_cycles[2], max_cycles[3]);
    if (errors == 0 && checked >= jobs) $display("nyl_trk_est_tb: PASSED");
    else $display("nyl_trk_est_tb: FAILED, %0d errors", errors);
    $finish;
  end

endmodule
