// =============================================================================
// nyl_tb_tests_boundary.svh
// Payload header rule and abort boundaries
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

localparam int CrcBits = 32;

// Inverse of a binary matrix over GF(2) by Gauss-Jordan elimination, rows
// held as bit vectors. Returns 0 when the matrix is singular.
function automatic bit binary_inverse(int size, bit [MaxRows-1:0] matrix[],
                                      output bit [MaxRows-1:0] inverse[]);
  bit [MaxRows-1:0] left [];
  bit [MaxRows-1:0] right[];
  bit [MaxRows-1:0] swap;
  int pivot;
  left  = new[size];
  right = new[size];
  for (int row = 0; row < size; row++) begin
    left[row] = matrix[row];
    right[row] = '0;
    right[row][row] = 1'b1;
  end
  for (int column = 0; column < size; column++) begin
    pivot = -1;
    for (int row = column; row < size; row++) if (pivot < 0 && left[row][column]) pivot = row;
    if (pivot < 0) return 1'b0;
    swap = left[pivot];
    left[pivot] = left[column];
    left[column] = swap;
    swap = right[pivot];
    right[pivot] = right[column];
    right[column] = swap;
    for (int row = 0; row < size; row++)
    if (row != column && left[row][column]) begin
      left[row]  ^= left[column];
      right[row] ^= right[column];
    end
  end
  inverse = right;
  return 1'b1;
endfunction

// Code with few information columns at the build's circulant size. Every
// row holds every information column at a random shift and identity
// circulants on the parity columns of an invertible binary matrix, so A^-1
// is that matrix's inverse in identity blocks. Rows have at least four
// nonzeros.
function automatic nyl_code narrow_code(nyl_env env, int rows, int info, string name);
  nyl_code code;
  bit [MaxRows-1:0] parity[];
  bit [MaxRows-1:0] inverse[];
  int degrees[];
  int columns[];
  int shifts[];
  int entry;
  bit found;
  parity = new[rows];
  found = 1'b0;
  for (int tries = 0; tries < 500 && !found; tries++) begin
    for (int row = 0; row < rows; row++) begin
      int weight;
      weight = ((info >= 2) ? 2 : 4 - info) + int'(env.random.next() % 2);
      parity[row] = '0;
      parity[row][row] = 1'b1;
      while ($countones(parity[row]) < weight) parity[row][env.random.next()%rows] = 1'b1;
    end
    found = binary_inverse(rows, parity, inverse);
  end
  if (!found) begin
    fail($sformatf("%s: no invertible parity part found", name));
    finish_test();
  end

  degrees = new[rows];
  entry = 0;
  for (int row = 0; row < rows; row++) begin
    degrees[row] = info + $countones(parity[row]);
    entry += degrees[row];
  end
  columns = new[entry];
  shifts  = new[entry];
  entry   = 0;
  for (int row = 0; row < rows; row++) begin
    for (int column = 0; column < info; column++) begin
      columns[entry] = column;
      shifts[entry]  = int'(env.random.next() % env.lanes);
      entry++;
    end
    for (int column = 0; column < rows; column++)
    if (parity[row][column]) begin
      columns[entry] = info + column;
      shifts[entry]  = 0;
      entry++;
    end
  end

  code = new();
  if (!code.set_table(env.lanes, rows, rows + info, degrees, columns, shifts)) begin
    fail($sformatf("%s rejected by the model: %s", name, code.error));
    finish_test();
  end
  code.name = name;
  code.ainv = new[rows * rows];
  for (int row = 0; row < rows; row++)
  for (int layer = 0; layer < rows; layer++)
  code.ainv[row*rows+layer] = inverse[row][layer] ? nyl_beat_t'(1) : '0;
  return code;
endfunction

// Job with an exact number of flips, checked to be a codeword before them
function automatic nyl_job narrow_job(nyl_env env, int slot, int flips, string label);
  nyl_job job;
  job = env.new_job(slot);
  if (nyl_syndrome_weight(job.code, job.codeword) != 0)
    fail($sformatf("%s: encoded word has a nonzero syndrome", job.code.name));
  job.label = label;
  env.add_flips(job, flips);
  env.predict(job);
  if (flips == 0 && (job.result.status != DecSuccess || !job.result.pass))
    fail($sformatf("model fails a clean word: %s", job.describe()));
  return job;
endfunction

