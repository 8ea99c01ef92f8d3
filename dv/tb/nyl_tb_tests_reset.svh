// =============================================================================
// nyl_tb_tests_reset.svh
// Reset in mid-traffic
// =============================================================================

typedef enum int {
  ResetInLoad,
  ResetInDecode,
  ResetInOutput,
  ResetInAbort,
  ResetInJobQueueFull,
  ResetInCplQueueFull,
  ResetInCodeWrite
} nyl_reset_point_e;

// The first entries of a code, leaving the slot half written
task automatic load_part(nyl_env env, int slot, nyl_code code, int entries);
  env.write(reg_code_cfg(slot), env.header_word(code, 1'b0));
  for (int word = 0; word < 4; word++)
    env.write(reg_code_deg(slot, word), env.degree_word(code, word));
  env.write(RegCtAddr, {14'b0, 2'(slot), 16'b0});
  for (int index = 0; index < entries && index < code.num_edges(); index++)
    env.write(RegCtData, {16'b0, 8'(code.edge_shift[index]), 8'(code.edge_column[index])});
endtask

// Every reset value a firmware can read
task automatic check_reset_state(nyl_env env, string where);
  env.check_queue_status(0, 0, where);
  for (int slot = 0; slot < NumSlots; slot++)
    env.expect_read(reg_code_cfg(slot), 32'h8000_0000, '0, {where, ", code slot valid bit"});
  env.expect_read(RegCplHead0, '1, '0, {where, ", CPL_HEAD0"});
  env.expect_read(RegCplHead1, '1, '0, {where, ", CPL_HEAD1"});
  env.expect_read(RegIrqEnable, 32'h3, '0, {where, ", IRQ_ENABLE"});
  env.expect_read(RegErrStatus, '1, '0, {where, ", ERR_STATUS"});
  env.expect_read(RegJobCfg, 32'h000F_FFFF, '0, {where, ", JOB_CFG"});
  env.expect_read(RegJobLlr0, '1, '0, {where, ", JOB_LLR0"});
  env.expect_read(RegJobLlr1, '1, '0, {where, ", JOB_LLR1"});
  env.expect_read(RegJobThr, 32'h7F7F_7F7F, '0, {where, ", JOB_THR"});
  for (int index = 0; index < 7; index++)
    env.expect_read(RegPerfBusy + 12'(4 * index), '1, '0, {where, ", performance counter"});
  if (env.ctrl.irq !== 1'b0) fail($sformatf("%s: irq set after reset", where));
endtask

task automatic reset_in_traffic(nyl_env env, nyl_reset_point_e point);
  nyl_job jobs[$];
  nyl_job held;
  nyl_job fenced_job;
  nyl_job job;
  nyl_in_frame frame;
  string name;
  string where;
  real rate;
  bit [31:0] data;
  bit slverr;
  int half;
  int hold;
  int lead;
  name  = env.main_code_name();
  rate  = error_rate(name, RateLow);
  where = point.name();
  env.load_code(0, env.code(name));
  random_pacing(env);

  // Traffic up to the reset point
  case (point)
    ResetInLoad: begin
      for (int index = 0; index < 4; index++) jobs.push_back(env.make_job(0, rate, 20, where));
      fenced_job = env.make_job(0, rate, 20, "fenced before reset");
      fenced_job.expect_kind = ExpectAborted;
      env.run_jobs(jobs);
      env.submit(fenced_job);
      env.abort(fenced_job.cfg.tag);
      half = jobs[1].beats.size() / 2;
      while (jobs[1].in_frame.accepted < half) @(posedge env.ctrl.clk);
    end
    ResetInDecode: begin
      jobs.push_back(slow_job(env, 30));
      jobs.push_back(slow_job(env, 30));
      env.run_jobs(jobs);
      wait_frame_done(env, jobs[1].in_frame);
      env.wait_cycles(2 * jobs[0].code.iteration_length);
      expect_no_output(env, jobs[0], where);
    end
    ResetInOutput: begin
      for (int index = 0; index < 3; index++) jobs.push_back(env.make_job(0, rate, 20, where));
      env.sink.ready_percent = 30;
      env.run_jobs(jobs);
      while (!(env.sink.current != null && env.sink.current.beats.size() >= 3))
      @(posedge env.ctrl.clk);
    end
    ResetInAbort: begin
      // Aborts of a decoding job and of everything, the last still settling
      jobs.push_back(slow_job(env, 30));
      for (int index = 0; index < 5; index++) jobs.push_back(env.make_job(0, rate, 20, where));
      env.run_jobs(jobs);
      wait_frame_done(env, jobs[1].in_frame);
      env.wait_cycles(int'(env.random.next() % (2 * jobs[0].code.iteration_length)));
      env.board.stop();
      env.abort(jobs[0].cfg.tag);
      env.wait_cycles(int'(env.random.next() % 40));
      env.abort_all();
      env.wait_cycles(int'(env.random.next() % 6));
    end
    ResetInJobQueueFull: begin
      // Sixteen jobs waiting for frames and a seventeenth refused
      for (int index = 0; index < JobDepth; index++) begin
        jobs.push_back(env.make_job(0, rate, 20, where));
        env.submit(jobs[index]);
      end
      job = env.make_job(0, rate, 20, "refused when full");
      env.submit_refused(job, env.alloc_tag(), ErrSubmitFull);
      env.send(jobs[0]);
      wait_accepted(env, jobs[0].in_frame, int'(env.random.next() % jobs[0].beats.size()));
    end
    ResetInCplQueueFull: begin
      // Sixteen records waiting, more jobs held behind them
      env.board.stop();
      for (int index = 0; index < CplDepth + 3; index++) begin
        jobs.push_back(env.make_job(0, rate, 20, where));
        while (env.probe.outstanding >= JobDepth) @(posedge env.ctrl.clk);
        env.submit(jobs[index]);
        env.send(jobs[index]);
      end
      while (env.probe.records < CplDepth) @(posedge env.ctrl.clk);
      env.wait_cycles(2 * jobs[0].code.iteration_length);
    end
    default: begin
      // A code entering a free slot while slot 0 decodes
      jobs.push_back(slow_job(env, 30));
      jobs.push_back(env.make_job(0, rate, 20, where));
      env.run_jobs(jobs);
      wait_frame_done(env, jobs[0].in_frame);
      load_part(env, 1, env.code(env.hazard_code_name()), 20 + int'(env.random.next() % 200));
    end
  endcase
  note($sformatf("reset asserted during %s", where));
  held = env.make_job(0, rate, 20, "first frame after reset");
  job  = env.make_job(0, rate, 20, "submit before reload");

  // Reset, with the poller parked and the stream models emptied
  env.board.stop();
  #0.7;
  env.ctrl.rst_n <= 1'b0;
  #0.1;
  env.forget_state();
  env.source.gap_percent = 0;
  held.cfg.tag = (point == ResetInLoad) ? fenced_job.cfg.tag : env.alloc_tag();
  frame = env.frame_of(held);
  held.in_frame = frame;
  hold = 3 + int'(env.random.next() % 8);
  lead = int'(env.random.next() % 6) - 2;

  // An APB read and an input frame started from two cycles before rst_n
  // rises to three after it, so both wait out the reset window
  fork
    begin
      repeat (hold + lead) @(posedge env.ctrl.clk);
      env.source.push(frame);
      env.apb.read(RegId, data, slverr);
    end
    begin
      repeat (hold) @(posedge env.ctrl.clk);
      #0.9;
      env.ctrl.rst_n <= 1'b1;
    end
  join
  if (slverr || data != IdValue)
    fail($sformatf("%s: first access after reset read 0x%08h with error %0d", where, data, slverr));
  env.wait_cycles(100);
  if (frame.accepted != 0) fail($sformatf("%s: input beat accepted with no job waiting", where));

  // Queues empty, codes invalid, registers cleared
  check_reset_state(env, where);
  env.submit_refused(job, env.alloc_tag(), ErrSubmitCode);
  env.check_errors({where, ", submit before reload"});

  // Reload, and the held frame decodes
  env.board.polling = 1'b1;
  env.set_irq_enable(2'b11);
  env.load_code(0, env.code(name));
  env.submit(held, held.cfg.tag);
  env.wait_idle({where, ", held frame"});
  good_jobs(env, 3, {where, ", after reset"});
endtask

task automatic test_reset(nyl_env env);
  reset_in_traffic(env, ResetInLoad);
  reset_in_traffic(env, ResetInDecode);
  reset_in_traffic(env, ResetInOutput);
  reset_in_traffic(env, nyl_reset_point_e'(env.random.next() % 3));
endtask

// Reset during aborts, full queues and code writes
task automatic test_reset_control(nyl_env env);
  reset_in_traffic(env, ResetInAbort);
  reset_in_traffic(env, ResetInJobQueueFull);
  reset_in_traffic(env, ResetInCplQueueFull);
  reset_in_traffic(env, ResetInCodeWrite);
endtask
