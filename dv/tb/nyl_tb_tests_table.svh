// =============================================================================
// nyl_tb_tests_table.svh
// Code tables with bad entries or repeated columns
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

localparam int TableColumnMsb = 15;
localparam int TableShiftLsb = 0;
localparam int TableStride = 800;
localparam int TableRecords = 40;

// Loads a code with one entry replaced by the given word, or left unwritten
// when skip is set. Only the skipped entry keeps its old contents.
task automatic table_load(nyl_env env, int slot, nyl_code code, int entry, bit [15:0] data,
                          bit skip);
  env.write(reg_code_cfg(slot), env.header_word(code, 1'b0));
  for (int word = 0; word < 4; word++)
    env.write(reg_code_deg(slot, word), env.degree_word(code, word));
  env.write(RegCtAddr, {14'b0, 2'(slot), 16'b0});
  for (int index = 0; index < code.num_edges(); index++) begin
    if (index == entry && skip) begin
      env.write(RegCtAddr, {14'b0, 2'(slot), 6'b0, 10'(index + 1)});
    end else if (index == entry) begin
      env.write(RegCtData, {16'b0, data});
    end else begin
      env.write(RegCtData, {16'b0, 8'(code.edge_shift[index]), 8'(code.edge_column[index])});
    end
  end
  env.write(reg_code_cfg(slot), env.header_word(code, 1'b1));
  env.slot_code[slot] = code;
endtask

// A noisy job that the core must decode, so that it reads copy A
function automatic nyl_job table_dirty_job(nyl_env env, int slot, string label);
  nyl_job job;
  for (int tries = 0; tries < 20; tries++) begin
    job = env.make_job(slot, error_rate(env.main_code_name(), RateLow), 20, label);
    if (job.result.iterations != 0) break;
  end
  if (job.result.iterations == 0) fail($sformatf("%s: no job that needs decoding", label));
  return job;
endfunction

// A job on a table entry that holds bad data ends PARITY_ERROR on the copy
// that read it, with no output frame
task automatic table_expect_parity(nyl_env env, int slot, int memory, string label);
  nyl_job job;
  job = table_dirty_job(env, slot, label);
  job.expect_kind = ExpectParity;
  job.memory = memory;
  env.submit(job);
  env.send(job);
  env.wait_idle(label);
endtask

// An entry that was never written holds whatever the memory held, so the job
// may fail on either copy or decode with the random entry. It must complete
// within the limit with a status that fits, and a streamed frame may carry
// the pass flag only with a matching CRC. Returns the status.
task automatic table_unwritten_job(nyl_env env, int slot, string label, output int status);
  nyl_job job;
  nyl_out_frame frame;
  bit [31:0] head0;
  bit [31:0] head1;
  int memory;
  longint unsigned deadline;
  job = table_dirty_job(env, slot, label);
  env.board.stop();
  job.cfg.tag = env.alloc_tag();
  env.stage(job);
  env.write(RegSubmit, {24'b0, 8'(job.cfg.tag)});
  env.send(job);

  // Completion, within the frame and limit of a slow decode
  deadline = cycle + longint'(job.beats.size()) +
      longint'(job.cfg.limit + 2) * longint'(job.code.iteration_length + 200) + 2000;
  head0 = '0;
  while (!head0[31] && cycle < deadline) env.read(RegCplHead0, head0);
  if (!head0[31]) begin
    fail($sformatf("%s: no completion by cycle %0d", label, deadline));
    status = -1;
    env.board.polling = 1'b1;
    return;
  end
  env.read(RegCplHead1, head1);
  env.write(RegCplPop, 32'h1);
  status = int'(head0[10:8]);
  memory = int'(head0[14:12]);
  note($sformatf("%s: tag %0d status %0d memory %0d iterations %0d", label, head0[7:0], status,
                 memory, head0[23:16]));
  if (int'(head0[7:0]) != job.cfg.tag)
    fail($sformatf("%s: completion of tag %0d, expected %0d", label, head0[7:0], job.cfg.tag));

  // Status, memory and frame
  case (status)
    int'(DecParityError): begin
      if (memory != MemCopyA && memory != MemCopyB)
        fail($sformatf("%s: PARITY_ERROR names memory %0d, not a code table copy", label, memory));
    end
    int'(DecSuccess), int'(DecCrcFail), int'(DecLimit), int'(DecStall): begin
      if (memory != 0) fail($sformatf("%s: memory %0d with status %0d", label, memory, status));
      env.wait_cycles(int'(job.code.info_cols()) + 50);
      frame = (env.sink.frames.size() != 0) ? env.sink.frames.pop_front() : null;
      if (frame == null || frame.tid != job.cfg.tag) begin
        fail($sformatf("%s: no output frame for status %0d", label, status));
      end else begin
        if (frame.beats.size() != job.code.info_cols())
          fail($sformatf("%s: frame of %0d beats", label, frame.beats.size()));
        if (frame.pass != (status == int'(DecSuccess)))
          fail($sformatf("%s: pass flag %0d with status %0d", label, frame.pass, status));
        if (frame.pass && !stream_crc_ok(job.code.z, frame.beats))
          fail($sformatf("%s: pass flag with a CRC that does not match", label));
      end
    end
    default: fail($sformatf("%s: status %0d", label, status));
  endcase
  env.wait_cycles(50);
  if (env.sink.frames.size() != 0)
    fail($sformatf("%s: %0d output frames left over", label, env.sink.frames.size()));
  env.sink.frames.delete();
  env.board.polling = 1'b1;
endtask

// =============================================================================
// table_entries
// =============================================================================

// Entries outside the code and entries never written since reset, each
// followed by good jobs on slot 0. Slots 1 to 3 are untouched before their
// unwritten entry is loaded.
task automatic test_table_entries(nyl_env env);
  nyl_code code;
  int entry;
  int column;
  int statuses[$];
  nyl_fault_t faults[$];
  code = env.code(env.main_code_name());
  env.load_code(0, code);
  random_pacing(env);
  good_jobs(env, 2, "before bad entries");

  // Entries that read past the code, in both copies, caught by the walk
  entry = int'(env.random.next() % code.num_edges());
  table_load(env, 0, code, entry, {8'(code.edge_shift[entry]), 8'(code.cols)}, 1'b0);
  note($sformatf("entry %0d names column %0d, the code has %0d", entry, code.cols, code.cols));
  table_expect_parity(env, 0, MemCopyB, "column at the column count");
  env.load_code(0, code);
  good_jobs(env, 2, "after a column at the column count");

  entry = int'(env.random.next() % code.num_edges());
  table_load(env, 0, code, entry, {8'(code.edge_shift[entry]), 8'd255}, 1'b0);
  note($sformatf("entry %0d names column 255", entry));
  table_expect_parity(env, 0, MemCopyB, "column outside the bank");
  env.load_code(0, code);
  good_jobs(env, 2, "after a column outside the bank");

  if (code.z < 256) begin
    entry = int'(env.random.next() % code.num_edges());
    table_load(env, 0, code, entry, {8'(code.z), 8'(code.edge_column[entry])}, 1'b0);
    note($sformatf("entry %0d has shift %0d", entry, code.z));
    table_expect_parity(env, 0, MemCopyB, "shift at Z");
    env.load_code(0, code);
    good_jobs(env, 2, "after a shift at Z");
  end else begin
    note("shift check skipped: every 8-bit shift is below Z = 256");
  end

  // Copy A alone past the code, caught by the scheduler. The column's top bit
  // and a shift bit are flipped together, so the parity still holds.
  entry = -1;
  for (int tries = 0; tries < 1000 && entry < 0; tries++) begin
    int pick;
    pick = int'(env.random.next() % code.num_edges());
    column = code.edge_column[pick];
    if (column < 128 && column + 128 >= code.cols) entry = pick;
  end
  if (entry < 0) begin
    fail("no entry whose column leaves the code with its top bit set");
  end else begin
    faults.push_back(fault_at(FaultCopyA, entry, TableColumnMsb));
    faults.push_back(fault_at(FaultCopyA, entry, TableShiftLsb));
    apply_faults(env, faults);
    note($sformatf("copy A entry %0d names column %0d", entry, column + 128));
    table_expect_parity(env, 0, MemCopyA, "copy A column outside the code");
    env.load_code(0, code);
    good_jobs(env, 2, "after a copy A column outside the code");
  end

  // One entry never written, in each unused slot
  for (int slot = 1; slot < 4; slot++) begin
    int status;
    entry = int'(env.random.next() % code.num_edges());
    table_load(env, slot, code, entry, '0, 1'b1);
    note($sformatf("slot %0d entry %0d left unwritten", slot, entry));
    table_unwritten_job(env, slot, $sformatf("unwritten entry %0d in slot %0d", entry, slot),
                        status);
    statuses.push_back(status);
    good_jobs(env, 2, "after an unwritten entry");
  end
  note($sformatf("unwritten entries ended with statuses %p", statuses));
endtask

// =============================================================================
// repeat_columns
// =============================================================================

// Noisy job on a slot with the model outcome
function automatic nyl_job repeat_job(nyl_env env, int slot, real rate, int limit, int stall_window,
                                      bit ed_enable, string label);
  nyl_job job;
  job = env.new_job(slot);
  job.cfg.limit = limit;
  job.cfg.stall_window = stall_window;
  job.cfg.ed_enable = ed_enable;
  job.cfg.threshold = '{12, 20, 28, 36};
  job.label = label;
  env.add_noise(job, rate);
  env.predict(job);
  return job;
endfunction

// Codewords of the main code with repeated columns (a row that closes on a
// repeated column the next row opens on, a parity entry held three times, a
// cancelling pair and an adjacent repeat), against the model, mixed with jobs
// on the plain code. The model must give clean, corrected, miscorrected,
// LIMIT and STALL outcomes on the repeated code, or the test fails.
task automatic test_repeat_columns(nyl_env env);
  nyl_code base;
  nyl_code code;
  nyl_job jobs[$];
  nyl_job job;
  string name;
  int found[string];
  string required[$];
  string outcome;
  int tries;
  longint unsigned useful;
  longint unsigned post_writes;
  longint unsigned sign_writes;
  longint unsigned mag_writes;
  bit [31:0] perf[7];

  name = env.main_code_name();
  base = env.code(name);
  code = nyl_repeat_columns(base);
  if (code == null) begin
    fail($sformatf("repeated columns cannot be placed in code %s", name));
    return;
  end
  env.load_code(0, code);
  env.load_code(1, base);

  // Clean, with a good and a corrupted CRC
  job = env.new_job(0);
  job.label = "clean";
  env.add_flips(job, 0);
  env.predict(job);
  expect_model(job, DecSuccess, 0, 0);
  jobs.push_back(job);
  job = env.new_job(0, 1'b1);
  job.label = "clean with a corrupted CRC";
  env.add_flips(job, 0);
  env.predict(job);
  expect_model(job, DecCrcFail, 0, 0);
  jobs.push_back(job);

  // Hard reads at three error rates, early decision on every other job
  for (int level = 0; level < 3; level++)
    for (int index = 0; index < env.count(6); index++)
      jobs.push_back(repeat_job(env, 0, error_rate(name, nyl_rate_e'(level)), 20, 0,
                                env.ed_built && index % 2 == 1, "repeated columns"));

  // Soft reads
  if (env.soft_built) begin
    for (int index = 0; index < env.count(4); index++) begin
      job = env.new_job(0);
      job.cfg.planes = 2 + index % 2;
      job.label = $sformatf("repeated columns, %0d planes", job.cfg.planes);
      env.channel.set_raw_ber(1.6 * error_rate(name, RateHigh));
      env.channel.set_soft_spacing(0.3);
      env.channel.read(job.code, job.codeword, job.cfg.planes, job.beats);
      env.channel.llr_table(job.cfg.planes, 3.5, job.cfg.llr);
      env.predict(job);
      jobs.push_back(job);
    end
  end else begin
    note("soft reads skipped: the build has no soft input");
  end

  // Corrected to the codeword sent with a corrupted CRC
  tries = 0;
  do begin
    job = env.new_job(0, 1'b1);
    job.label = "repeated columns, corrupted CRC";
    env.add_flips(job, 1 + int'(env.random.next() % 4));
    env.predict(job);
    tries++;
  end while (tries < 20 && !(job.result.status == DecCrcFail && job.result.iterations > 0));
  jobs.push_back(job);

  // Failing codewords, stopped by short limits, by the stall window and at limit zero
  tries = 0;
  do begin
    job = repeat_job(env, 0, 2.5 * error_rate(name, RateHigh), 2 + tries % 3, 0, 1'b0,
                     "repeated columns, short limit");
    tries++;
  end while (tries < 20 && job.result.status != DecLimit);
  jobs.push_back(job);
  tries = 0;
  do begin
    job = repeat_job(env, 0, 2.5 * error_rate(name, RateHigh), 20, 1 + tries % 2,
                     env.ed_built && tries % 2 == 1, "repeated columns, stall window");
    tries++;
  end while (tries < 20 && job.result.status != DecStall);
  jobs.push_back(job);
  jobs.push_back(repeat_job(env, 0, error_rate(name, RateMid), 0, 0, 1'b0,
                            "repeated columns, limit zero"));

  // Outcomes the model gives on the repeated code
  foreach (jobs[index]) begin
    job = jobs[index];
    if (nyl_syndrome_weight(code, job.codeword) != 0)
      fail($sformatf("%s: encoded word has a nonzero syndrome on the repeated code", job.label));
    outcome = job.result.status.name();
    if (job.result.iterations == 0) outcome = {outcome, " at zero iterations"};
    found[outcome]++;
  end
  note($sformatf("model outcomes on the repeated code: %p", found));
  required = '{
      "DecSuccess",
      "DecCrcFail",
      "DecLimit",
      "DecStall",
      "DecSuccess at zero iterations",
      "DecCrcFail at zero iterations",
      "DecLimit at zero iterations"
  };
  foreach (required[index])
    if (!found.exists(required[index]))
      fail($sformatf("the model gives no %s outcome on the repeated code", required[index]));

  // Plain code between them
  for (int index = 0; index < env.count(4); index++)
    jobs.push_back(repeat_job(env, 1, error_rate(name, RateMid), 20, 0, 1'b0, "plain code"));

  // Shuffle
  for (int index = jobs.size() - 1; index > 0; index--) begin
    int other;
    other = int'(env.random.next() % (index + 1));
    job = jobs[index];
    jobs[index] = jobs[other];
    jobs[other] = job;
  end

  // Counts the model predicts
  foreach (jobs[index]) begin
    for (int visit = 0; visit < jobs[index].result.layer_visits; visit++)
      useful += longint'(jobs[index].code.degrees[visit%jobs[index].code.rows]);
    post_writes += longint'(jobs[index].result.posterior_writes);
    sign_writes += longint'(jobs[index].result.sign_writes);
    mag_writes += longint'(jobs[index].result.magnitude_writes);
  end

  env.write(RegPerfCtrl, 32'h1);
  for (int index = 0; index < jobs.size(); index += 8) begin
    nyl_job group[$];
    random_pacing(env);
    for (int member = index; member < index + 8 && member < jobs.size(); member++)
      group.push_back(jobs[member]);
    env.run_jobs(group);
  end
  env.wait_idle("repeated columns");

  // Counters against the model
  for (int index = 0; index < 7; index++) env.read(RegPerfBusy + 12'(4 * index), perf[index]);
  if (perf[1] != 32'(useful)) fail($sformatf("PERF_USEFUL %0d, model %0d", perf[1], useful));
  if (perf[3] != 32'(post_writes))
    fail($sformatf("PERF_POST_WR %0d, model %0d", perf[3], post_writes));
  if (perf[4] != 32'(sign_writes))
    fail($sformatf("PERF_SIGN_WR %0d, model %0d", perf[4], sign_writes));
  if (perf[5] != 32'(mag_writes))
    fail($sformatf("PERF_MAG_WR %0d, model %0d", perf[5], mag_writes));
  if (perf[6] != 32'(jobs.size()))
    fail($sformatf("PERF_JOBS %0d, expected %0d", perf[6], jobs.size()));
endtask
