// =============================================================================
// test_model.sv
// Self-check of the reference model
// =============================================================================

module test_model;

  timeunit 1ns; timeprecision 1ps;

  import nyl_model_pkg::*;

  int errors = 0;
  int checks = 0;
  string cases_dir = "dv/tests/cases";
  // Codes made here rather than read from the case folder
  nyl_code made_codes[string];

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("FAIL %s", message);
    end
  endfunction

  function automatic nyl_code load_case(string name);
    nyl_code code;
    if (made_codes.exists(name)) return made_codes[name];
    code = new();
    if (!code.load({cases_dir, "/", name, ".code"}, {cases_dir, "/", name, ".ainv"}))
      $fatal(1, "cannot load code %s from %s", name, cases_dir);
    return code;
  endfunction

  // ===========================================================================
  // Outcome rules
  // ===========================================================================

  // Status, iterations and count from the recorded unsatisfied-check history
  function automatic void check_outcome(string label, nyl_job_cfg cfg, nyl_result result);
    nyl_decode_status_e expected;
    int best;
    int stall_count;
    int iterations;
    int unsat;
    expected = DecLimit;
    iterations = 0;
    unsat = result.initial_unsat;
    best = result.initial_unsat;
    stall_count = 0;
    if (result.initial_unsat == 0 || result.converged) begin
      check(result.status inside {DecSuccess, DecCrcFail}, {label, " converged status"});
      check(result.unsat == 0, {label, " converged count"});
      check(result.iteration_unsat.size() == result.iterations - (result.iterations > 0), {
            label, " converged history"});
      return;
    end
    foreach (result.iteration_unsat[index]) begin
      iterations = index + 1;
      unsat = result.iteration_unsat[index];
      if (iterations == cfg.limit) break;
      if (unsat < best) begin
        best = unsat;
        stall_count = 0;
      end else begin
        stall_count++;
      end
      if (cfg.stall_window != 0 && stall_count == cfg.stall_window) begin
        expected = DecStall;
        break;
      end
    end
    check(iterations == cfg.limit || expected == DecStall, {label, " stopped early"});
    check(result.status == expected, $sformatf(
          "%s status %s, expected %s", label, result.status.name(), expected.name()));
    check(result.iterations == iterations, $sformatf(
          "%s iterations %0d, expected %0d", label, result.iterations, iterations));
    check(result.unsat == unsat, $sformatf("%s count %0d, expected %0d", label, result.unsat, unsat
          ));
    check(!result.pass, {label, " pass flag"});
  endfunction

  // Write counts of a job without early decision
  function automatic void check_full_writes(string label, nyl_code code, nyl_result result);
    int unsigned lanes;
    lanes = 0;
    for (int visit = 0; visit < result.layer_visits; visit++) begin
      lanes += code.degrees[visit%code.rows] * code.z;
    end
    check(result.posterior_writes == lanes, {label, " posterior writes"});
    check(result.sign_writes == lanes, {label, " sign writes"});
    check(result.magnitude_writes == result.layer_visits * code.z, {label, " magnitude writes"});
  endfunction

  // ===========================================================================
  // CRC
  // ===========================================================================

  task automatic test_crc();
    byte unsigned data[$];
    string text;
    text = "123456789";
    for (int index = 0; index < text.len(); index++) data.push_back(text.getc(index));
    check(nyl_crc32(data) == 32'hCBF4_3926, "CRC-32 check value");
    data.delete();
    check(nyl_crc32(data) == 32'h0000_0000, "CRC-32 of nothing");
  endtask

  // ===========================================================================
  // Encoder
  // ===========================================================================

  task automatic test_encoder(string name, int count, int unsigned seed);
    nyl_code code;
    nyl_encoder encoder;
    nyl_random random;
    byte unsigned payload[$];
    byte unsigned decoded[$];
    bit codeword[];
    nyl_beat_t info[$];
    code = load_case(name);
    encoder = new();
    random = new(seed);
    for (int index = 0; index < count; index++) begin
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, index % 4 == 3, codeword);
      encoder.info_beats(code, codeword, info);
      nyl_beats_to_bytes(code, info, decoded);
      check(nyl_syndrome_weight(code, codeword) == 0, $sformatf(
            "%s codeword %0d syndrome", name, index));
      check(nyl_crc_matches(code, info) == (index % 4 != 3), $sformatf(
            "%s codeword %0d CRC", name, index));
      check(decoded[0:payload.size()-1] == payload, $sformatf("%s codeword %0d payload", name, index
            ));
    end
    codeword[code.k_bits()] = !codeword[code.k_bits()];
    check(nyl_syndrome_weight(code, codeword) != 0, {name, " parity error seen"});
  endtask

  // ===========================================================================
  // NAND page
  // ===========================================================================

  task automatic test_page(string name, real ber, int unsigned seed);
    nyl_code code;
    nyl_nand page;
    bit codeword[];
    nyl_beat_t beats[$];
    nyl_beat_t column[3];
    int errors_seen;
    int bin_errors;
    real expected;
    real spread;
    byte llr[NumLlr];
    code = load_case(name);
    page = new(seed);
    page.set_raw_ber(ber);
    check(page.raw_ber() > 0.999 * ber && page.raw_ber() < 1.001 * ber, "raw error rate solved");
    codeword = new[code.n_bits()];
    foreach (codeword[position]) codeword[position] = position % 3 == 1;
    page.read(code, codeword, 3, beats);
    check(beats.size() == code.cols * 3, "three-plane frame length");

    // Hard errors, and every lane reads as the bin of its voltage
    errors_seen = 0;
    bin_errors = 0;
    for (int col = 0; col < code.cols; col++) begin
      for (int plane = 0; plane < 3; plane++) column[plane] = beats[col*3+plane];
      for (int lane = 0; lane < code.z; lane++) begin
        errors_seen += int'(column[0][lane] != codeword[col*code.z+lane]);
        bin_errors += int'({column[2][lane], column[1][lane], column[0][lane]} !=
                           page.bin_index(page.bin_of(page.voltage[col*code.z+lane])));
      end
    end
    expected = ber * code.n_bits();
    spread   = 5.0 * $sqrt(expected);
    check(errors_seen > expected - spread && errors_seen < expected + spread, $sformatf(
          "%0d raw errors, expected about %.0f", errors_seen, expected));
    check(bin_errors == 0, "sensed planes match the voltage bins");

    // Gray-coded bins, plane 0 reads 1 below the hard level
    for (int bin = 0; bin < NumBins; bin++) begin
      check(page.bin_index(bin)[0] == (bin < NumBins / 2), $sformatf("bin %0d hard plane", bin));
      if (bin > 0)
        check($countones(page.bin_index(bin) ^ page.bin_index(bin - 1)) == 1, $sformatf(
              "bins %0d and %0d differ in one plane", bin - 1, bin));
      for (int other = 0; other < bin; other++)
        check(page.bin_index(bin) != page.bin_index(other), $sformatf(
              "bins %0d and %0d read alike", other, bin));
    end

    // Table signs and order follow the bins
    page.llr_table(3, 4.0, llr);
    for (int bin = 1; bin < NumBins; bin++)
      check(llr[page.bin_index(bin)] >= llr[page.bin_index(bin-1)], $sformatf(
            "soft LLR table %p rises with the voltage", llr));
    check(llr[page.bin_index(3)] < 0 && llr[page.bin_index(4)] > 0, $sformatf(
          "soft LLR table %p signs", llr));
    page.llr_table(2, 4.0, llr);
    check(llr[1] < llr[3] && llr[3] < 0 && llr[2] > 0 && llr[0] > llr[2], $sformatf(
          "two-plane LLR table %p", llr));
    page.llr_table(1, 4.0, llr);
    check(llr[0] > 0 && llr[1] == -llr[0], $sformatf("hard LLR table %p", llr));
  endtask

  // ===========================================================================
  // Clean codewords
  // ===========================================================================

  task automatic test_clean(string name, int unsigned seed);
    nyl_code code;
    nyl_encoder encoder;
    nyl_nand page;
    nyl_random random;
    nyl_ref_decoder decoder;
    nyl_job_cfg cfg;
    nyl_result result;
    byte unsigned payload[$];
    bit codeword[];
    nyl_beat_t beats[$];
    nyl_beat_t info[$];
    code = load_case(name);
    encoder = new();
    page = new(seed);
    random = new(seed);
    decoder = new();
    cfg = new();
    random.fill_bytes(code.payload_bytes(), payload);

    // Clean arrival
    encoder.encode(code, payload, 1'b0, codeword);
    encoder.info_beats(code, codeword, info);
    page.set_distributions(1.0, 0.01, -1.0, 0.01);
    page.read(code, codeword, 1, beats);
    result = decoder.decode(code, cfg, beats);
    check(
        result.status == DecSuccess && result.pass && result.iterations == 0 &&
              result.unsat == 0 && result.initial_unsat == 0,
        {name, " clean ", result.describe()});
    check(result.payload == info, {name, " clean payload"});
    check(result.posterior_writes == 0 && result.sign_writes == 0 && result.magnitude_writes == 0, {
          name, " clean writes"});

    // Clean with the iteration limit at zero
    cfg.limit = 0;
    result = decoder.decode(code, cfg, beats);
    check(result.status == DecSuccess && result.iterations == 0, {name, " clean at limit zero"});

    // Valid codeword with a wrong CRC
    cfg.limit = 20;
    encoder.encode(code, payload, 1'b1, codeword);
    page.read(code, codeword, 1, beats);
    result = decoder.decode(code, cfg, beats);
    check(result.status == DecCrcFail && !result.pass && result.iterations == 0, {
          name, " crafted ", result.describe()});

    // All-zero LLR input
    foreach (cfg.llr[index]) cfg.llr[index] = 0;
    result = decoder.decode(code, cfg, beats);
    check(result.status == DecCrcFail && result.iterations == 0 && !result.pass, {
          name, " zero LLR ", result.describe()});

    // Frame of the wrong length
    beats.push_back('0);
    result = decoder.decode(code, cfg, beats);
    check(result.status == DecInputError, {name, " long frame"});
  endtask

  // ===========================================================================
  // Noisy codewords
  // ===========================================================================

  task automatic test_noisy(string name, int count, real ber, int planes, bit ed_enable,
                            int stall_window, int unsigned seed);
    nyl_code code;
    nyl_encoder encoder;
    nyl_nand page;
    nyl_random random;
    nyl_ref_decoder decoder;
    nyl_job_cfg cfg;
    nyl_result result;
    byte unsigned payload[$];
    bit codeword[];
    nyl_beat_t beats[$];
    nyl_beat_t info[$];
    bit input_hard[];
    bit [2:0] table_index;
    string label;
    int outcomes[nyl_decode_status_e];
    string summary;
    int iterations;
    code = load_case(name);
    encoder = new();
    page = new(seed);
    random = new(seed + 1);
    decoder = new();
    cfg = new();
    cfg.planes = planes;
    cfg.offset = 1;
    cfg.limit = 12;
    cfg.stall_window = stall_window;
    cfg.ed_enable = ed_enable;
    cfg.threshold = '{24, 28, 32, 40};
    page.set_raw_ber(ber);
    page.llr_table(planes, 3.0, cfg.llr);
    iterations = 0;

    for (int index = 0; index < count; index++) begin
      label = $sformatf("%s ber %g planes %0d ed %0d codeword %0d", name, ber, planes, ed_enable,
                        index);
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, 1'b0, codeword);
      encoder.info_beats(code, codeword, info);
      page.read(code, codeword, planes, beats);
      result = decoder.decode(code, cfg, beats);
      outcomes[result.status]++;
      iterations += result.iterations;

      // Initial count against the independent syndrome
      input_hard = new[code.n_bits()];
      foreach (input_hard[position]) begin
        table_index = 0;
        for (int plane = 0; plane < planes; plane++) begin
          table_index[plane] = beats[(position/code.z)*planes+plane][position%code.z];
        end
        input_hard[position] = cfg.llr[table_index] < 0;
      end
      check(result.initial_unsat == nyl_syndrome_weight(code, input_hard), {label, " initial"});

      // Success invariant
      if (result.status == DecSuccess) begin
        check(result.pass, {label, " pass flag"});
        check(nyl_syndrome_weight(code, result.hard) == 0, {label, " syndrome"});
        check(nyl_crc_matches(code, result.payload), {label, " CRC"});
        check(result.payload == info, {label, " payload differs from the codeword sent"});
      end
      check(result.status != DecCrcFail, {label, " miscorrection"});
      check_outcome(label, cfg, result);
      if (!ed_enable) check_full_writes(label, code, result);
      check(result.magnitude_writes == result.layer_visits * code.z, {label, " magnitude writes"});
    end
    summary = "";
    foreach (outcomes[status])
      summary = {summary, $sformatf(" %s %0d", status.name(), outcomes[status])};
    $display("%-14s ber %.4f planes %0d ed %0d stall %0d: %0d codewords,%s, %.2f iterations", name,
             ber, planes, ed_enable, stall_window, count, summary, real'(iterations) / count);
  endtask

  // Early decision against the plain decoder on the same inputs
  task automatic test_write_cut(string name, int count, real ber, int unsigned seed);
    nyl_code code;
    nyl_encoder encoder;
    nyl_nand page;
    nyl_random random;
    nyl_ref_decoder decoder;
    nyl_job_cfg plain;
    nyl_job_cfg early;
    nyl_result plain_result;
    nyl_result early_result;
    byte unsigned payload[$];
    bit codeword[];
    nyl_beat_t beats[$];
    int unsigned plain_writes;
    int unsigned early_writes;
    code = load_case(name);
    encoder = new();
    page = new(seed);
    random = new(seed + 1);
    decoder = new();
    plain = new();
    plain.limit = 12;
    plain.set_hard_llr(8);
    early = new();
    early.limit = 12;
    early.set_hard_llr(8);
    early.ed_enable = 1'b1;
    early.threshold = '{24, 28, 32, 40};
    page.set_raw_ber(ber);
    plain_writes = 0;
    early_writes = 0;
    for (int index = 0; index < count; index++) begin
      random.fill_bytes(code.payload_bytes(), payload);
      encoder.encode(code, payload, 1'b0, codeword);
      page.read(code, codeword, 1, beats);
      plain_result = decoder.decode(code, plain, beats);
      early_result = decoder.decode(code, early, beats);
      plain_writes += plain_result.posterior_writes + plain_result.sign_writes;
      early_writes += early_result.posterior_writes + early_result.sign_writes;
      check(
          early_result.posterior_writes <= early_result.layer_visits * code.degrees[0] * code.z
            || code.degrees[0] != code.degrees[code.rows-1],
          $sformatf("%s codeword %0d early-decision writes", name, index));
    end
    $display("%-14s ber %.4f early decision keeps %.1f %% of posterior and sign writes", name, ber,
             100.0 * early_writes / plain_writes);
  endtask

  // ===========================================================================
  // Hand-worked layer update
  // ===========================================================================

  // Z = 4, two layers of three edges, offset 2, early decision at threshold 30
  // One hand-worked layer visit against its expected state and write counts
  // Three planes, offset 2 and early decision, for the layers worked by hand
  function automatic nyl_job_cfg hand_config(int threshold[NumThresholds]);
    nyl_job_cfg cfg;
    cfg = new();
    cfg.planes = 3;
    cfg.llr = '{20, -3, 9, -14, 2, -31, 40, -128};
    cfg.offset = 2;
    cfg.ed_enable = 1'b1;
    cfg.threshold = threshold;
    return cfg;
  endfunction

  function automatic void check_visit(nyl_ref_decoder decoder, int visit, int expected[16],
                                      bit expected_frozen[16], int unsat, bit clean,
                                      int posterior_writes, int sign_writes, int magnitude_writes);
    foreach (expected[position]) begin
      check(int'(decoder.posterior[position]) == expected[position], $sformatf(
            "visit %0d posterior %0d is %0d", visit, position, decoder.posterior[position]));
      check(decoder.frozen[position] == expected_frozen[position], $sformatf(
            "visit %0d frozen %0d", visit, position));
    end
    check(decoder.visit_unsat == unsat && decoder.visit_clean == clean, $sformatf(
          "visit %0d count and clean flag", visit));
    check(
        decoder.posterior_writes == posterior_writes && decoder.sign_writes == sign_writes &&
              decoder.magnitude_writes == magnitude_writes,
        $sformatf("visit %0d writes", visit));
  endfunction

  task automatic test_layer_update();
    nyl_code code;
    nyl_ref_decoder decoder;
    nyl_job_cfg cfg;
    nyl_result result;
    nyl_beat_t beats[$];
    int expected[16];
    bit expected_frozen[16];

    code = new();
    decoder = new();
    check(code.set_table(4, 2, 4, '{3, 3}, '{0, 1, 2, 1, 2, 3}, '{0, 1, 3, 0, 0, 2}),
          "hand code table");
    cfg = hand_config('{30, 30, 30, 30});

    // Table indices: column 0 lanes 0 to 7 in order, column 2 6 0 5 2, column 3 all 0
    beats = '{
        256'b1010,
        256'b1100,
        256'b0000,
        256'b1010,
        256'b1100,
        256'b1111,
        256'b0100,
        256'b1001,
        256'b0101,
        256'b0000,
        256'b0000,
        256'b0000
    };
    void'(decoder.start(code, cfg, beats));
    expected = '{20, -3, 9, -14, 2, -31, 40, -127, 40, 20, -31, 9, 20, 20, 20, 20};
    foreach (expected[position])
      check(int'(decoder.posterior[position]) == expected[position], $sformatf(
            "initial posterior %0d is %0d", position, decoder.posterior[position]));
    check(decoder.initial_syndrome() == 6, "initial count");

    // Layer 0, first visit
    decoder.visit(0, 1);
    expected = '{13, 26, -9, -14, 14, -24, 39, -120, 39, 13, -31, -9, 20, 20, 20, 20};
    expected_frozen = '{10: 1'b1, default: 1'b0};
    check_visit(decoder, 1, expected, expected_frozen, 3, 1'b0, 12, 12, 4);

    // Layer 0 again, old messages subtracted
    decoder.visit(0, 1);
    expected_frozen = '{6: 1'b1, 7: 1'b1, 8: 1'b1, 10: 1'b1, default: 1'b0};
    check_visit(decoder, 2, expected, expected_frozen, 0, 1'b1, 23, 24, 8);

    // Layer 1, first visit, with freezes and releases
    decoder.visit(1, 1);
    expected = '{13, 26, -9, -14, 32, -13, 39, -120, 39, -5, -31, -27, -9, 27, 32, 9};
    expected_frozen = '{4: 1'b1, 7: 1'b1, 8: 1'b1, 14: 1'b1, default: 1'b0};
    check_visit(decoder, 3, expected, expected_frozen, 2, 1'b0, 33, 36, 12);

    // Layer 0 in iteration 2, with a release, new freezes and a flip
    decoder.visit(0, 2);
    expected = '{27, 26, 9, -43, 32, -27, 39, -120, 39, -5, -43, -27, -9, 27, 32, 9};
    expected_frozen = '{
        3: 1'b1,
        4: 1'b1,
        6: 1'b1,
        8: 1'b1,
        10: 1'b1,
        14: 1'b1,
        default: 1'b0
    };
    check_visit(decoder, 4, expected, expected_frozen, 1, 1'b0, 43, 48, 16);

    // Layer 0 again, a frozen lane whose applied bit is already clear writes no sign
    decoder.visit(0, 2);
    expected_frozen[7] = 1'b1;
    check_visit(decoder, 5, expected, expected_frozen, 0, 1'b1, 50, 58, 20);

    // Iteration limit zero
    cfg.limit = 0;
    result = decoder.decode(code, cfg, beats);
    check(
        result.status == DecLimit && result.iterations == 0 && result.unsat == 6 &&
              !result.pass && result.layer_visits == 0,
        {"limit zero ", result.describe()});
  endtask

  // ===========================================================================
  // Repeated columns
  // ===========================================================================

  // Z = 4, layer 0 holds column 0 at shifts 0 and 2, layer 1 a cancelling pair
  // of column 3. Offset 2, early decision at threshold 30 in iteration 1 and 10
  // later. Every edge reads before any writes, the last write of a bit wins, and
  // the write pass decides on the frozen bit as read. In visit 5 bit 1 keeps
  // the unfrozen write of edge 2 after edge 0 froze it, and in visits 4 and 5
  // one edge releases a frozen bit while the other is masked.
  task automatic test_repeated_update();
    nyl_code code;
    nyl_ref_decoder decoder;
    nyl_job_cfg cfg;
    nyl_beat_t beats[$];
    int expected[16];
    bit expected_frozen[16];

    code = new();
    decoder = new();
    check(code.set_table(4, 2, 4, '{3, 4}, '{0, 1, 0, 1, 2, 3, 3}, '{0, 1, 2, 0, 0, 1, 1}),
          "repeated column table");
    cfg = hand_config('{30, 10, 10, 10});

    // Table indices: column 0 7 7 7 3, column 1 2 7 2 1, column 2 7 4 2 1, column 3 0 6 7 2
    beats = '{
        256'b1111,
        256'b1111,
        256'b0111,
        256'b1010,
        256'b0111,
        256'b0010,
        256'b1001,
        256'b0101,
        256'b0011,
        256'b0100,
        256'b1110,
        256'b0110
    };
    void'(decoder.start(code, cfg, beats));
    expected = '{-127, -127, -127, -14, 9, -127, 9, -3, -127, 2, 9, -3, 20, 40, -127, 9};
    foreach (expected[position])
      check(int'(decoder.posterior[position]) == expected[position], $sformatf(
            "repeated column initial posterior %0d is %0d", position, decoder.posterior[position]));
    check(decoder.initial_syndrome() == 4, "repeated column initial count");

    // Layer 0, first visit
    decoder.visit(0, 1);
    expected = '{-126, -127, -98, -21, 21, -98, 21, 26, -127, 2, 9, -3, 20, 40, -127, 9};
    expected_frozen = '{1: 1'b1, default: 1'b0};
    check_visit(decoder, 1, expected, expected_frozen, 2, 1'b0, 12, 12, 4);

    // Layer 0 again
    decoder.visit(0, 1);
    expected_frozen = '{0: 1'b1, 1: 1'b1, default: 1'b0};
    check_visit(decoder, 2, expected, expected_frozen, 1, 1'b0, 22, 24, 8);

    // Layer 1, the pair of column 3 cancels in the check
    decoder.visit(1, 1);
    expected = '{-126, -127, -98, -21, -8, -98, 28, 25, -108, -27, 16, 15, 19, 21, -127, 16};
    check_visit(decoder, 3, expected, expected_frozen, 3, 1'b0, 38, 40, 12);

    // Layer 0 in iteration 2
    decoder.visit(0, 2);
    expected[3] = -28;
    expected_frozen = '{3: 1'b1, 6: 1'b1, 7: 1'b1, default: 1'b0};
    check_visit(decoder, 4, expected, expected_frozen, 2, 1'b0, 48, 50, 16);

    decoder.visit(0, 2);
    expected[0] = -127;
    expected[1] = -109;
    expected[4] = 9;
    expected_frozen = '{0: 1'b1, 6: 1'b1, 7: 1'b1, default: 1'b0};
    check_visit(decoder, 5, expected, expected_frozen, 2, 1'b0, 57, 62, 20);
  endtask

  // Main small code with repeated columns in every row
  task automatic make_repeated_code();
    nyl_code base;
    nyl_code code;
    int repeats;
    base = load_case("small");
    code = nyl_repeat_columns(base);
    if (code == null) $fatal(1, "small code: repeated columns cannot be placed");
    repeats = 0;
    for (int layer = 0; layer < code.rows; layer++)
      for (int column = 0; column < code.cols; column++)
        repeats += int'(nyl_column_entries(code, layer, column) > 1);
    check(repeats == code.rows + 1, $sformatf("small_repeat has %0d repeated columns", repeats));
    check(code.num_edges() == base.num_edges() + 8, "small_repeat entry count");
    made_codes["small_repeat"] = code;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    void'($value$plusargs("cases=%s", cases_dir));
    test_crc();
    test_layer_update();
    test_encoder("small", 40, 1);
    test_encoder("small_hazard", 40, 2);
    test_encoder("hazard", 8, 3);
    test_encoder("default", 8, 4);
    test_page("default", 0.01, 21);
    test_clean("small", 5);
    test_clean("default", 6);
    test_noisy("small", 40, 0.02, 1, 1'b0, 0, 7);
    test_noisy("small", 40, 0.02, 1, 1'b1, 3, 8);
    test_noisy("small", 40, 0.04, 3, 1'b0, 2, 9);
    test_noisy("small_hazard", 20, 0.02, 1, 1'b1, 2, 14);
    test_noisy("default", 6, 0.004, 1, 1'b0, 0, 10);
    test_noisy("default", 6, 0.004, 1, 1'b1, 0, 11);
    test_noisy("default", 4, 0.009, 3, 1'b1, 3, 12);
    test_write_cut("default", 4, 0.004, 13);
    test_repeated_update();
    make_repeated_code();
    test_encoder("small_repeat", 40, 31);
    test_noisy("small_repeat", 40, 0.01, 1, 1'b0, 0, 32);
    test_noisy("small_repeat", 40, 0.01, 1, 1'b1, 3, 33);
    test_noisy("small_repeat", 40, 0.03, 3, 1'b0, 2, 34);
    if (errors != 0) $fatal(1, "test_model: %0d of %0d checks failed", errors, checks);
    $display("test_model: all %0d checks passed", checks);
    $finish;
  end

endmodule
