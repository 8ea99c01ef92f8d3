// =============================================================================
// nyl_tb_tests_table.svh
// Code tables with bad or unwritten entries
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
