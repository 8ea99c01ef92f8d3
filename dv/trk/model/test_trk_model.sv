// =============================================================================
// test_trk_model.sv
// Self-check of the tracking engine reference model
// =============================================================================

module test_trk_model;

  import nyl_trk_pkg::*;
  import nyl_trk_model_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL %s", message);
    end
  endfunction

  function automatic void check_near(real value, real expected, real tolerance, string message);
    real difference;
    difference = value - expected;
    if (difference < 0.0) difference = -difference;
    check(difference <= tolerance, $sformatf("%s: %g, expected %g", message, value, expected));
  endfunction

  function automatic nyl_trk_job_t make_job(int planes, int cols, int read_offset = 0);
    nyl_trk_job_t job;
    job = '0;
    job.planes = TrkPlanesW'(planes);
    job.cols = TrkColW'(cols);
    job.read_offset = TrkDacW'(read_offset);
    job.min_err = 8'd4;
    job.update = 1'b1;
    job.soft_offset = {8'sd30, 8'sd20, 8'sd10, -8'sd10, -8'sd20, -8'sd30};
    return job;
  endfunction

  // ===========================================================================
  // Gaussian tail and means
  // ===========================================================================

  task automatic check_tail();
    real mu0;
    real mu1;
    check_near(nyl_trk_q(0.0), 0.5, 1e-7, "Q(0)");
    check_near(nyl_trk_q(1.0), 0.158655254, 1e-7, "Q(1)");
    check_near(nyl_trk_q(-2.0), 0.977249868, 1e-7, "Q(-2)");
    check_near(nyl_trk_q(3.090232306), 1.0e-3, 1e-9, "Q(3.0902)");
    check_near(nyl_trk_q_inverse(1.0e-3), 3.090232306, 1e-5, "Q inverse of 1e-3");
    check_near(nyl_trk_q_inverse(0.158655254), 1.0, 1e-5, "Q inverse of Q(1)");

    // 16 x 3.0902323 = 49.443717
    nyl_trk_page_model::place(16.0, 5.0, 1.0e-3, mu0, mu1);
    check_near(mu0, 54.443717, 1e-3, "mu0 for sigma 16, drift 5, 1e-3");
    check_near(mu1, -44.443717, 1e-3, "mu1 for sigma 16, drift 5, 1e-3");
  endtask

  // ===========================================================================
  // Plane encoding of every bin and level
  // ===========================================================================

  // Every cell of a page is put in one bin of the levels -30, -20, -10, 0, 10,
  // 20 and 30 (read offset 3 moves them all by 3), and the planes are checked
  // against the Gray code of the page model bins. A cell in bin b reads below
  // level j exactly when b <= j.
  task automatic check_planes();
    // Plane 2, 1, 0 of bins 0 to 7
    bit [2:0] code[8] = '{3'b001, 3'b101, 3'b111, 3'b011, 3'b010, 3'b110, 3'b100, 3'b000};
    real centre[8] = '{-40.0, -25.0, -15.0, -5.0, 5.0, 15.0, 25.0, 40.0};
    nyl_trk_page_model page_model;
    nyl_trk_random random;
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_beat_t below;

    random = new(17);
    page_model = new(random);
    page_model.ones_fraction = 1.0;
    for (int planes = 1; planes <= 3; planes++) begin
      for (int bin = 0; bin < 8; bin++) begin
        job = make_job(planes, 2, 3);
        page_model.set(centre[bin] + 3.0 + 1000.0, centre[bin] + 3.0, 1.0e-6);
        page_model.read(job, beats);
        check(beats.size() == 2 * (1 + planes), $sformatf("P=%0d bin %0d beats", planes, bin));
        for (int col = 0; col < 2; col++) begin
          check(beats[col * (1 + planes)] == '1, $sformatf("P=%0d decoded ones", planes));
          for (int plane = 0; plane < planes; plane++)
            check(beats[col * (1 + planes) + 1 + plane] == (code[bin][plane] ? '1 : '0),
                  $sformatf("P=%0d bin %0d plane %0d", planes, bin, plane));
        end
        if (planes != 3) continue;
        for (int level = 0; level < TrkLevels; level++) begin
          below = nyl_trk_below(level, beats[1], beats[2], beats[3]);
          check(below == ((bin <= level) ? '1 : '0), $sformatf("bin %0d below level %0d", bin,
                                                                 level));
        end
      end
    end

    // Two planes read levels 1, 3 and 5 only
    for (int bin = 0; bin < 8; bin++) begin
      bit [1:0] pair;
      pair = code[bin][1:0];
      check((pair[0] & ~pair[1]) == (bin <= 1), $sformatf("P=2 bin %0d level 1", bin));
      check(pair[0] == (bin <= 3), $sformatf("P=2 bin %0d level 3", bin));
      check((pair[0] | pair[1]) == (bin <= 5), $sformatf("P=2 bin %0d level 5", bin));
    end
  endtask

  // ===========================================================================
  // Counts of crafted frames
  // ===========================================================================

  task automatic check_counts();
    nyl_trk_job_t job;
    nyl_trk_page_t page;
    nyl_trk_beat_t beats[$];
    nyl_trk_beat_t decoded;
    nyl_trk_beat_t plane[3];
    bit [2:0] code[8] = '{3'b001, 3'b101, 3'b111, 3'b011, 3'b010, 3'b110, 3'b100, 3'b000};

    // One plane, two columns. Column 0 stores 1 in cells 0 to 9 and reads
    // below the hard level in cells 5 to 19: e10 = 10 (cells 10 to 19), e01 = 5
    // (cells 0 to 4). Column 1 stores 0 everywhere and reads below in cell 255.
    job = make_job(1, 2);
    beats.delete();
    beats.push_back(256'h3FF);
    beats.push_back(256'hF_FFE0);
    beats.push_back('0);
    beats.push_back(256'h1 << 255);
    page = nyl_trk_count(job, beats);
    check(!page.input_error, "P=1 frame length");
    check(page.n1 == 10 && page.n0 == 502, "P=1 n1 and n0");
    check(page.e10[3] == 11 && page.e01[3] == 5, "P=1 e10 and e01");
    for (int level = 0; level < TrkLevels; level++)
      if (level != 3) check(page.e10[level] == 0 && page.e01[level] == 0, "P=1 unused levels");

    // Three planes, one column. Cells 0 to 7 store 0 and lie in bins 0 to 7,
    // cells 8 to 15 store 1 and lie in bins 0 to 7, the rest store 0 in bin 7.
    // Level j then has e10 = j + 1 and e01 = 7 - j.
    job = make_job(3, 1);
    decoded = 256'hFF00;
    foreach (plane[index]) plane[index] = '0;
    for (int bin = 0; bin < 8; bin++)
      for (int index = 0; index < 3; index++) begin
        plane[index][bin] = code[bin][index];
        plane[index][8+bin] = code[bin][index];
      end
    beats.delete();
    beats.push_back(decoded);
    foreach (plane[index]) beats.push_back(plane[index]);
    page = nyl_trk_count(job, beats);
    check(page.n1 == 8 && page.n0 == 248, "P=3 n1 and n0");
    for (int level = 0; level < TrkLevels; level++)
      check(int'(page.e10[level]) == level + 1 && int'(page.e01[level]) == 7 - level,
            $sformatf("P=3 level %0d: e10 %0d e01 %0d", level, page.e10[level], page.e01[level]));

    // The same cells read with two planes fall in bins 0 (below level 1),
    // 1 to 3, 4 to 5 and 6 to 7 (at or above level 5)
    job = make_job(2, 1);
    beats.delete();
    beats.push_back(decoded);
    beats.push_back(plane[0]);
    beats.push_back(plane[1]);
    page = nyl_trk_count(job, beats);
    check(page.e10[1] == 2 && page.e01[1] == 6, "P=2 level 1");
    check(page.e10[3] == 4 && page.e01[3] == 4, "P=2 level 3");
    check(page.e10[5] == 6 && page.e01[5] == 2, "P=2 level 5");
    foreach (page.e10[level])
      if (!(level inside {1, 3, 5}))
        check(page.e10[level] == 0 && page.e01[level] == 0, "P=2 unused levels");

    // Frames one beat short and one beat long
    void'(beats.pop_back());
    page = nyl_trk_count(job, beats);
    check(page.input_error, "short frame");
    beats.push_back('0);
    beats.push_back('0);
    page = nyl_trk_count(job, beats);
    check(page.input_error, "long frame");

    // A full page of 152 columns with every cell decoded 1 and read above
    job = make_job(1, 152);
    beats.delete();
    for (int col = 0; col < 152; col++) begin
      beats.push_back('1);
      beats.push_back('0);
    end
    page = nyl_trk_count(job, beats);
    check(page.n1 == 38912 && page.n0 == 0 && page.e01[3] == 38912 && page.e10[3] == 0,
          "full page counts");
  endtask

  // ===========================================================================
  // Submit checks
  // ===========================================================================

  task automatic check_submit();
    nyl_trk_engine_model engine;
    nyl_trk_job_t job;
    nyl_trk_job_t bad;

    engine = new();
    job = make_job(3, 128);

    // Range conditions one at a time
    bad = job;
    bad.planes = 2'd0;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "planes 0");
    bad = job;
    bad.cols = 8'd0;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "cols 0");
    bad = job;
    bad.cols = 8'd153;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "cols 153");
    bad = job;
    bad.min_err = 8'd0;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "min_err 0");
    check(engine.errors == (1 << TrkErrSubmitRange), "range sticky bit alone");
    check(engine.jobs.size() == 0, "refused jobs not queued");

    // Ascending offsets: soft[0..2] are levels 0 to 2, soft[3..5] levels 4 to 6
    bad = job;
    bad.soft_offset[2] = 8'sd0;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "P=3 level 2 at the hard level");
    bad = job;
    bad.soft_offset[3] = 8'sd0;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "P=3 level 4 at the hard level");
    bad = job;
    bad.soft_offset[0] = -8'sd20;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "P=3 levels 0 and 1 equal");
    bad = job;
    bad.soft_offset[5] = 8'sd19;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "P=3 level 6 below level 5");
    bad = job;
    bad.soft_offset[5] = -8'sd128;
    check(engine.submit(bad, 8'd1) == TrkSubmitRange, "P=3 level 6 wrapped negative");

    // Two planes check levels 1 and 5 only, one plane none
    bad = job;
    bad.planes = 2'd2;
    bad.soft_offset[0] = 8'sd100;
    bad.soft_offset[2] = 8'sd100;
    bad.soft_offset[3] = -8'sd100;
    bad.soft_offset[5] = -8'sd100;
    check(engine.submit(bad, 8'd1) == TrkSubmitAccepted, "P=2 ignores levels 0, 2, 4 and 6");
    bad.soft_offset[1] = 8'sd0;
    check(engine.submit(bad, 8'd2) == TrkSubmitRange, "P=2 level 1 at the hard level");
    bad.soft_offset[1] = -8'sd1;
    bad.soft_offset[4] = -8'sd2;
    check(engine.submit(bad, 8'd2) == TrkSubmitRange, "P=2 level 5 below");
    bad = job;
    bad.planes = 2'd1;
    bad.soft_offset = '0;
    bad.cols = 8'd152;
    bad.min_err = 8'd255;
    check(engine.submit(bad, 8'd2) == TrkSubmitAccepted, "P=1 ignores offsets, 152 columns");

    // Tag before range, full before tag
    bad = job;
    bad.cols = 8'd0;
    check(engine.submit(bad, 8'd2) == TrkSubmitTag, "tag checked before range");
    for (int tag = 3; tag <= 8; tag++)
      check(engine.submit(job, TrkTagW'(tag)) == TrkSubmitAccepted, "fill the job queue");
    check(engine.jobs.size() == 8, "8 outstanding");
    check(engine.queue_status() == 32'h0003_0008, "QUEUE_STATUS full and empty records");
    check(engine.submit(bad, 8'd2) == TrkSubmitFull, "full checked before tag");
    check(engine.errors == 7'b000_0111, "three submit sticky bits");
    engine.clear_errors(7'b000_0011);
    check(engine.errors == 7'b000_0100, "ERR_STATUS write one to clear");
    check(engine.irq_status() == 2'b10, "IRQ_STATUS error only");
    engine.clear_errors('1);
    engine.set_error(TrkErrUnknownFrame);
    check(engine.errors == 7'b001_0000, "UNKNOWN_FRAME set from outside");
  endtask

  // ===========================================================================
  // Lookup rounding and saturation
  // ===========================================================================

  task automatic check_rounding();
    // Tracked offset in sixteenths and the DAC step it rounds to
    int cases[][2] = '{
      '{0, 0}, '{7, 0}, '{8, 1}, '{9, 1}, '{24, 2}, '{23, 1}, '{-8, 0}, '{-9, -1},
      '{-24, -1}, '{-25, -2}, '{-7, 0}, '{2023, 126}, '{2024, 127}, '{2039, 127},
      '{2040, 127}, '{2047, 127}, '{-2040, -127}, '{-2041, -128}, '{-2048, -128}
    };
    nyl_trk_engine_model engine;
    nyl_trk_ctx_t word;
    nyl_trk_dac_t offset;
    bit error;

    foreach (cases[index])
      check(nyl_trk_round_offset(TrkOffsetW'(cases[index][0])) == TrkDacW'(cases[index][1]),
            $sformatf("round %0d/16 to %0d", cases[index][0], cases[index][1]));

    engine = new();
    engine.lookup(5, offset, error);
    check(error && offset == 0, "lookup of a context never written");
    word = '0;
    word.offset = 12'sd40;
    engine.context_write(5, word);
    engine.lookup(5, offset, error);
    check(!error && offset == 8'sd3, "lookup of 40/16");
    engine.context_corrupt(5);
    engine.lookup(5, offset, error);
    check(error && offset == 0, "lookup of a word that fails parity");
    engine.context_write(5, word);
    engine.lookup(5, offset, error);
    check(!error && offset == 8'sd3, "parity fresh after a write");
    engine.reset();
    engine.lookup(5, offset, error);
    check(error && engine.words[5] == word, "reset clears the valid flag, keeps the word");
  endtask

  // ===========================================================================
  // Queues, aborts and statuses without an estimate
  // ===========================================================================

  task automatic check_engine();
    nyl_trk_engine_model engine;
    nyl_trk_job_t job;
    nyl_trk_page_t page;
    nyl_trk_cpl_t cpl;
    nyl_trk_ctx_t word;
    logic [31:0] head0;
    logic [31:0] head1;
    logic [31:0] head2;

    engine = new();
    job = make_job(1, 4);
    page = '0;
    page.n0 = 16'd500;
    page.n1 = 16'd524;
    page.e10[3] = 16'd7;
    page.e01[3] = 16'd9;

    // Context 1 never written, context 2 written then corrupted
    word = '0;
    word.offset = 12'sd100;
    engine.context_write(2, word);
    engine.context_corrupt(2);
    job.ctx = 8'd1;
    check(engine.submit(job, 8'd10) == TrkSubmitAccepted, "submit tag 10");
    job.ctx = 8'd2;
    check(engine.submit(job, 8'd11) == TrkSubmitAccepted, "submit tag 11");
    check(engine.submit(job, 8'd12) == TrkSubmitAccepted, "submit tag 12");
    check(engine.offered() == 0, "oldest job offered");
    check(!engine.complete(cpl), "no completion before the frame");
    engine.frame(TrkFrameCounted, page);
    check(engine.offered() == 1, "offer advances");
    engine.frame(TrkFrameWrongLength);
    engine.frame(TrkFrameCounted, page);
    check(engine.offered() == -1, "nothing left to offer");

    check(!engine.pop(), "pop of an empty queue refused");
    check(engine.errors == (1 << TrkErrPopEmpty), "POP_EMPTY set");
    engine.head_registers(head0, head1, head2);
    check(head0 == 0 && head1 == 0 && head2 == 0, "empty head reads zero");

    check(engine.complete(cpl), "tag 10 completes");
    check(cpl.tag == 10 && cpl.ctx == 1 && cpl.status == TrkNoContext, "tag 10 NO_CONTEXT");
    check(cpl.e10 == 7 && cpl.e01 == 9 && cpl.estimate == 0 && cpl.offset == 0,
          "NO_CONTEXT fills e10 and e01 only");
    check(engine.complete(cpl), "tag 11 completes");
    check(cpl.status == TrkInputError && cpl.e10 == 0 && cpl.e01 == 0, "tag 11 INPUT_ERROR");
    check(engine.complete(cpl), "tag 12 completes");
    check(cpl.status == TrkParityError && cpl.e10 == 7 && cpl.e01 == 9 && cpl.offset == 0,
          "tag 12 PARITY_ERROR fills e10 and e01 only");
    check(engine.queue_status() == 32'h0000_0300, "QUEUE_STATUS three records");
    check(engine.irq_status() == 2'b11, "IRQ_STATUS records and error");
    engine.head_registers(head0, head1, head2);
    check(head0 == 32'h8004_010A && head1 == 32'h0009_0007 && head2 == 0, "head registers");

    // A completed tag can be submitted again
    check(engine.submit(job, 8'd10) == TrkSubmitAccepted, "tag 10 again");
    check(engine.pop() && engine.pop() && engine.pop(), "three pops");
    check(engine.records.size() == 0, "queue empty after pops");

    // Abort with the oldest job past its context write. Queued jobs are passed
    // over by the offer, and a job submitted after the abort takes the next frame.
    engine = new();
    job.ctx = 8'd1;
    for (int tag = 0; tag < 4; tag++)
      check(engine.submit(job, TrkTagW'(tag)) == TrkSubmitAccepted, "submit before abort");
    engine.frame(TrkFrameCounted, page);
    engine.frame(TrkFrameCounted, page);
    engine.abort(1);
    check(engine.offered() == -1, "aborted jobs are not offered");
    check(engine.submit(job, 8'd2) == TrkSubmitTag, "aborted tag still outstanding");
    check(engine.submit(job, 8'd9) == TrkSubmitAccepted, "submit after abort");
    check(engine.offered() == 4, "job after the abort offered");
    engine.frame(TrkFrameCounted, page);
    for (int tag = 0; tag < 4; tag++) begin
      check(engine.complete(cpl), "complete after abort");
      check(int'(cpl.tag) == tag, "abort records in order");
      check(cpl.status == ((tag == 0) ? TrkNoContext : TrkAborted),
            $sformatf("tag %0d status %s", tag, cpl.status.name()));
      if (tag != 0) check(cpl.e10 == 0 && cpl.e01 == 0 && cpl.offset == 0, "ABORTED fills none");
    end
    check(engine.complete(cpl) && cpl.tag == 9 && cpl.status == TrkNoContext,
          "job after the abort completes with its own status");

    // Completion queue full holds the next job
    for (int tag = 20; tag < 24; tag++) begin
      check(engine.submit(job, TrkTagW'(tag)) == TrkSubmitAccepted, "submit to fill records");
      engine.frame(TrkFrameCounted, page);
    end
    for (int tag = 20; tag < 23; tag++) check(engine.complete(cpl), "fill records");
    check(engine.records.size() == 8, "8 records");
    check(!engine.complete(cpl), "full completion queue holds the job");
    check(engine.queue_status() == 32'h0000_0801, "QUEUE_STATUS 1 job, 8 records");
    check(engine.pop() && engine.complete(cpl) && cpl.tag == 23, "pop makes room");

    // A frame aborted at its first beat
    check(engine.submit(job, 8'd30) == TrkSubmitAccepted, "submit tag 30");
    engine.frame(TrkFrameAborted, page);
    check(engine.pop() && engine.complete(cpl) && cpl.status == TrkAborted,
          "frame aborted at its first beat");
  endtask

  // ===========================================================================
  // Estimator
  // ===========================================================================

  // Context of the worked examples
  function automatic nyl_trk_ctx_t example_context(int offset);
    nyl_trk_ctx_t word;
    word = '0;
    word.sigma = 10'd256;
    word.gain = 3'd1;
    word.max_step = 8'd128;
    word.lower = -8'sd100;
    word.upper = 8'sd100;
    word.offset = TrkOffsetW'(offset);
    word.pages = 14'd5;
    return word;
  endfunction

  function automatic nyl_trk_ctx_rsp_t good(nyl_trk_ctx_t word);
    nyl_trk_ctx_rsp_t response;
    response.word = word;
    response.valid = 1'b1;
    response.perr = 1'b0;
    return response;
  endfunction

  function automatic void check_record(string label, nyl_trk_cpl_t cpl, nyl_trk_status_e status,
                                       int e10, int e01, int estimate, int offset);
    check(cpl.status == status, $sformatf("%s status %s, expected %s", label, cpl.status.name(),
                                          status.name()));
    check(cpl.e10 == TrkCountW'(e10) && cpl.e01 == TrkCountW'(e01), {label, " e10 and e01"});
    check(cpl.estimate == TrkOffsetW'(estimate), $sformatf("%s estimate %0d, expected %0d", label,
                                                           cpl.estimate, estimate));
    check(cpl.offset == TrkOffsetW'(offset), $sformatf("%s offset %0d, expected %0d", label,
                                                       cpl.offset, offset));
  endfunction

  task automatic check_tables();
    int log_values[16] = '{0, 22, 44, 63, 82, 100, 118, 134, 150, 165, 179, 193, 207, 220, 232, 244};
    int z_index[10] = '{0, 1, 2, 3, 138, 159, 160, 173, 254, 255};
    int z_values[10] = '{-518, -392, -324, -276, 719, 791, 795, 836, 1064, 1066};
    nyl_trk_estimator estimator;
    estimator = new();
    foreach (log_values[m])
      check(estimator.log_table[m] == log_values[m], $sformatf("LOG_TABLE[%0d]", m));
    foreach (z_index[index])
      check(estimator.z_table[z_index[index]] == z_values[index],
            $sformatf("Z_TABLE[%0d] %0d", z_index[index], estimator.z_table[z_index[index]]));
    for (int i = 1; i < TrkZSteps; i++)
      check(estimator.z_table[i] > estimator.z_table[i-1], "Z_TABLE ascending");

    // Logarithms of the worked examples, and counts below 16 and at the top
    check(estimator.log2_count(16500) == 3584, "L(16500)");
    check(estimator.log2_count(16268) == 3572, "L(16268)");
    check(estimator.log2_count(9) == 812, "L(9)");
    check(estimator.log2_count(41) == 1362, "L(41)");
    check(estimator.log2_count(2100) == 2816, "L(2100)");
    check(estimator.log2_count(4) == 512, "L(4)");
    check(estimator.log2_count(1) == 0, "L(1)");
    check(estimator.log2_count(3) == 256 + 150, "L(3)");
    check(estimator.log2_count(65535) == 15 * 256 + 244, "L(65535)");
  endtask

  task automatic check_examples();
    nyl_trk_estimator estimator;
    nyl_trk_page_t page;
    nyl_trk_cpl_t cpl;
    nyl_trk_ctx_t word;
    bit write;
    int offsets[7] = '{-19, -13, -6, 0, 6, 13, 19};
    int e10[7] = '{2, 3, 6, 18, 47, 130, 290};
    int e01[7] = '{210, 95, 37, 14, 5, 1, 0};
    int z10[7] = '{0, 0, 864, 785, 709, 621, 540};
    int z01[7] = '{571, 645, 726, 801, 876, 0, 0};

    estimator = new();

    // Hard read, context sigma
    page = '0;
    page.job = make_job(1, 128, -3);
    page.job.tag = 8'd33;
    page.job.ctx = 8'd7;
    page.n0 = 16'd16500;
    page.n1 = 16'd16268;
    page.e10[3] = 16'd9;
    page.e01[3] = 16'd41;
    estimator.run(page, good(example_context(-40)), cpl, word, write);
    check(estimator.z10[3] == 836 && estimator.z01[3] == 719, "hard example z values");
    check_record("hard example", cpl, TrkUpdated, 9, 41, 59, -14);
    check(cpl.tag == 33 && cpl.ctx == 7, "hard example tag and context");
    check(write && word.offset == -12'sd14 && word.pages == 14'd6, "hard example word");
    check(word.sigma == 10'd256 && word.gain == 3'd1 && word.max_step == 8'd128 &&
          word.lower == -8'sd100 && word.upper == 8'sd100, "hard example keeps fields");

    // Three planes, common-slope fit
    page = '0;
    page.job = make_job(3, 128, 6);
    page.job.soft_offset = {8'sd19, 8'sd13, 8'sd6, -8'sd6, -8'sd13, -8'sd19};
    page.n0 = 16'd16390;
    page.n1 = 16'd16378;
    foreach (e10[level]) begin
      page.e10[level] = TrkCountW'(e10[level]);
      page.e01[level] = TrkCountW'(e01[level]);
    end
    estimator.run(page, good(example_context(100)), cpl, word, write);
    foreach (offsets[level]) begin
      check(estimator.z10[level] == z10[level], $sformatf("fit example z10[%0d] %0d", level,
                                                          estimator.z10[level]));
      check(estimator.z01[level] == z01[level], $sformatf("fit example z01[%0d] %0d", level,
                                                          estimator.z01[level]));
    end
    check(estimator.fitted, "fit example takes the fit");
    check(estimator.fit_num == 248655 && estimator.fit_den == 19860, "fit example num and den");
    check(estimator.fit_numerator == -79440000 && estimator.fit_divisor == 6216375,
          "fit example N and D");
    check_record("fit example", cpl, TrkUpdated, 18, 14, -13, 92);

    // One-sided hard read
    page = '0;
    page.job = make_job(1, 128, 19);
    page.n0 = 16'd16384;
    page.n1 = 16'd16384;
    page.e01[3] = 16'd2100;
    estimator.run(page, good(example_context(300)), cpl, word, write);
    check_record("one-sided example", cpl, TrkOneSided, 0, 2100, 128, 366);
    check(write && word.offset == 12'sd366, "one-sided example writes");
  endtask

  // ===========================================================================
  // Estimator cases worked by hand
  // ===========================================================================

  task automatic check_cases();
    nyl_trk_estimator estimator;
    nyl_trk_page_t page;
    nyl_trk_page_t base;
    nyl_trk_cpl_t cpl;
    nyl_trk_ctx_t word;
    nyl_trk_ctx_t context_word;
    nyl_trk_ctx_rsp_t response;
    bit write;

    estimator = new();

    // Base page: two planes at -10, 0 and 10, n0 = n1 = 16384. L(40) = 1362,
    // so a count of 40 gives z = Z_TABLE[138] = 719, and a count of 9 gives
    // z = Z_TABLE[173] = 836.
    base = '0;
    base.job = make_job(2, 128, 0);
    base.job.soft_offset = {8'sd30, 8'sd10, 8'sd5, -8'sd5, -8'sd10, -8'sd30};
    base.job.tag = 8'd4;
    base.job.ctx = 8'd9;
    base.n0 = 16'd16384;
    base.n1 = 16'd16384;

    // One side of each kind at different levels: 10 at level 5 (z 719), 01 at
    // level 1 (z 836). dz = -117, E = 8 (10 - 10) + ((256 (-117) + 256) >> 9) = -58.
    page = base;
    page.e10[3] = 16'd2;
    page.e10[5] = 16'd40;
    page.e01[1] = 16'd9;
    page.e01[3] = 16'd3;
    estimator.run(page, good(example_context(0)), cpl, word, write);
    check(!estimator.fitted, "one side of each kind uses the context sigma");
    check_record("context sigma", cpl, TrkUpdated, 2, 3, -58, -29);

    // The same at context sigma 128: (128 (-117) + 256) >> 9 = -14720 >> 9 = -29
    context_word = example_context(0);
    context_word.sigma = 10'd128;
    estimator.run(page, good(context_word), cpl, word, write);
    check_record("context sigma 128", cpl, TrkUpdated, 2, 3, -29, -14);

    // Degenerate fit: 10 sides at levels 3 and 5 with equal counts give a
    // zero slope, so the context sigma is used with a = 3 and b = 1:
    // E = 8 (0 - 10) - 58 = -138, step (-138 + 1) >> 1 = -69.
    page = base;
    page.e10[3] = 16'd40;
    page.e10[5] = 16'd40;
    page.e01[1] = 16'd9;
    page.e01[3] = 16'd1;
    estimator.run(page, good(example_context(0)), cpl, word, write);
    check(!estimator.fitted && estimator.fit_num == 0, "degenerate fit");
    check_record("degenerate fit", cpl, TrkUpdated, 40, 1, -138, -69);

    // Below the minimum count on both sides
    page = base;
    page.e10[3] = 16'd3;
    page.e01[3] = 16'd3;
    page.e10[5] = 16'd3;
    page.e01[1] = 16'd3;
    estimator.run(page, good(example_context(77)), cpl, word, write);
    check_record("clean", cpl, TrkClean, 3, 3, 0, 77);
    check(!write, "clean writes nothing");

    // One kind only, not significant: L(16) + L(4) - L(16384) = 1024 + 512 -
    // 3584 < L(4). With n1 = 0 the page is clean as well.
    page = '0;
    page.job = make_job(1, 64, 0);
    page.n0 = 16'd16368;
    page.n1 = 16'd16;
    page.e10[3] = 16'd4;
    estimator.run(page, good(example_context(77)), cpl, word, write);
    check_record("one kind, not significant", cpl, TrkClean, 4, 0, 0, 77);
    page.n0 = 16'd16384;
    page.n1 = 16'd0;
    page.e10[3] = 16'd4000;
    estimator.run(page, good(example_context(77)), cpl, word, write);
    check_record("all zeros", cpl, TrkClean, 4000, 0, 0, 77);

    // One kind, just significant: L(64) + L(4) - L(16384) = 1536 + 512 - 3584
    // = -1536, below L(4) + 256. L(16384) + L(7) - L(16384) = 719 is below
    // L(4) + 256 = 768, and L(16384) + L(8) - L(16384) = 768 is one-sided.
    page.n0 = 16'd16384;
    page.n1 = 16'd64;
    page.e10[3] = 16'd4;
    estimator.run(page, good(example_context(77)), cpl, word, write);
    check_record("one kind, n1 64", cpl, TrkClean, 4, 0, 0, 77);
    page.n1 = 16'd16384;
    page.e10[3] = 16'd7;
    estimator.run(page, good(example_context(77)), cpl, word, write);
    check_record("one kind, below twice the minimum", cpl, TrkClean, 7, 0, 0, 77);
    page.e10[3] = 16'd8;
    estimator.run(page, good(example_context(0)), cpl, word, write);
    check_record("one kind, significant", cpl, TrkOneSided, 8, 0, -128, -64);

    // One-sided three-plane pages step beyond the outer levels, saturated
    page = '0;
    page.job = make_job(3, 64, 0);
    page.job.soft_offset = {8'sd127, 8'sd90, 8'sd60, -8'sd60, -8'sd90, -8'sd128};
    page.n0 = 16'd16384;
    page.n1 = 16'd16384;
    page.e10[6] = 16'd100;
    context_word = example_context(0);
    context_word.max_step = 8'd255;
    context_word.lower = -8'sd128;
    context_word.upper = 8'sd127;
    estimator.run(page, good(context_word), cpl, word, write);
    check_record("one-sided low, saturated", cpl, TrkOneSided, 0, 0, -2048, -255);
    page.e10[6] = 16'd0;
    page.e01[0] = 16'd100;
    estimator.run(page, good(context_word), cpl, word, write);
    check_record("one-sided high, saturated", cpl, TrkOneSided, 0, 0, 2047, 255);
    page.job.soft_offset = {8'sd127, 8'sd90, 8'sd60, -8'sd60, -8'sd90, -8'sd100};
    page.e01[0] = 16'd0;
    page.e10[5] = 16'd100;
    estimator.run(page, good(context_word), cpl, word, write);
    check_record("one-sided low", cpl, TrkOneSided, 0, 0, -1855, -255);

    // Update clear keeps the offset and gives the estimate
    page.job.update = 1'b0;
    estimator.run(page, good(context_word), cpl, word, write);
    check_record("one-sided, update clear", cpl, TrkNoUpdate, 0, 0, -1855, 0);
    check(!write, "NO_UPDATE writes nothing");

    // Status order: no context before parity, parity before clean
    page = base;
    response = good(example_context(5));
    response.valid = 1'b0;
    response.perr = 1'b1;
    estimator.run(page, response, cpl, word, write);
    check_record("invalid and parity", cpl, TrkNoContext, 0, 0, 0, 0);
    response.valid = 1'b1;
    estimator.run(page, response, cpl, word, write);
    check_record("parity, clean page", cpl, TrkParityError, 0, 0, 0, 0);
    page.input_error = 1'b1;
    estimator.run(page, response, cpl, word, write);
    check_record("input error", cpl, TrkInputError, 0, 0, 0, 0);
    page.aborted = 1'b1;
    estimator.run(page, good(example_context(5)), cpl, word, write);
    check_record("aborted", cpl, TrkAborted, 0, 0, 0, 0);
    check(!write, "aborted writes nothing");

    // Page count saturates
    page = base;
    page.e10[3] = 16'd40;
    page.e01[3] = 16'd40;
    context_word = example_context(0);
    context_word.pages = 14'd16383;
    estimator.run(page, good(context_word), cpl, word, write);
    check(write && word.pages == 14'd16383, "pages saturate at 16383");
    context_word.pages = 14'd16382;
    estimator.run(page, good(context_word), cpl, word, write);
    check(write && word.pages == 14'd16383, "pages count to 16383");
  endtask

  // ===========================================================================
  // Frame to lookup
  // ===========================================================================

  // The hard example of the algorithm specification as a frame of 128
  // columns: cells 0 to 16267 store 1, and 41 of them (cells 0 to 40) read
  // above the hard level. Of the cells storing 0, cells 16268 to 16276 read
  // below it. The lookup after the update gives -14/16, which rounds to -1.
  task automatic check_frame_to_lookup();
    nyl_trk_engine_model engine;
    nyl_trk_job_t job;
    nyl_trk_beat_t beats[$];
    nyl_trk_beat_t decoded;
    nyl_trk_beat_t plane;
    nyl_trk_page_t page;
    nyl_trk_cpl_t cpl;
    nyl_trk_dac_t offset;
    bit error;
    int position;

    for (int col = 0; col < 128; col++) begin
      decoded = '0;
      plane = '0;
      for (int lane = 0; lane < TrkLanes; lane++) begin
        position = col * TrkLanes + lane;
        decoded[lane] = position < 16268;
        plane[lane] = (position >= 41 && position < 16268) ||
                      (position >= 16268 && position < 16277);
      end
      beats.push_back(decoded);
      beats.push_back(plane);
    end

    engine = new();
    engine.context_write(7, example_context(-40));
    job = make_job(1, 128, -3);
    job.ctx = 8'd7;
    check(engine.submit(job, 8'd200) == TrkSubmitAccepted, "frame example submit");
    page = nyl_trk_count(job, beats);
    check(page.n0 == 16500 && page.n1 == 16268 && page.e10[3] == 9 && page.e01[3] == 41,
          "frame example counts");
    engine.frame(TrkFrameCounted, page);
    check(engine.complete(cpl), "frame example completes");
    check_record("frame example", cpl, TrkUpdated, 9, 41, 59, -14);
    check(engine.words[7].offset == -12'sd14 && engine.words[7].pages == 14'd6,
          "frame example context written");
    engine.lookup(7, offset, error);
    check(!error && offset == -8'sd1, "frame example lookup");

    // Counts of a short frame passed as counted still end INPUT_ERROR
    check(engine.submit(job, 8'd201) == TrkSubmitAccepted, "short frame submit");
    void'(beats.pop_back());
    engine.frame(TrkFrameCounted, nyl_trk_count(job, beats));
    check(engine.complete(cpl), "short frame completes");
    check_record("short frame", cpl, TrkInputError, 0, 0, 0, 0);
    check(engine.words[7].offset == -12'sd14, "short frame leaves the context");
  endtask

  // ===========================================================================
  // Update at every gain shift
  // ===========================================================================

  task automatic check_update();
    // Gain, difference and step, worked with the half added before the shift
    int cases[][3] = '{
      '{0, 37, 37}, '{0, -37, -37},
      '{1, 37, 19}, '{1, -37, -18}, '{1, 1, 1}, '{1, -1, 0},
      '{2, 37, 9}, '{2, -37, -9}, '{2, 6, 2}, '{2, -6, -1},
      '{3, 37, 5}, '{3, -37, -5}, '{3, 4, 1}, '{3, -4, 0}, '{3, -5, -1},
      '{4, 37, 2}, '{4, -37, -2}, '{4, 8, 1}, '{4, -8, 0},
      '{5, 37, 1}, '{5, -37, -1}, '{5, 15, 0}, '{5, -16, 0}, '{5, -17, -1},
      '{6, 37, 1}, '{6, -37, -1}, '{6, 31, 0}, '{6, -32, 0},
      '{7, 37, 0}, '{7, -37, 0}, '{7, 64, 1}, '{7, -64, 0}, '{7, -65, -1},
      '{7, 1000, 8}, '{7, -1000, -8}
    };
    nyl_trk_estimator estimator;
    nyl_trk_ctx_t context_word;
    nyl_trk_offset_t updated;

    estimator = new();
    context_word = example_context(200);
    context_word.max_step = 8'd255;
    context_word.lower = -8'sd128;
    context_word.upper = 8'sd127;
    foreach (cases[index]) begin
      context_word.gain = TrkGainW'(cases[index][0]);
      // Read offset 2 and estimate diff - 32 + 200 put the target at 200 + diff
      updated = estimator.next_offset(8'sd2, context_word, TrkOffsetW'(cases[index][1] + 168));
      check(updated == TrkOffsetW'(200 + cases[index][2]),
            $sformatf("gain %0d diff %0d: step %0d, expected %0d", cases[index][0],
                      cases[index][1], int'(updated) - 200, cases[index][2]));
    end

    // Step limit, then upper and lower limits, upper first
    context_word = example_context(0);
    context_word.max_step = 8'd10;
    check(estimator.next_offset(8'sd0, context_word, 12'sd100) == 12'sd10, "step limit up");
    check(estimator.next_offset(8'sd0, context_word, -12'sd100) == -12'sd10, "step limit down");
    context_word.max_step = 8'd128;
    context_word.upper = 8'sd2;
    context_word.offset = 12'sd30;
    check(estimator.next_offset(8'sd10, context_word, 12'sd0) == 12'sd32, "upper limit");
    context_word.lower = -8'sd1;
    context_word.offset = -12'sd10;
    context_word.gain = 3'd0;
    check(estimator.next_offset(-8'sd7, context_word, 12'sd0) == -12'sd16, "lower limit");
    context_word.lower = 8'sd5;
    check(estimator.next_offset(8'sd0, context_word, 12'sd0) == 12'sd80, "lower above upper");

    // Extremes of the target: 16 (-128) - 2048 from an offset of 2047
    context_word = example_context(2047);
    context_word.max_step = 8'd255;
    context_word.gain = 3'd0;
    context_word.lower = -8'sd128;
    context_word.upper = 8'sd127;
    check(estimator.next_offset(-8'sd128, context_word, -12'sd2048) == 12'sd1792,
          "largest step down");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    check_tail();
    check_planes();
    check_counts();
    check_submit();
    check_rounding();
    check_engine();
    check_tables();
    check_examples();
    check_cases();
    check_update();
    check_frame_to_lookup();
    if (errors != 0) $fatal(1, "test_trk_model: %0d of %0d checks failed", errors, checks);
    $display("test_trk_model: %0d checks passed", checks);
    $finish;
  end

endmodule
