// =============================================================================
// nyl_tb_tests_init.svh
// Code table clearing after reset
// =============================================================================

localparam int InitParityBit = 16;

typedef enum int {
  InitReadStatus = 0,
  InitSubmit     = 1,
  InitTableWrite = 2
} nyl_init_access_e;

// =============================================================================
// Helpers
// =============================================================================

// Reset with the poller parked, and the cycle count of the first edge after
// rst_n rises. Edge k of that count ends cycle k - 1 out of reset.
task automatic init_reset(nyl_env env, output longint unsigned first_edge);
  env.board.stop();
  assert_reset(env);
  env.wait_cycles(4);
  release_reset(env);
  @(posedge env.ctrl.clk);
  #0.1;
  first_edge = cycle;
endtask

// Returns just after edge k after the rise of rst_n, so that a transfer
// started now has its setup phase in cycle k and its first access cycle in
// cycle k + 1
task automatic init_wait_edge(nyl_env env, longint unsigned first_edge, int edge_index);
  if (cycle > first_edge + longint'(edge_index - 1))
    fail($sformatf("edge %0d after reset already passed", edge_index));
  while (cycle < first_edge + longint'(edge_index - 1)) begin
    @(posedge env.ctrl.clk);
    #0.1;
  end
endtask

// Code header and degrees of a slot, with the valid bit set
task automatic init_header(nyl_env env, int slot, nyl_code code);
  for (int word = 0; word < 4; word++)
    env.write(reg_code_deg(slot, word), env.degree_word(code, word));
  env.write(reg_code_cfg(slot), env.header_word(code, 1'b1));
  env.slot_code[slot] = code;
endtask

// One access of the chosen kind, checked against the clearing state in its
// deciding cycle
task automatic init_access(nyl_env env, nyl_init_access_e kind, bit clearing, int tag,
                           string where);
  bit [31:0] data;
  bit slverr;
  case (kind)
    InitReadStatus: begin
      env.apb.read(RegQueueStatus, data, slverr);
      if (slverr || data != {13'b0, clearing, 18'h2_0000})
        fail($sformatf("%s: QUEUE_STATUS 0x%08h with error %0d, expected 0x%08h", where, data,
                       slverr, {13'b0, clearing, 18'h2_0000}));
    end
    InitSubmit: begin
      env.apb.write(RegSubmit, {24'b0, 8'(tag)}, slverr);
      if (slverr != clearing)
        fail($sformatf("%s: submit %s", where, slverr ? "refused" : "accepted"));
      if (clearing) env.expect_err[ErrCtClearing] = 1'b1;
    end
    default: begin
      env.apb.write(RegCtData, 32'h0000_0101, slverr);
      if (slverr != clearing)
        fail($sformatf("%s: CT_DATA write %s", where, slverr ? "refused" : "accepted"));
      if (clearing) env.expect_err[ErrCtClearing] = 1'b1;
    end
  endcase
endtask

// CT_ADDR after CT_DATA writes, of which only the accepted ones step it
task automatic init_expect_entry(nyl_env env, int slot, int entry, string where);
  env.expect_read(RegCtAddr, '1, {14'b0, 2'(slot), 6'b0, 10'(entry)}, {where, ", CT_ADDR"});
endtask

// =============================================================================
// table_clear
// =============================================================================

// A code whose header is written and one of whose entries is not ends its job
// with a copy B table error, first on the power-up contents of the macros and
// then after a reset that left a good copy of the same entry in the table.
task automatic test_table_clear(nyl_env env);
  nyl_code code;
  longint unsigned first_edge;
  int entry;

  code = env.code(env.main_code_name());

  // Power-up contents
  for (int slot = 0; slot < 4; slot++) begin
    entry = int'(env.random.next() % code.num_edges());
    table_load(env, slot, code, entry, '0, 1'b1);
    note($sformatf("power-up, slot %0d entry %0d left unwritten", slot, entry));
    table_expect_parity(env, slot, MemCopyB, $sformatf("power-up, unwritten entry %0d", entry));
  end
  env.load_code(0, code);
  good_jobs(env, 2, "after unwritten entries at power-up");

  // The whole code decodes, then a reset, and the reload skips one entry
  for (int round = 0; round < 3; round++) begin
    int slot;
    slot = int'(env.random.next() % 4);
    entry = (round == 0) ? 0 : (round == 1) ? code.num_edges() - 1 :
        int'(env.random.next() % code.num_edges());
    env.load_code(slot, code);
    if (slot != 0) env.load_code(0, code);
    good_jobs(env, 1, "before reset");
    init_reset(env, first_edge);
    env.board.polling = 1'b1;
    env.set_irq_enable(2'b11);
    env.wait_table_clear();
    table_load(env, slot, code, entry, '0, 1'b1);
    note($sformatf("after reset, slot %0d entry %0d left unwritten", slot, entry));
    table_expect_parity(env, slot, MemCopyB, $sformatf("after reset, unwritten entry %0d",
                                                       entry));
    env.load_code(0, code);
    good_jobs(env, 1, "after an unwritten entry");
  end
endtask

// =============================================================================
// clear_timing
// =============================================================================

// Accesses during the clearing: in the first cycle out of reset, in the last
// cycle of the clearing and in the first cycle after it. Other registers keep
// working while the table clears.
task automatic test_clear_timing(nyl_env env);
  nyl_code code;
  nyl_job job;
  longint unsigned first_edge;
  bit [31:0] data;
  bit slverr;
  int value;

  code = env.code(env.main_code_name());
  env.load_code(0, code);
  good_jobs(env, 1, "before resets");

  // A transfer waiting through reset has its setup phase in cycle 1
  for (int kind = 0; kind < 3; kind++) begin
    string where;
    int tag;
    where = $sformatf("access %0d held through reset", kind);
    tag = env.alloc_tag();
    env.board.stop();
    assert_reset(env);
    fork
      init_access(env, nyl_init_access_e'(kind), 1'b1, tag, where);
      begin
        env.wait_cycles(3 + int'(env.random.next() % 4));
        release_reset(env);
      end
    join
    env.check_errors(where);
  end

  // Every other register works while the table clears
  value = $urandom;
  env.write(RegJobLlr0, value);
  env.expect_read(RegJobLlr0, '1, value, "JOB_LLR0 while clearing");
  env.write(RegCtAddr, {14'b0, 2'd2, 6'b0, 10'd7});
  init_access(env, InitTableWrite, 1'b1, 0, "CT_DATA while clearing");
  init_expect_entry(env, 2, 7, "CT_DATA while clearing");
  init_header(env, 1, code);
  env.expect_read(reg_code_cfg(1), '1, env.header_word(code, 1'b1), "CODE_CFG while clearing");
  env.write(RegPerfCtrl, 32'h1);
  env.expect_read(RegId, '1, IdValue, "ID while clearing");
  env.read(RegQueueStatus, data);
  if (!data[QueueCtClearing]) fail("clearing not shown after the accesses");
  env.check_errors("accesses while clearing");

  // Last cycle of the clearing and the first cycle after it
  for (int after = 0; after < 2; after++) begin
    for (int kind = 0; kind < 3; kind++) begin
      string where;
      int decide;
      int tag;
      decide = CtClearCycles + after;
      where = $sformatf("access %0d decided in cycle %0d", kind, decide);
      job = null;
      tag = env.alloc_tag();
      // The poller stays parked, so no transfer of its own delays the access
      init_reset(env, first_edge);
      if (kind == InitSubmit) begin
        // The code header is written while the table clears, so an accepted
        // job finds every entry cleared
        init_header(env, 0, code);
        job = table_dirty_job(env, 0, where);
        job.expect_kind = ExpectParity;
        job.memory = MemCopyB;
        job.cfg.tag = tag;
        env.stage(job);
      end
      if (kind == InitTableWrite) env.write(RegCtAddr, {14'b0, 2'd3, 6'b0, 10'd20});

      // A read decides in its setup cycle, a write in its first access cycle
      init_wait_edge(env, first_edge, (kind == InitReadStatus) ? decide : decide - 1);
      init_access(env, nyl_init_access_e'(kind), !after, tag, where);
      env.board.polling = 1'b1;
      if (kind == InitSubmit && after) begin
        job.submit_cycle = cycle;
        env.board.expect_job(job);
        env.send(job);
        env.wait_idle(where);
      end
      if (kind == InitTableWrite) init_expect_entry(env, 3, after ? 21 : 20, where);
      env.set_irq_enable(2'b11);
      env.check_errors(where);
    end
  end

  // The block decodes after the resets
  env.wait_table_clear();
  env.load_code(0, code);
  good_jobs(env, 3, "after the clearing");
  env.apb.read(RegQueueStatus, data, slverr);
  if (slverr || data[QueueCtClearing]) fail("clearing shown long after reset");
endtask

// =============================================================================
// copy_a_shift
// =============================================================================

// A copy A entry whose shift is raised by Z, with its parity kept, ends the
// job as a copy A table error. Copy B keeps the good entry, so the walk passes.
task automatic test_copy_a_shift(nyl_env env);
  nyl_code code;
  nyl_fault_t faults[$];
  int entry;
  int shift_bit;

  code = env.code(env.main_code_name());
  if (code.z >= 256) begin
    fail("copy_a_shift needs Z below 256, because every 8-bit shift is below 256");
    return;
  end
  shift_bit = $clog2(code.z);
  env.load_code(0, code);
  good_jobs(env, 1, "before the shift");
  for (int round = 0; round < 3; round++) begin
    faults.delete();
    entry = int'(env.random.next() % code.num_edges());
    faults.push_back(fault_at(FaultCopyA, entry, shift_bit));
    faults.push_back(fault_at(FaultCopyA, entry, InitParityBit));
    apply_faults(env, faults);
    note($sformatf("copy A entry %0d has shift %0d", entry, code.edge_shift[entry] + code.z));
    table_expect_parity(env, 0, MemCopyA, $sformatf("copy A shift at entry %0d", entry));
    env.load_code(0, code);
    good_jobs(env, 1, "after a copy A shift");
  end
endtask