// Hard read of the all-zero word, a codeword whose payload and CRC are zero
function automatic nyl_job zero_job(nyl_env env, int slot, string label);
  nyl_job job;
  bit word[];
  job = env.new_job(slot);
  word = new[job.code.n_bits()];
  foreach (word[position]) word[position] = 1'b0;
  job.codeword = word;
  job.true_info = 1'b0;
  job.label = label;
  job.cfg.planes = 1;
  nyl_bits_to_beats(job.code, word, 0, job.code.cols, job.beats);
  env.predict(job);
  return job;
endfunction

// Header word from fields
function automatic bit [31:0] header_fields(int rows, int cols, bit valid);
  return {valid, 15'b0, 8'(cols), 3'b0, 5'(rows)};
endfunction

// Every degree of a slot at four
task automatic minimum_degrees(nyl_env env, int slot);
  for (int word = 0; word < 4; word++) env.write(reg_code_deg(slot, word), 32'h0410_4104);
endtask

// Ports seen in one process, so cycles of APB and output events compare
class nyl_boundary_watch;
  int tag;
  bit running;
  bit access_open;
  longint abort_cycle = -1;
  longint beat_taken = -1;
  longint last_shown = -1;
  bit last_closing;
  bit last_pass;
  longint last_taken = -1;
  longint pushed = -1;
  longint irq_high = -1;
endclass

task automatic boundary_watch(nyl_env env, nyl_boundary_watch watch);
  virtual nyl_apb_if apb;
  virtual nyl_axis_if out;
  apb = env.apb.vif;
  out = env.sink.vif;
  watch.running = 1'b1;
  watch.access_open = 1'b0;
  while (watch.running) begin
    bit first;
    bit mine;
    @(posedge env.ctrl.clk);

    // First access cycle of an ABORT write
    first = apb.psel === 1'b1 && apb.penable === 1'b1 && !watch.access_open;
    if (first && watch.abort_cycle < 0 && apb.pwrite === 1'b1 && apb.paddr == RegAbort)
      watch.abort_cycle = longint'(cycle);
    watch.access_open = apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready !== 1'b1;

    // Output beats of the tag
    mine = out.tvalid === 1'b1 && int'(out.tid) == watch.tag;
    if (mine && out.tlast !== 1'b1 && out.tready === 1'b1 && watch.beat_taken < 0)
      watch.beat_taken = longint'(cycle);
    if (mine && out.tlast === 1'b1 && watch.last_shown < 0) begin
      watch.last_shown = longint'(cycle);
      watch.last_closing = out.tdata == '0 && out.tuser !== 1'b1;
      watch.last_pass = out.tuser === 1'b1;
    end
    if (mine && out.tlast === 1'b1 && out.tready === 1'b1 && watch.last_taken < 0)
      watch.last_taken = longint'(cycle);

    // Record hand-over and interrupt
    if (env.probe.vif.cpl_push === 1'b1 && int'(env.probe.vif.cpl_push_tag) == watch.tag &&
        watch.pushed < 0)
      watch.pushed = longint'(cycle);
    if (env.ctrl.irq === 1'b1 && watch.irq_high < 0) watch.irq_high = longint'(cycle);
  end
endtask

function automatic nyl_boundary_watch start_watch(nyl_env env, int tag);
  nyl_boundary_watch watch;
  watch = new();
  watch.tag = tag;
  fork
    boundary_watch(env, watch);
  join_none
  return watch;
endfunction

// The APB model, the sink and this watch must number cycles alike, or the
// exact abort judgement of the scoreboard would be off by one
function automatic void same_numbering(nyl_env env, nyl_boundary_watch watch, string where,
                                      bit shown_seen);
  if (longint'(env.abort_cycle) != watch.abort_cycle)
    fail($sformatf("%s: ABORT access cycle %0d in the APB model, %0d at the ports", where,
                   env.abort_cycle, watch.abort_cycle));
  if (shown_seen && watch.last_shown >= 0 && !watch.last_closing &&
      env.sink.last_shown[watch.tag] != watch.last_shown)
    fail($sformatf("%s: TLAST first shown in cycle %0d by the sink, %0d at the ports", where,
                   env.sink.last_shown[watch.tag], watch.last_shown));
endfunction

// The test drives m_axis_tready low from the next edge on. The sink may have
// written it in this time step already, and two writes in one step can lose
// the second, so the first write waits for the edge.
task automatic sink_manual(nyl_env env);
  env.sink.manual = 1'b1;
  @(posedge env.ctrl.clk);
  env.sink.vif.tready <= 1'b0;
endtask

// Wait until the output shows a beat of the tag, TLAST or not as asked
task automatic wait_beat_shown(nyl_env env, int tag, bit last);
  do @(posedge env.ctrl.clk);
  while (!(env.sink.shown_valid && env.sink.shown_tid == tag && env.sink.shown_last == last));
endtask

// =============================================================================
// code_payload
// =============================================================================

// A header whose information part holds no bit beyond the CRC is refused
// when it sets the valid bit, so at Z = 32 cols = rows + 1 is refused and
// cols = rows + 2 accepted. At larger Z both are accepted and decode.
task automatic test_code_payload(nyl_env env);
  nyl_code narrow;
  nyl_code single;
  nyl_job jobs[$];
  nyl_job job;
  int rows_list[3];
  int refusals;
  rows_list = '{4, 11, 20};
  refusals = 0;
  narrow = narrow_code(env, 4, 2, "two information columns");
  env.load_code(2, narrow);

  // Header writes on a free slot, degrees in range
  minimum_degrees(env, 1);
  foreach (rows_list[index]) begin
    for (int info = 1; info <= 2; info++) begin
      bit [31:0] cleared;
      bit slverr;
      bit refuse;
      string where;
      int rows;
      rows = rows_list[index];
      refuse = info * env.lanes <= CrcBits;
      where = $sformatf("header of %0d rows and %0d columns", rows, rows + info);
      cleared = header_fields(rows, rows + info, 1'b0);
      env.write(reg_code_cfg(1), cleared);
      env.apb.write(reg_code_cfg(1), header_fields(rows, rows + info, 1'b1), slverr);
      if (refuse) begin
        refusals++;
        if (!slverr) fail($sformatf("%s: valid bit accepted with no payload beyond the CRC", where));
        env.expect_err[ErrCodeHeader] = 1'b1;
        env.check_errors(where);
        env.expect_read(reg_code_cfg(1), 32'h8000_FF1F, cleared, {where, ", refused"});
        job = zero_job(env, 2, "all-zero word on a refused slot");
        job.cfg.code_slot = 1;
        env.submit_refused(job, env.alloc_tag(), ErrSubmitCode);
        env.check_errors({where, ", submit"});
      end else begin
        if (slverr) fail($sformatf("%s: valid bit refused at %0d lanes", where, env.lanes));
        env.check_errors(where);
        env.expect_read(reg_code_cfg(1), 32'h8000_FF1F, header_fields(rows, rows + info, 1'b1),
                        {where, ", accepted"});
      end
    end
  end
  env.write(reg_code_cfg(1), '0);
  note($sformatf("%0d headers refused at %0d lanes", refusals, env.lanes));
  if ((env.lanes <= CrcBits) != (refusals != 0))
    fail($sformatf("%0d refusals at %0d lanes", refusals, env.lanes));

  // A refused header on a valid slot changes nothing
  if (env.lanes <= CrcBits) begin
    env.write_refused(reg_code_cfg(2), header_fields(4, 5, 1'b1), ErrCodeHeader);
    env.check_errors("valid slot, header with no payload");
    env.expect_read(reg_code_cfg(2), 32'h8000_FF1F, env.header_word(narrow, 1'b1),
                    "valid slot after the refused header");
    for (int word = 0; word < 4; word++)
      env.expect_read(reg_code_deg(2, word), 32'h3FFF_FFFF, env.degree_word(narrow, word),
                      "degrees after the refused header");
  end

  // Jobs on the smallest payload each build takes, the all-zero word fails the CRC
  full_rate(env);
  jobs.push_back(narrow_job(env, 2, 0, "two information columns, clean"));
  jobs.push_back(narrow_job(env, 2, 2, "two information columns, two flips"));
  jobs.push_back(zero_job(env, 2, "two information columns, all-zero word"));
  if (env.lanes > CrcBits) begin
    single = narrow_code(env, 4, 1, "one information column");
    env.load_code(1, single);
    jobs.push_back(narrow_job(env, 1, 0, "one information column, clean"));
    jobs.push_back(narrow_job(env, 1, 2, "one information column, two flips"));
    jobs.push_back(zero_job(env, 1, "one information column, all-zero word"));
  end
  foreach (jobs[index]) begin
    job = jobs[index];
    if (!job.true_info && (job.result.status != DecCrcFail || job.result.pass))
      fail($sformatf("model passes the all-zero word: %s", job.describe()));
  end
  env.run_jobs(jobs);
  env.wait_idle("smallest payloads");
endtask

// =============================================================================
// abort_boundary
// =============================================================================

// The output holds the first beat of a frame and takes it in the cycle lead
// cycles after the first access cycle of an ABORT, so it takes the second
// beat in that same cycle. With two information columns the second beat is
// the TLAST beat, and the abort is too late for a lead of zero or less and
// closes the frame early after one beat otherwise. With three, the second
// beat is a data beat, which is shown when it is taken in or before the
// access cycle, and the close follows it.
task automatic boundary_round(nyl_env env, int slot, int lead, ref int late, ref int early);
  nyl_job job;
  nyl_boundary_watch watch;
  string where;
  bit too_late;
  int info;
  info = env.slot_code[slot].info_cols();
  where = $sformatf("%0d columns, first beat taken %0d cycles after the abort", info, lead);
  too_late = info == 2 && lead <= 0;
  job = narrow_job(env, slot, 1, where);
  if (too_late) begin
    env.expect_err[ErrLateAbort] = 1'b1;
  end else begin
    job.expect_kind = ExpectAborted;
    job.early_beats = (info > 2 && lead <= 0) ? 2 : 1;
    job.early_slack = 0;
  end

  env.board.stop();
  sink_manual(env);
  env.submit(job);
  env.send(job);
  wait_beat_shown(env, job.cfg.tag, 1'b0);
  env.wait_cycles(3);
  watch = start_watch(env, job.cfg.tag);

  // The access cycle is the third edge from here
  fork
    env.abort(job.cfg.tag);
    begin
      repeat (lead + 2) @(posedge env.ctrl.clk);
      env.sink.vif.tready <= 1'b1;
      @(posedge env.ctrl.clk);
      env.sink.vif.tready <= 1'b0;
    end
  join
  job.abort_cycle = longint'(env.abort_cycle);
  env.wait_cycles(6);

  // Alignment reached at the ports
  if (watch.abort_cycle < 0 || watch.beat_taken < 0)
    fail($sformatf("%s: abort access %0d, beat taken %0d", where, watch.abort_cycle,
                   watch.beat_taken));
  else if (watch.beat_taken - watch.abort_cycle != lead)
    fail($sformatf("%s: alignment not reached, beat taken in cycle %0d, access cycle %0d", where,
                   watch.beat_taken, watch.abort_cycle));

  // What the output shows next, while the sink holds it
  if (info > 2 && lead <= 0) begin
    if (watch.last_shown >= 0)
      fail($sformatf("%s: TLAST shown in cycle %0d instead of the second data beat", where,
                     watch.last_shown));
    early++;
  end else if (watch.last_shown < 0) begin
    fail($sformatf("%s: no TLAST beat shown", where));
  end else if (too_late) begin
    if (watch.last_closing || watch.last_shown != watch.beat_taken + 1)
      fail($sformatf("%s: TLAST beat %s first shown in cycle %0d, expected the full beat in %0d",
                     where, watch.last_closing ? "closing" : "full", watch.last_shown,
                     watch.beat_taken + 1));
    else if (watch.abort_cycle < watch.last_shown - 1)
      fail($sformatf("%s: abort access %0d before the TLAST take in %0d", where,
                     watch.abort_cycle, watch.last_shown - 1));
    late++;
  end else begin
    if (!watch.last_closing)
      fail($sformatf("%s: full TLAST beat shown in cycle %0d after an abort in time", where,
                     watch.last_shown));
    early++;
  end
  same_numbering(env, watch, where, 1'b1);
  if (watch.last_taken >= 0) fail($sformatf("%s: TLAST beat taken while held", where));

  // Release and judge the frame, record and sticky bits
  env.sink.manual = 1'b0;
  env.board.polling = 1'b1;
  env.wait_idle(where);
  watch.running = 1'b0;
  env.check_errors(where);
endtask

// The TLAST beat is held and then taken so that its record is pushed around
// the access cycle of an ABORT. An abort before the push cycle is too late
// and sets LATE_ABORT, one in it or after it finds the job DONE and sets
// ABORT_MISS. The decode status and full frame stand in both cases.
task automatic push_round(nyl_env env, int offset, int latency, ref int misses, ref int lates,
                          ref bit [4:0] seen);
  nyl_job job;
  nyl_boundary_watch watch;
  string where;
  longint distance;
  where = $sformatf("record due %0d cycles after the abort", offset);
  job = narrow_job(env, 0, 1, where);
  env.board.stop();
  sink_manual(env);
  env.submit(job);
  env.send(job);
  wait_beat_shown(env, job.cfg.tag, 1'b0);
  env.sink.vif.tready <= 1'b1;
  @(posedge env.ctrl.clk);
  env.sink.vif.tready <= 1'b0;
  wait_beat_shown(env, job.cfg.tag, 1'b1);
  env.wait_cycles(3);
  watch = start_watch(env, job.cfg.tag);

  // The TLAST beat is taken latency cycles before the push it causes, and
  // the access cycle is the third edge after the abort starts
  fork
    begin
      repeat (latency) @(posedge env.ctrl.clk);
      env.abort(job.cfg.tag);
    end
    begin
      repeat (2 + offset) @(posedge env.ctrl.clk);
      env.sink.vif.tready <= 1'b1;
      @(posedge env.ctrl.clk);
      env.sink.vif.tready <= 1'b0;
    end
  join
  job.abort_cycle = longint'(env.abort_cycle);
  env.wait_cycles(6);
  same_numbering(env, watch, where, 1'b0);
  if (watch.pushed < 0 || watch.abort_cycle < 0) begin
    fail($sformatf("%s: push %0d, abort access %0d", where, watch.pushed, watch.abort_cycle));
  end else begin
    distance = watch.pushed - watch.abort_cycle;
    note($sformatf("%s: record pushed %0d cycles after the access cycle", where, distance));
    if (distance >= -2 && distance <= 2) seen[distance+2] = 1'b1;
    if (distance <= 0) begin
      env.expect_err[ErrAbortMiss] = 1'b1;
      misses++;
    end else begin
      env.expect_err[ErrLateAbort] = 1'b1;
      lates++;
    end
  end
  env.sink.manual = 1'b0;
  env.board.polling = 1'b1;
  env.wait_idle(where);
  watch.running = 1'b0;
  env.check_errors(where);
endtask

// Cycles from the TLAST beat taken to its record pushed, with no abort
task automatic push_latency(nyl_env env, output int latency);
  nyl_job job;
  nyl_boundary_watch watch;
  job = narrow_job(env, 0, 1, "push latency");
  env.board.stop();
  sink_manual(env);
  env.submit(job);
  env.send(job);
  wait_beat_shown(env, job.cfg.tag, 1'b0);
  watch = start_watch(env, job.cfg.tag);
  env.sink.vif.tready <= 1'b1;
  env.wait_cycles(20);
  env.sink.manual = 1'b0;
  latency = int'(watch.pushed - watch.last_taken);
  note($sformatf("record pushed %0d cycles after the TLAST beat is taken", latency));
  if (watch.pushed < 0 || watch.last_taken < 0 || latency < 0 || latency > 16) begin
    fail($sformatf("push latency: TLAST taken %0d, pushed %0d", watch.last_taken, watch.pushed));
    latency = 0;
  end
  watch.running = 1'b0;
  env.board.polling = 1'b1;
  env.wait_idle("push latency");
endtask

task automatic test_abort_boundary(nyl_env env);
  nyl_code code;
  nyl_job jobs[$];
  int late;
  int early;
  int misses;
  int lates;
  int latency;
  bit [4:0] seen;
  code = narrow_code(env, 4, 2, "two information columns");
  env.load_code(0, code);
  env.load_code(1, narrow_code(env, 5, 3, "three information columns"));
  full_rate(env);

  // Abort against the TLAST take, then against a data beat
  for (int lead = -2; lead <= 2; lead++) boundary_round(env, 0, lead, late, early);
  if (late != 3 || early != 2) fail($sformatf("%0d aborts too late, %0d in time", late, early));
  for (int lead = -1; lead <= 1; lead++) boundary_round(env, 1, lead, late, early);
  note($sformatf("%0d aborts too late, %0d in time", late, early));

  // Abort against the record push
  push_latency(env, latency);
  seen = '0;
  for (int offset = -2; offset <= 2; offset++) push_round(env, offset, latency, misses, lates, seen);
  note($sformatf("%0d aborts found the job done, %0d too late", misses, lates));
  if (seen[3:1] != 3'b111)
    fail($sformatf("push not reached one cycle before, in and after the access cycle (%b)",
                   seen));

  // Jobs decode afterwards
  for (int index = 0; index < 4; index++)
    jobs.push_back(narrow_job(env, 0, index, "after the boundary aborts"));
  env.run_jobs(jobs);
  env.wait_idle("after the boundary aborts");
endtask

// =============================================================================
// abort_held
// =============================================================================

// Sixteen records fill the completion queue and the next job streams its
// frame and waits with its record. An ABORT of it is too late, but
// LATE_ABORT is set only when a pop lets the record in. A second round pops
// first and aborts right after, which finds the job DONE or too late by the
// push cycle. Every ABORT write completes without pslverr.
task automatic held_round(nyl_env env, bit pop_first);
  nyl_job jobs[$];
  nyl_job job;
  nyl_boundary_watch watch;
  bit [31:0] head0;
  bit [31:0] head1;
  bit [31:0] data;
  longint unsigned seen;
  string where;
  where = pop_first ? "pop, then abort of the held record" : "abort of the held record";
  env.board.stop();
  for (int index = 0; index < CplDepth; index++)
    jobs.push_back(narrow_job(env, 0, index % 3, "filling the completion queue"));
  env.run_jobs(jobs);
  wait_records(env, CplDepth, 0);
  job = narrow_job(env, 0, 2, where);
  env.submit(job);
  env.send(job);
  while (!(env.sink.frames.size() != 0 && env.sink.frames[$].tid == job.cfg.tag))
    @(posedge env.ctrl.clk);
  env.wait_cycles(40);

  // The record waits, from the ports
  env.check_queue_status(1, CplDepth, {where, ", before"});
  env.check_errors({where, ", before"});
  watch = start_watch(env, job.cfg.tag);

  if (!pop_first) begin
    env.abort(job.cfg.tag);
    env.wait_cycles(40);
    env.check_queue_status(1, CplDepth, {where, ", after the abort"});
    env.check_errors({where, ", after the abort"});
    pop_and_check(env);
  end else begin
    env.read(RegCplHead0, head0);
    seen = cycle;
    env.read(RegCplHead1, head1);
    env.write(RegCplPop, $urandom);
    env.abort(job.cfg.tag);
    env.board.check(head0, head1, seen);
  end
  job.abort_cycle = longint'(env.abort_cycle);
  while (watch.pushed < 0) @(posedge env.ctrl.clk);
  env.wait_cycles(4);

  // Set by the push when the abort came first, a miss otherwise
  env.read(RegErrStatus, data);
  if (watch.pushed > watch.abort_cycle) begin
    env.expect_err[ErrLateAbort] = 1'b1;
    if (watch.irq_high >= 0 && watch.irq_high <= watch.pushed)
      fail($sformatf("%s: irq high in cycle %0d, record pushed in %0d", where, watch.irq_high,
                     watch.pushed));
  end else begin
    env.expect_err[ErrAbortMiss] = 1'b1;
  end
  if (watch.irq_high < 0) fail($sformatf("%s: irq low after the sticky bit", where));
  note($sformatf("%s: access cycle %0d, push %0d, irq %0d, ERR_STATUS %s", where,
                 watch.abort_cycle, watch.pushed, watch.irq_high, err_names(data)));
  watch.running = 1'b0;
  env.board.polling = 1'b1;
  env.wait_idle(where);
  env.check_errors(where);
endtask

task automatic test_abort_held(nyl_env env);
  nyl_code code;
  nyl_job job;
  code = narrow_code(env, 4, 2, "two information columns");
  env.load_code(0, code);
  full_rate(env);

  // The interrupt shows the error cause alone
  env.set_irq_enable(2'b10);
  held_round(env, 1'b0);
  held_round(env, 1'b1);

  // Aborts that find nothing, and one of a job still queued
  env.abort_all();
  env.expect_err[ErrAbortMiss] = 1'b1;
  env.check_errors("abort all with nothing outstanding");
  env.abort(env.alloc_tag());
  env.expect_err[ErrAbortMiss] = 1'b1;
  env.check_errors("abort of an unknown tag");
  job = narrow_job(env, 0, 1, "aborted while queued");
  job.expect_kind = ExpectAborted;
  env.submit(job);
  env.abort(job.cfg.tag);
  env.fenced[job.cfg.tag] = 1'b1;
  env.wait_idle("aborted while queued");
  env.abort(job.cfg.tag);
  env.expect_err[ErrAbortMiss] = 1'b1;
  env.check_errors("abort of a completed job");
  env.release_tag(job.cfg.tag);
  env.set_irq_enable(2'b11);
endtask
