// =============================================================================
// nyl_tb_tests_soft.svh
// Soft-read recovery, lower-rate code and soft acceptance
// =============================================================================

// =============================================================================
// Soft-read settings
// =============================================================================

// Read level step in sigmas, LLR scale in table steps per nat and offset
localparam real SoftStep = 0.4;
localparam real SoftScale = 4.0;
localparam int SoftOffset = 2;

// Cell-voltage SNR of the acceptance runs, at the fixed-point 10^-2 crossing
localparam real SoftAcceptSnr = 6.27;

// SNR where a hard read of the code mostly fails and a three-plane read mostly decodes
function automatic real recovery_snr(string code_name);
  case (code_name)
    "default":  return 6.5;
    "low_rate": return 6.0;
    "small":    return 4.0;
    default: begin
      fail($sformatf("no recovery SNR for code %s", code_name));
      return 4.0;
    end
  endcase
endfunction

// Hard read of the page last written to the NAND model
function automatic nyl_job hard_read(nyl_env env, nyl_job page, int limit, int stall_window);
  nyl_job job;
  job = new();
  job.code = page.code;
  job.codeword = page.codeword;
  job.payload = page.payload;
  job.true_info = 1'b1;
  job.cfg.code_slot = page.cfg.code_slot;
  job.cfg.planes = 1;
  job.cfg.limit = limit;
  job.cfg.stall_window = stall_window;
  job.label = "hard read";
  env.channel.sense(job.code, 1, job.beats);
  env.predict(job);
  return job;
endfunction

// Soft read of the same page with the table of the soft-read rule
function automatic nyl_job soft_read(nyl_env env, nyl_job page, int planes, int limit);
  nyl_job job;
  job = new();
  job.code = page.code;
  job.codeword = page.codeword;
  job.payload = page.payload;
  job.true_info = 1'b1;
  job.cfg.code_slot = page.cfg.code_slot;
  job.cfg.planes = planes;
  job.cfg.offset = SoftOffset;
  job.cfg.limit = limit;
  job.label = $sformatf("soft read, %0d planes", planes);
  env.channel.sense(job.code, planes, job.beats);
  env.channel.llr_table(planes, SoftScale, job.cfg.llr);
  env.predict(job);
  return job;
endfunction

// New page written at an SNR
function automatic nyl_job write_page(nyl_env env, int slot, real snr_db);
  nyl_job page;
  page = env.new_job(slot);
  env.channel.set_snr(snr_db, SoftStep);
  env.channel.write_page(page.codeword);
  return page;
endfunction

task automatic wait_completed(nyl_env env, nyl_job job);
  while (!job.completed) @(posedge env.ctrl.clk);
endtask

// =============================================================================
// soft_recovery
// =============================================================================

// Firmware decides from the completion record, as it would in the read path
task automatic test_soft_recovery(nyl_env env);
  nyl_job page;
  nyl_job hard;
  nyl_job soft_job;
  string name;
  int recovered;
  int tries;
  if (!env.soft_built) begin
    fail("soft_recovery needs a build with soft input");
    return;
  end
  name = env.main_code_name();
  env.load_code(0, env.code(name));
  recovered = 0;

  for (int index = 0; index < env.count(6); index++) begin
    // A page the hard read cannot decode and three planes can, chosen with the model
    tries = 0;
    do begin
      page = write_page(env, 0, recovery_snr(name));
      hard = hard_read(env, page, 20, 3);
      soft_job = soft_read(env, page, 3, 20);
      tries++;
    end while ((hard.result.status == DecSuccess || soft_job.result.status != DecSuccess) && tries < 50);
    if (hard.result.status == DecSuccess || soft_job.result.status != DecSuccess) begin
      fail($sformatf("no recoverable page in %0d at %.2f dB", tries, recovery_snr(name)));
      return;
    end
    if (index % 2 == 1) random_pacing(env);
    else full_rate(env);

    // Hard read
    env.submit(hard);
    env.send(hard);
    wait_completed(env, hard);
    if (hard.status == int'(DecSuccess)) begin
      fail($sformatf("page %0d: hard read decoded, model gives %s", index, hard.result.describe()));
      continue;
    end

    // Same page again with three planes and the soft table
    env.submit(soft_job);
    env.send(soft_job);
    wait_completed(env, soft_job);
    if (soft_job.status != int'(DecSuccess))
      fail($sformatf("page %0d: soft read ended %0d", index, soft_job.status));
    else recovered++;
    note($sformatf(
         "page %0d: hard read %s, soft read %s",
         index,
         hard.result.describe(),
         soft_job.result.describe()
         ));
  end
  env.wait_idle("soft_recovery");
  $display("METRIC soft_recovered_pages %0d", recovered);
endtask

// =============================================================================
// low_rate
// =============================================================================

task automatic test_low_rate(nyl_env env);
  nyl_job jobs[$];
  nyl_job page;
  nyl_job job;
  real hard_rates[3];
  int slot;
  int kind;
  if (env.lanes != 256) begin
    fail("low_rate needs 256 lanes");
    return;
  end
  env.load_code(0, env.code("default"));
  env.load_code(1, env.code("low_rate"));

  // Jobs of both codes mixed, hard reads at three rates and two- and three-plane reads
  for (int index = 0; index < env.count(24); index++) begin
    slot = int'(env.random.next() % 2);
    kind = index % 5;
    if (slot == 0) hard_rates = '{0.0002, 0.002, 0.0065};
    else hard_rates = '{0.002, 0.006, 0.0095};
    if (kind < 3 || !env.soft_built) begin
      job = env.make_job(slot, hard_rates[kind%3], 20, $sformatf("%s hard", env.slot_code[slot].name));
    end else begin
      page = write_page(env, slot, recovery_snr(env.slot_code[slot].name) - 0.2);
      job  = soft_read(env, page, kind - 1, 20);
      job.label = {env.slot_code[slot].name, " ", job.label};
    end
    jobs.push_back(job);
  end
  random_pacing(env);
  env.run_jobs(jobs);
  env.wait_idle("low_rate");

  // A code written into slot 2 while slot 1 decodes
  jobs.delete();
  for (int index = 0; index < 4; index++)
    jobs.push_back(env.make_job(1, 0.0095, 20, "low_rate hard, slot 2 loading"));
  env.run_jobs(jobs);
  env.load_code(2, env.code("low_rate"));
  jobs.delete();
  for (int index = 0; index < 4; index++)
    jobs.push_back(env.make_job(2 - index % 2 * 2, 0.005, 20, "after the load"));
  env.run_jobs(jobs);
  env.wait_idle("low_rate slot 2");
endtask

// =============================================================================
// soft_accept
// =============================================================================

// Three-plane codewords of the default code near the 10^-2 point, each seed a share of 200
task automatic test_soft_accept(nyl_env env);
  nyl_job jobs[$];
  nyl_job page;
  int failures;
  if (!env.soft_built || env.lanes != 256) begin
    fail("soft_accept needs the default build");
    return;
  end
  env.load_code(0, env.code("default"));
  failures = 0;
  for (int index = 0; index < env.count(20); index++) begin
    page = write_page(env, 0, SoftAcceptSnr);
    jobs.push_back(soft_read(env, page, 3, 20));
    failures += int'(jobs[$].result.status != DecSuccess);
  end
  random_pacing(env);
  env.run_jobs(jobs);
  env.wait_idle("soft_accept");
  $display("METRIC soft_accept_codewords %0d", jobs.size());
  $display("METRIC soft_accept_model_failures %0d", failures);
endtask
