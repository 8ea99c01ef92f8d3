// =============================================================================
// nyl_trk_model_engine.svh
// Transaction model of contexts, queues and lookups
// =============================================================================

// =============================================================================
// Submit checks and lookup rounding
// =============================================================================

// Range check of a staged job
function automatic bit nyl_trk_job_in_range(nyl_trk_job_t job);
  int previous;
  int planes;
  bit first;
  planes = int'(job.planes);
  if (planes == 0 || job.cols == 0 || int'(job.cols) > TrkMaxCols || job.min_err == 0) return 1'b0;
  first = 1'b1;
  previous = 0;
  for (int level = 0; level < TrkLevels; level++) begin
    if (!nyl_trk_level_used(planes, level)) continue;
    if (!first && nyl_trk_level_offset(job, level) <= previous) return 1'b0;
    previous = nyl_trk_level_offset(job, level);
    first = 1'b0;
  end
  return 1'b1;
endfunction

// Tracked offset to a DAC step, half up, saturated
function automatic nyl_trk_dac_t nyl_trk_round_offset(nyl_trk_offset_t offset);
  int value;
  value = (int'(offset) + (1 << (TrkFracW - 1))) >>> TrkFracW;
  if (value > 127) value = 127;
  if (value < -128) value = -128;
  return nyl_trk_dac_t'(value);
endfunction

// =============================================================================
// Engine
// =============================================================================

// Job queue entry
typedef struct {
  nyl_trk_job_t  job;
  bit            taken;
  bit            aborted;
  nyl_trk_page_t page;
} nyl_trk_entry_t;

class nyl_trk_engine_model;

  nyl_trk_ctx_t     words[TrkContexts];
  bit               valid[TrkContexts];
  bit               perr[TrkContexts];
  nyl_trk_entry_t   jobs[$];
  nyl_trk_cpl_t     records[$];
  // Context write of each queued record, for the testbench's write checks
  bit               record_writes[$];
  nyl_trk_ctx_t     record_words[$];
  bit [TrkNumErr-1:0] errors;
  nyl_trk_estimator estimator;

  function new();
    estimator = new();
    foreach (words[index]) words[index] = '0;
    foreach (perr[index]) perr[index] = 1'b0;
    reset();
  endfunction

  // The table memory keeps its words and their parity
  function void reset();
    foreach (valid[index]) valid[index] = 1'b0;
    jobs.delete();
    records.delete();
    record_writes.delete();
    record_words.delete();
    errors = '0;
  endfunction

  // ===========================================================================
  // Contexts
  // ===========================================================================

  function void context_write(int unsigned ctx, nyl_trk_ctx_t word);
    words[ctx] = word;
    valid[ctx] = 1'b1;
    perr[ctx] = 1'b0;
  endfunction

  // A word whose stored parity no longer matches, until it is written again
  function void context_corrupt(int unsigned ctx);
    perr[ctx] = 1'b1;
  endfunction

  function nyl_trk_ctx_rsp_t context_read(int unsigned ctx);
    nyl_trk_ctx_rsp_t response;
    response.word = words[ctx];
    response.valid = valid[ctx];
    response.perr = perr[ctx];
    return response;
  endfunction

  function void lookup(int unsigned ctx, output nyl_trk_dac_t offset, output bit error);
    error = !valid[ctx] || perr[ctx];
    offset = error ? '0 : nyl_trk_round_offset(words[ctx].offset);
  endfunction

  // ===========================================================================
  // Jobs
  // ===========================================================================

  function bit outstanding_tag(logic [TrkTagW-1:0] tag);
    foreach (jobs[index]) if (jobs[index].job.tag == tag) return 1'b1;
    return 1'b0;
  endfunction

  // Checks in table order, the first failing one refuses and sets its bit
  function nyl_trk_submit_e submit(nyl_trk_job_t job, logic [TrkTagW-1:0] tag);
    nyl_trk_entry_t entry;
    if (jobs.size() >= TrkJobDepth) begin
      errors[TrkErrSubmitFull] = 1'b1;
      return TrkSubmitFull;
    end
    if (outstanding_tag(tag)) begin
      errors[TrkErrSubmitTag] = 1'b1;
      return TrkSubmitTag;
    end
    if (!nyl_trk_job_in_range(job)) begin
      errors[TrkErrSubmitRange] = 1'b1;
      return TrkSubmitRange;
    end
    entry = '{default: '0};
    entry.job = job;
    entry.job.tag = tag;
    jobs.push_back(entry);
    return TrkSubmitAccepted;
  endfunction

  // Index of the job the next frame is matched to, -1 when none. Aborted jobs
  // are taken without a frame, so they are passed over.
  function int offered();
    foreach (jobs[index]) if (!jobs[index].taken && !jobs[index].aborted) return index;
    return -1;
  endfunction

  // Outcome of the offered job's frame. A counted frame gives its counts in
  // page, which the model completes with the job fields. An aborted frame is
  // one whose first beat was taken in or before the abort cycle.
  function void frame(nyl_trk_frame_e outcome, nyl_trk_page_t page = '0);
    int index;
    index = offered();
    if (index < 0) $fatal(1, "nyl_trk_engine_model: frame with no job offered");
    page.job = jobs[index].job;
    page.aborted = page.aborted || jobs[index].aborted || outcome == TrkFrameAborted;
    page.input_error = page.input_error || outcome == TrkFrameWrongLength;
    jobs[index].taken = 1'b1;
    jobs[index].aborted = page.aborted;
    jobs[index].page = page;
  endfunction

  // Every outstanding job ends ABORTED except the first spared ones, whose
  // context write was issued before or in the abort cycle
  function void abort(int unsigned spared = 0);
    foreach (jobs[index]) if (index >= spared) begin
      jobs[index].aborted = 1'b1;
      jobs[index].page.aborted = 1'b1;
    end
  endfunction

  // The oldest job completes, reading and writing its context, and its record
  // is pushed. Returns 0 when the queue is full or the oldest job has no page.
  function bit complete(output nyl_trk_cpl_t cpl);
    nyl_trk_entry_t entry;
    nyl_trk_ctx_t word;
    bit write;
    cpl = '0;
    if (jobs.size() == 0 || records.size() >= TrkCplDepth) return 1'b0;
    entry = jobs[0];
    if (!entry.taken && !entry.aborted) return 1'b0;
    if (entry.aborted) begin
      entry.page.job = entry.job;
      entry.page.aborted = 1'b1;
    end
    estimator.run(entry.page, context_read(int'(entry.job.ctx)), cpl, word, write);
    if (write) context_write(int'(entry.job.ctx), word);
    void'(jobs.pop_front());
    records.push_back(cpl);
    record_writes.push_back(write);
    record_words.push_back(write ? word : '0);
    return 1'b1;
  endfunction

  // ===========================================================================
  // Completion queue and registers
  // ===========================================================================

  function bit head(output nyl_trk_cpl_t cpl);
    cpl = '0;
    if (records.size() == 0) return 1'b0;
    cpl = records[0];
    return 1'b1;
  endfunction

  function bit pop();
    if (records.size() == 0) begin
      errors[TrkErrPopEmpty] = 1'b1;
      return 1'b0;
    end
    void'(records.pop_front());
    void'(record_writes.pop_front());
    void'(record_words.pop_front());
    return 1'b1;
  endfunction

  function logic [TrkApbDataW-1:0] queue_status();
    logic [TrkApbDataW-1:0] value;
    value = '0;
    value[3:0] = TrkQueueCntW'(jobs.size());
    value[11:8] = TrkQueueCntW'(records.size());
    value[16] = jobs.size() == TrkJobDepth;
    value[17] = records.size() == 0;
    return value;
  endfunction

  // Head registers CPL_HEAD0 to CPL_HEAD2, zero when empty
  function void head_registers(output logic [TrkApbDataW-1:0] head0,
                               output logic [TrkApbDataW-1:0] head1,
                               output logic [TrkApbDataW-1:0] head2);
    nyl_trk_cpl_t cpl;
    head0 = '0;
    head1 = '0;
    head2 = '0;
    if (!head(cpl)) return;
    head0[7:0] = cpl.tag;
    head0[15:8] = cpl.ctx;
    head0[18:16] = cpl.status;
    head0[31] = 1'b1;
    head1[15:0] = cpl.e10;
    head1[31:16] = cpl.e01;
    head2[11:0] = cpl.estimate;
    head2[27:16] = cpl.offset;
  endfunction

  // Sticky bits set outside the model: BAD_ACCESS, UNKNOWN_FRAME, CTX_BUSY
  function void set_error(int unsigned index);
    errors[index] = 1'b1;
  endfunction

  function void clear_errors(bit [TrkNumErr-1:0] mask);
    errors &= ~mask;
  endfunction

  function bit [TrkNumIrq-1:0] irq_status();
    bit [TrkNumIrq-1:0] value;
    value = '0;
    value[TrkIrqCplReady] = records.size() != 0;
    value[TrkIrqError] = errors != 0;
    return value;
  endfunction

endclass
