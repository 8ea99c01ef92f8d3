// =============================================================================
// nyl_tb_tests_faults.svh
// Parity fault injection test
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================

// Memory codes of the completion record
localparam int MemPosterior = 1;
localparam int MemSign = 2;
localparam int MemMagnitude = 3;
localparam int MemQFifo = 4;
localparam int MemCopyA = 5;
localparam int MemCopyB = 6;

localparam int QFifoWords = 80;
localparam int TableEntryBits = 16;
localparam int PosteriorRounds = 8;

function automatic nyl_fault_t fault_at(nyl_fault_target_e target, int word, int bit_index);
  nyl_fault_t fault;
  fault.target = target;
  fault.word = word;
  fault.bit_index = bit_index;
  return fault;
endfunction

// Data bit below the lane count, present in every lane memory of the build
function automatic int lane_bit(nyl_env env);
  return int'(env.random.next() % env.lanes);
endfunction

// Hand the flips to nyl_tb and wait until they are applied
task automatic apply_faults(nyl_env env, nyl_fault_t faults[$]);
  foreach (faults[index]) fault_requests.push_back(faults[index]);
  while (fault_requests.size() != 0) @(posedge env.ctrl.clk);
  note($sformatf("%0d bits flipped", faults.size()));
endtask

// One flip in every word of a memory that the code uses while the job decodes
function automatic void core_faults(nyl_env env, nyl_code code, int memory,
                                    ref nyl_fault_t faults[$]);
  case (memory)
    MemSign: begin
      for (int entry = 0; entry < code.num_edges(); entry++)
      faults.push_back(fault_at(FaultSign, entry, lane_bit(env)));
    end
    MemMagnitude: begin
      for (int layer = 0; layer < code.rows; layer++)
      faults.push_back(fault_at(FaultMagnitude, layer, lane_bit(env)));
    end
    MemQFifo: begin
      for (int word = 0; word < QFifoWords; word++)
      faults.push_back(fault_at(FaultQFifo, word, lane_bit(env)));
    end
    default: begin
      for (int entry = 0; entry < code.num_edges(); entry++)
      faults.push_back(fault_at(FaultCopyA, entry, int'(env.random.next() % TableEntryBits)));
    end
  endcase
endfunction

// Every column is flipped in several rounds up to a layer apart. A column
// read but not yet written back at a flip loses it to the write, and on a small
// code that can be every column at once. The bits of two rounds lie at least
// ten apart, so two flips never share a lane of 8 or 9 bits and cancel.
task automatic posterior_rounds(nyl_env env, nyl_code code);
  for (int round = 0; round < PosteriorRounds; round++) begin
    nyl_fault_t faults[$];
    int bit_index;
    bit_index = 18 * round + int'(env.random.next() % 9);
    for (int column = 0; column < code.cols; column++) begin
      faults.push_back(fault_at(FaultBank0, column, bit_index));
      faults.push_back(fault_at(FaultBank1, column, bit_index));
    end
    apply_faults(env, faults);
    env.wait_cycles(1 + int'(env.random.next() % (code.iteration_length / code.rows)));
  end
endtask

// =============================================================================
// Faults
// =============================================================================

// A memory read by the core, hit in the second or third iteration
task automatic fault_in_core(nyl_env env, int memory, string label);
  nyl_job job;
  nyl_fault_t faults[$];
  nyl_code code;
  code = env.slot_code[0];
  job = slow_job(env, 30);
  job.expect_kind = ExpectParity;
  job.memory = memory;
  job.label = label;
  env.submit(job);
  env.send(job);
  wait_frame_done(env, job.in_frame);
  env.wait_cycles(2 * code.iteration_length + int'(env.random.next() % code.iteration_length));
  expect_no_output(env, job, label);
  if (memory == MemPosterior) begin
    posterior_rounds(env, code);
  end else begin
    core_faults(env, code, memory, faults);
    apply_faults(env, faults);
  end
  env.wait_idle(label);

  // The code table keeps the flips until the code is written again
  if (memory == MemCopyA) env.load_code(0, code);
  good_jobs(env, 2, {"after ", label});
endtask

// Copy B, hit while the frame of the job loads
task automatic fault_in_loading(nyl_env env, string label);
  nyl_job job;
  nyl_in_frame frame;
  nyl_fault_t faults[$];
  nyl_code code;
  int half;
  code = env.slot_code[0];
  job = env.make_job(0, error_rate(code.name, RateLow), 20, label);
  job.expect_kind = ExpectParity;
  job.memory = MemCopyB;
  half = job.beats.size() / 2;
  env.submit(job);
  frame = env.frame_of(job);
  frame.hold_at = half;
  job.in_frame = frame;
  env.source.push(frame);
  wait_accepted(env, frame, half);
  env.wait_cycles(5);
  for (int entry = 0; entry < code.num_edges(); entry++)
    faults.push_back(fault_at(FaultCopyB, entry, int'(env.random.next() % TableEntryBits)));
  apply_faults(env, faults);
  frame.hold_at = -1;
  env.wait_idle(label);
  env.load_code(0, code);
  good_jobs(env, 2, {"after ", label});
endtask

// Posterior bank during output, with the frame held on a shown beat. Every
// information column after that beat is flipped, because nyl_out can have
// read some of them ahead. The held beat lies in the first quarter of the
// frame, so the read-ahead cannot reach the last column before the flips.
task automatic fault_in_output(nyl_env env, string label);
  nyl_job job;
  nyl_fault_t faults[$];
  nyl_code code;
  int shown;
  code = env.slot_code[0];
  shown = int'(env.random.next() % (code.info_cols() / 4));
  job = env.make_job(0, error_rate(code.name, RateLow), 20,
                     $sformatf("%s, beat %0d shown", label, shown));
  job.expect_kind = ExpectParity;
  job.memory = MemPosterior;
  job.early_beats = shown + 1;
  job.early_slack = code.info_cols() - 2 - shown;
  env.sink.use_credits = 1'b1;
  env.sink.credits = shown;
  env.submit(job);
  env.send(job);
  wait_shown(env, job.cfg.tag, 1'b0);
  env.wait_cycles(int'(env.random.next() % 30));
  for (int column = shown + 1; column < code.info_cols(); column++) begin
    faults.push_back(fault_at(FaultBank0, column, lane_bit(env)));
    faults.push_back(fault_at(FaultBank1, column, lane_bit(env)));
  end
  note($sformatf(
       "tag %0d: beat %0d shown, columns %0d to %0d flipped",
       job.cfg.tag,
       shown,
       shown + 1,
       code.info_cols() - 1
       ));
  apply_faults(env, faults);
  env.wait_cycles(int'(env.random.next() % 30));
  sink_free(env);
  env.wait_idle(label);
  random_pacing(env);
  good_jobs(env, 2, {"after ", label});
endtask

// =============================================================================
// parity
// =============================================================================

task automatic test_parity(nyl_env env);
  nyl_code code;
  code = env.code(env.main_code_name());
  env.load_code(0, code);
  random_pacing(env);
  good_jobs(env, 2, "before faults");

  fault_in_core(env, MemPosterior, "posterior bank in the core");
  fault_in_core(env, MemSign, "sign memory");
  fault_in_core(env, MemMagnitude, "magnitude memory");
  fault_in_core(env, MemQFifo, "Q FIFO");
  fault_in_core(env, MemCopyA, "code table copy A");
  fault_in_loading(env, "code table copy B");
  fault_in_output(env, "posterior bank in output");
endtask
