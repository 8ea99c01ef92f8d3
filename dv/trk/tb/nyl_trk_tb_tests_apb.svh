// =============================================================================
// nyl_trk_tb_tests_apb.svh
// APB transfers abandoned after their setup phase
// =============================================================================

// =============================================================================
// Register snapshot
// =============================================================================

localparam bit [11:0] AbandonReadRegs[16] = '{
    TrkRegJobCfg,
    TrkRegJobLevel,
    TrkRegJobSoft0,
    TrkRegJobSoft1,
    TrkRegQueueStatus,
    TrkRegCplHead0,
    TrkRegCplHead1,
    TrkRegCplHead2,
    TrkRegIrqStatus,
    TrkRegIrqEnable,
    TrkRegErrStatus,
    TrkRegCtxStatus,
    TrkRegCtxWdata0,
    TrkRegCtxWdata1,
    TrkRegCtxRdata0,
    TrkRegCtxRdata1
};

task automatic read_snapshot(nyl_trk_env env, output bit [31:0] values[16]);
  for (int index = 0; index < 16; index++) env.reg_read(AbandonReadRegs[index], values[index]);
endtask

// =============================================================================
// Setup phases without an access phase
// =============================================================================

// One setup phase dropped after a cycle, then every register against the
// snapshot and no record pushed
task automatic abandon_check(nyl_trk_env env, bit write, bit [11:0] addr, bit [31:0] data,
                             bit [3:0] strb, string name, const ref bit [31:0] baseline[16]);
  bit [31:0] current[16];
  int pushes;
  pushes = push_log.size();
  env.apb.setup_only(write, addr, data, strb);
  env.wait_cycles(24);
  read_snapshot(env, current);
  for (int index = 0; index < 16; index++)
  if (current[index] !== baseline[index])
    fail($sformatf("abandoned %s: register 0x%03h reads 0x%08h, expected 0x%08h", name,
                   AbandonReadRegs[index], current[index], baseline[index]));
  if (push_log.size() != pushes) fail($sformatf("abandoned %s: a record was pushed", name));
endtask

// Every write is one that would change the engine's state if it completed:
// staged fields, a submit that would be accepted, an abort with a job queued,
// a pop with a record waiting, interrupt enables, a clear of a set error bit,
// context commands, context write data, and accesses that would be refused as
// bad. Nothing may change, so every register reads as before and the queued
// job later completes with its own status.
task automatic test_apb_abandon(nyl_trk_env env);
  nyl_trk_job_t job;
  nyl_trk_tb_job finished;
  nyl_trk_tb_job waiting;
  nyl_trk_tb_job refused;
  nyl_trk_beat_t finished_beats[$];
  nyl_trk_beat_t waiting_beats[$];
  bit [31:0] baseline[16];

  init_contexts(env, 0, 3);

  // One record waiting, one job queued without its frame
  job = env.random_job(0, 1, 4);
  env.random_page(job, 4, finished_beats);
  env.submit(job, env.new_tag(), finished);
  env.send(finished, finished_beats);
  wait_records(env, 1);
  job = env.random_job(1, 3, 6);
  env.random_page(job, 4, waiting_beats);
  env.submit(job, env.new_tag(), waiting);
  if (waiting == null) begin
    fail("job to hold in the queue was refused");
    return;
  end

  // SUBMIT_TAG set for a clear to act on, known enables and write data
  env.fw.get();
  env.submit_staged(job, int'(waiting.job.tag), refused);
  env.fw.put();
  env.reg_write(TrkRegIrqEnable, 32'h1);
  env.reg_write(TrkRegCtxWdata0, 32'h1357_9BDF);
  env.reg_write(TrkRegCtxWdata1, 32'h2468_ACE0);
  env.wait_cycles(8);
  read_snapshot(env, baseline);

  abandon_check(env, 1'b1, TrkRegJobCfg, ~baseline[0], 4'hF, "JOB_CFG", baseline);
  abandon_check(env, 1'b1, TrkRegJobLevel, ~baseline[1], 4'hF, "JOB_LEVEL", baseline);
  abandon_check(env, 1'b1, TrkRegJobSoft0, ~baseline[2], 4'hF, "JOB_SOFT0", baseline);
  abandon_check(env, 1'b1, TrkRegJobSoft1, ~baseline[3], 4'hF, "JOB_SOFT1", baseline);
  abandon_check(env, 1'b1, TrkRegSubmit, 32'(env.new_tag()), 4'hF, "SUBMIT", baseline);
  abandon_check(env, 1'b1, TrkRegAbort, 32'h0, 4'hF, "ABORT", baseline);
  abandon_check(env, 1'b1, TrkRegCplPop, 32'h0, 4'hF, "CPL_POP", baseline);
  abandon_check(env, 1'b1, TrkRegIrqEnable, 32'h2, 4'hF, "IRQ_ENABLE", baseline);
  abandon_check(env, 1'b1, TrkRegErrStatus, 32'hFFFF_FFFF, 4'hF, "ERR_STATUS", baseline);
  abandon_check(env, 1'b1, TrkRegCtxCmd, 32'h0000_0009, 4'hF, "CTX_CMD read", baseline);
  abandon_check(env, 1'b1, TrkRegCtxCmd, 32'h0000_010A, 4'hF, "CTX_CMD write", baseline);
  abandon_check(env, 1'b1, TrkRegCtxWdata0, 32'h0ECA_8642, 4'hF, "CTX_WDATA0", baseline);
  abandon_check(env, 1'b1, TrkRegCtxWdata1, 32'h1DB9_7531, 4'hF, "CTX_WDATA1", baseline);
  abandon_check(env, 1'b1, TrkRegId, 32'h0, 4'hF, "ID write", baseline);
  abandon_check(env, 1'b1, TrkRegJobCfg, ~baseline[0], 4'h3, "JOB_CFG with two strobes",
                baseline);
  abandon_check(env, 1'b1, 12'h0FC, 32'h0, 4'hF, "unmapped write", baseline);
  abandon_check(env, 1'b0, 12'h0FC, 32'h0, 4'h0, "unmapped read", baseline);
  abandon_check(env, 1'b0, TrkRegCplHead0, 32'h0, 4'h0, "CPL_HEAD0 read", baseline);
  note("18 abandoned setup phases changed nothing");

  // The queued job was not aborted
  env.send(waiting, waiting_beats);
  env.drain();
  env.check_errors();
endtask
