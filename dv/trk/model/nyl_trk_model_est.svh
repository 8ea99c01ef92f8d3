// =============================================================================
// nyl_trk_model_est.svh
// Bit-exact page estimate and context update
// =============================================================================

class nyl_trk_estimator;

  // Working values of the last job
  bit              clean;
  bit              one_sided;
  nyl_trk_offset_t estimate;
  nyl_trk_offset_t offset;

  // Record, new context word and whether the word is written
  function void run(input nyl_trk_page_t page, input nyl_trk_ctx_rsp_t context_read,
                    output nyl_trk_cpl_t cpl, output nyl_trk_ctx_t word, output bit write);
    nyl_trk_ctx_t current;

    cpl = '0;
    cpl.tag = page.job.tag;
    cpl.ctx = page.job.ctx;
    current = context_read.word;
    word = current;
    write = 1'b0;
    clean = 1'b0;
    one_sided = 1'b0;
    estimate = '0;
    offset = current.offset;

    if (page.aborted) begin
      cpl.status = TrkAborted;
      return;
    end
    if (page.input_error) begin
      cpl.status = TrkInputError;
      return;
    end

    cpl.e10 = page.e10[TrkHardLevel];
    cpl.e01 = page.e01[TrkHardLevel];
    if (!context_read.valid) begin
      cpl.status = TrkNoContext;
      return;
    end
    if (context_read.perr) begin
      cpl.status = TrkParityError;
      return;
    end

    page_estimate(page, current);
    if (clean) begin
      cpl.status = TrkClean;
      cpl.offset = current.offset;
      return;
    end
    cpl.estimate = estimate;
    if (!page.job.update) begin
      cpl.status = TrkNoUpdate;
      cpl.offset = current.offset;
      return;
    end

    offset = next_offset(page, current, estimate);
    cpl.status = one_sided ? TrkOneSided : TrkUpdated;
    cpl.offset = offset;
    word.offset = offset;
    if (current.pages != {TrkPagesW{1'b1}}) word.pages = current.pages + 1'b1;
    write = 1'b1;
  endfunction

  // ===========================================================================
  // Page estimate
  // ===========================================================================

  // Sets clean, one_sided and estimate
  function void page_estimate(nyl_trk_page_t page, nyl_trk_ctx_t current);
    clean = 1'b1;
    one_sided = 1'b0;
    estimate = '0;
  endfunction

  // ===========================================================================
  // Context update
  // ===========================================================================

  function nyl_trk_offset_t next_offset(nyl_trk_page_t page, nyl_trk_ctx_t current,
                                        nyl_trk_offset_t page_level);
    return current.offset;
  endfunction

endclass
