// =============================================================================
// nyl_tb_cover.sv
// Test plan cover points of the top-level testbench
// =============================================================================

module nyl_tb_cover
  import nyl_pkg::*;
#(
    parameter int unsigned LANES = 256,
    parameter bit          ED    = 1'b1
) (
    input logic clk
);

  // ===========================================================================
  // Observed signals
  // ===========================================================================

  // The ports of nyl_top and the unit interfaces of the microarchitecture
  // specification, sections 3.2 and 4.4, reached by name from the top
  logic rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic pready;
  logic pslverr;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;

  logic job_valid;
  logic job_ready;
  nyl_job_t job;
  logic [QueueDepth-1:0] abort_flags;

  logic ingest_tok_valid;
  logic ingest_tok_ready;
  nyl_token_t ingest_tok;
  logic out_tok_valid;
  logic out_tok_ready;
  nyl_token_t out_tok;

  logic cpl_valid;
  logic cpl_ready;
  nyl_cpl_t cpl;
  logic [SlotW-1:0] cpl_slot;

  logic ct_wr_valid;
  nyl_ct_addr_t ct_wr_addr;
  logic ct_clear_busy;
  logic core_ct_rd_en;
  nyl_ct_entry_t core_ct_rd_data;
  logic core_ct_rd_perr;
  logic core_busy;
  nyl_job_desc_t core_job;

  logic check_valid;
  nyl_layer_id_t check_id;
  logic term_start;
  logic [RowW-1:0] term_rows;
  logic verdict_valid;
  nyl_verdict_t verdict;

  logic ingest_wr_en;
  nyl_post_lane_t [LANES-1:0] ingest_wr_data;
  logic [LANES-1:0] ingest_wr_mask;
  logic core_wr_en;
  logic [ColW-1:0] core_wr_addr;
  logic [LANES-1:0] core_wr_mask;
  nyl_post_lane_t [LANES-1:0] core_wr_data;

  assign rst_n = nyl_tb.dut.rst_sync_n;

  assign psel = nyl_tb.dut.psel;
  assign penable = nyl_tb.dut.penable;
  assign pwrite = nyl_tb.dut.pwrite;
  assign pready = nyl_tb.dut.pready;
  assign pslverr = nyl_tb.dut.pslverr;
  assign paddr = nyl_tb.dut.paddr;
  assign pwdata = nyl_tb.dut.pwdata;
  assign m_axis_tvalid = nyl_tb.dut.m_axis_tvalid;
  assign m_axis_tready = nyl_tb.dut.m_axis_tready;
  assign m_axis_tlast = nyl_tb.dut.m_axis_tlast;

  assign job_valid = nyl_tb.dut.jobq_ingest_job_valid;
  assign job_ready = nyl_tb.dut.ingest_jobq_job_ready;
  assign job = nyl_tb.dut.jobq_ingest_job;
  assign abort_flags = nyl_tb.dut.jobq_abort;

  assign ingest_tok_valid = nyl_tb.dut.ingest_core_tok_valid;
  assign ingest_tok_ready = nyl_tb.dut.core_ingest_tok_ready;
  assign ingest_tok = nyl_tb.dut.ingest_core_tok;
  assign out_tok_valid = nyl_tb.dut.core_out_tok_valid;
  assign out_tok_ready = nyl_tb.dut.out_core_tok_ready;
  assign out_tok = nyl_tb.dut.core_out_tok;

  assign cpl_valid = nyl_tb.dut.out_jobq_cpl_valid;
  assign cpl_ready = nyl_tb.dut.jobq_out_cpl_ready;
  assign cpl = nyl_tb.dut.out_jobq_cpl;
  assign cpl_slot = nyl_tb.dut.out_jobq_cpl_slot;

  assign ct_wr_valid = nyl_tb.dut.jobq_ct_wr_valid;
  assign ct_wr_addr = nyl_tb.dut.jobq_ct_wr_addr;
  assign ct_clear_busy = nyl_tb.dut.ct_jobq_clear_busy;
  assign core_ct_rd_en = nyl_tb.dut.core_ct_rd_en;
  assign core_ct_rd_data = nyl_tb.dut.ct_core_rd_data;
  assign core_ct_rd_perr = nyl_tb.dut.ct_core_rd_perr;
  assign core_busy = nyl_tb.dut.u_core.sched_core_busy;
  assign core_job = nyl_tb.dut.u_core.sched_cnu_job;

  assign check_valid = nyl_tb.dut.u_core.cnu_term_check_valid;
  assign check_id = nyl_tb.dut.u_core.cnu_term_check_id;
  assign term_start = nyl_tb.dut.u_core.sched_term_start;
  assign term_rows = nyl_tb.dut.u_core.sched_term_rows;
  assign verdict_valid = nyl_tb.dut.u_core.term_verdict_valid;
  assign verdict = nyl_tb.dut.u_core.term_verdict;

  assign ingest_wr_en = nyl_tb.dut.ingest_banks_wr_en;
  assign ingest_wr_data = nyl_tb.dut.ingest_banks_wr_data;
  assign ingest_wr_mask = nyl_tb.dut.ingest_banks_wr_mask;
  assign core_wr_en = nyl_tb.dut.core_banks_wr_en;
  assign core_wr_addr = nyl_tb.dut.core_banks_wr_addr;
  assign core_wr_mask = nyl_tb.dut.core_banks_wr_mask;
  assign core_wr_data = nyl_tb.dut.core_banks_wr_data;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic apb_done;
  logic submit_ok;
  logic submit_refused;
  logic pop_ok;
  logic abort_write;
  logic job_take;
  logic ingest_handoff;
  logic out_handoff;
  logic cpl_push;

  assign apb_done = psel && penable && pready;
  assign submit_ok = apb_done && pwrite && paddr == RegSubmit && !pslverr;
  assign submit_refused = apb_done && pwrite && paddr == RegSubmit && pslverr;
  assign pop_ok = apb_done && pwrite && paddr == RegCplPop && !pslverr;
  assign abort_write = apb_done && pwrite && paddr == RegAbort;
  assign job_take = job_valid && job_ready;
  assign ingest_handoff = ingest_tok_valid && ingest_tok_ready;
  assign out_handoff = out_tok_valid && out_tok_ready;
  assign cpl_push = cpl_valid && cpl_ready;

  // ===========================================================================
  // Completion status
  // ===========================================================================

  covergroup status_cg with function sample (nyl_status_e status);
    status_cp: coverpoint status {
      bins success = {StSuccess};
      bins crc_fail = {StCrcFail};
      bins limit = {StLimit};
      bins stall = {StStall};
      bins aborted = {StAborted};
      bins parity_error = {StParityError};
      bins input_error = {StInputError};
    }
  endgroup

  status_cg status_cov = new;

  always @(posedge clk) begin
    if (rst_n && cpl_push) status_cov.sample(cpl.status);
  end

  // ===========================================================================
  // Stop reason by layer position
  // ===========================================================================

  typedef enum logic [1:0] {
    LayerFirst  = 2'd0,
    LayerMiddle = 2'd1,
    LayerLast   = 2'd2
  } layer_pos_e;

  // Limit and stall are decided only after the last layer of an iteration
  // (algorithm specification, section 5), so they have no other position.
  covergroup stop_cg with function sample (nyl_stop_e reason, layer_pos_e pos);
    stop_cp: coverpoint {reason, pos} {
      bins converged_first = {{StopConverged, LayerFirst}};
      bins converged_middle = {{StopConverged, LayerMiddle}};
      bins converged_last = {{StopConverged, LayerLast}};
      bins limit_last = {{StopLimit, LayerLast}};
      bins stall_last = {{StopStall, LayerLast}};
      bins abort_first = {{StopAbort, LayerFirst}};
      bins abort_middle = {{StopAbort, LayerMiddle}};
      bins abort_last = {{StopAbort, LayerLast}};
      bins parity_first = {{StopParity, LayerFirst}};
      bins parity_middle = {{StopParity, LayerMiddle}};
      bins parity_last = {{StopParity, LayerLast}};
    }
  endgroup

  stop_cg stop_cov = new;

  // A verdict carries only the sequence number of its layer visit
  logic [RowW-1:0] layer_of_seq[1 << SeqW];
  logic [RowW-1:0] rows_q;
  logic [RowW-1:0] verdict_layer;
  layer_pos_e      verdict_pos;

  always @(posedge clk) begin
    if (check_valid) layer_of_seq[check_id.seq] <= check_id.layer;
    if (term_start) rows_q <= term_rows;
  end

  assign verdict_layer = layer_of_seq[verdict.seq];
  assign verdict_pos = verdict_layer == '0 ? LayerFirst :
      verdict_layer == rows_q - 1'b1 ? LayerLast : LayerMiddle;

  always @(posedge clk) begin
    if (rst_n && verdict_valid && verdict.stop != StopNone) begin
      stop_cov.sample(verdict.stop, verdict_pos);
    end
  end

  // ===========================================================================
  // Job state of each queue slot
  // ===========================================================================

  typedef enum logic [2:0] {
    SlotQueued   = 3'd0,
    SlotLoading  = 3'd1,
    SlotReady    = 3'd2,
    SlotDecoding = 3'd3,
    SlotOutput   = 3'd4
  } slot_state_e;

  slot_state_e           slot_state_q      [QueueDepth];
  logic [QueueDepth-1:0] slot_streams_q;
  logic [QueueDepth-1:0] slot_beat_q;
  logic [QueueDepth-1:0] slot_last_q;
  nyl_status_e           slot_core_status_q[QueueDepth];
  nyl_status_e           slot_out_status_q [QueueDepth];
  logic [SlotW-1:0]      out_slot_q;
  logic                  out_active_q;
  logic [QueueDepth-1:0] abort_flags_q;
  logic                  beat_held_q;
  logic                  cpl_waiting_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < QueueDepth; slot++) slot_state_q[slot] <= SlotQueued;
      slot_streams_q <= '0;
      slot_beat_q    <= '0;
      slot_last_q    <= '0;
      out_active_q   <= 1'b0;
      abort_flags_q  <= '0;
      beat_held_q    <= 1'b0;
      cpl_waiting_q  <= 1'b0;
    end else begin
      abort_flags_q <= abort_flags;
      beat_held_q   <= m_axis_tvalid && !m_axis_tready;
      cpl_waiting_q <= cpl_valid && !cpl_ready;

      if (job_take) slot_state_q[job.slot] <= SlotLoading;
      if (ingest_tok_valid && !ingest_tok_ready) slot_state_q[ingest_tok.job.slot] <= SlotReady;
      if (ingest_handoff) begin
        slot_state_q[ingest_tok.job.slot]       <= SlotDecoding;
        slot_core_status_q[ingest_tok.job.slot] <= ingest_tok.status;
      end

      if (out_handoff) begin
        slot_state_q[out_tok.job.slot] <= SlotOutput;
        slot_out_status_q[out_tok.job.slot] <= out_tok.status;
        slot_streams_q[out_tok.job.slot] <= out_tok.loaded &&
            (out_tok.status == StSuccess || out_tok.status == StLimit ||
             out_tok.status == StStall);
        out_slot_q   <= out_tok.job.slot;
        out_active_q <= 1'b1;
      end

      if (out_active_q && m_axis_tvalid) begin
        slot_beat_q[out_slot_q] <= 1'b1;
        if (m_axis_tlast) slot_last_q[out_slot_q] <= 1'b1;
      end

      if (cpl_push) begin
        slot_state_q[cpl_slot]   <= SlotQueued;
        slot_streams_q[cpl_slot] <= 1'b0;
        slot_beat_q[cpl_slot]    <= 1'b0;
        slot_last_q[cpl_slot]    <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Abort by job state
  // ===========================================================================

  typedef enum logic [3:0] {
    AbortQueued,
    AbortLoading,
    AbortReady,
    AbortDecoding,
    AbortOutputNoBeat,
    AbortOutputStreaming,
    AbortOutputHeld,
    AbortLastHeld,
    AbortLastCplFull,
    AbortLastOther,
    AbortDone
  } abort_state_e;

  covergroup abort_cg with function sample (abort_state_e state);
    state_cp: coverpoint state {
      bins queued = {AbortQueued};
      bins loading = {AbortLoading};
      bins ready = {AbortReady};
      bins decoding = {AbortDecoding};
      bins output_no_beat = {AbortOutputNoBeat};
      bins output_streaming = {AbortOutputStreaming};
      bins output_backpressure = {AbortOutputHeld};
      bins tlast_backpressure = {AbortLastHeld};
      bins tlast_cpl_queue_full = {AbortLastCplFull};
      bins done = {AbortDone};
    }
  endgroup

  abort_cg abort_cov = new;

  function automatic abort_state_e abort_state(int slot);
    case (slot_state_q[slot])
      SlotQueued:   return AbortQueued;
      SlotLoading:  return AbortLoading;
      SlotReady:    return AbortReady;
      SlotDecoding: return AbortDecoding;
      default: begin
        if (slot_last_q[slot]) begin
          if (cpl_waiting_q) return AbortLastCplFull;
          if (beat_held_q) return AbortLastHeld;
          return AbortLastOther;
        end
        if (slot_beat_q[slot]) return beat_held_q ? AbortOutputHeld : AbortOutputStreaming;
        return slot_streams_q[slot] ? AbortOutputNoBeat : AbortLastOther;
      end
    endcase
  endfunction

  // The flag rises the cycle after the abort write, so the state registered
  // at the write is the one judged
  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < QueueDepth; slot++) begin
        if (abort_flags[slot] && !abort_flags_q[slot]) abort_cov.sample(abort_state(slot));
      end
    end
  end

  // Tags outstanding and tags completed since reset, seen at the ports and
  // the completion handshake
  logic [255:0] tag_outstanding_q;
  logic [255:0] tag_completed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_outstanding_q <= '0;
      tag_completed_q   <= '0;
    end else begin
      if (cpl_push) begin
        tag_outstanding_q[cpl.tag] <= 1'b0;
        tag_completed_q[cpl.tag]   <= 1'b1;
      end
      if (submit_ok) begin
        tag_outstanding_q[pwdata[TagW-1:0]] <= 1'b1;
        tag_completed_q[pwdata[TagW-1:0]]   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && abort_write && !pwdata[TagW] && !tag_outstanding_q[pwdata[TagW-1:0]] &&
        tag_completed_q[pwdata[TagW-1:0]] && !(cpl_push && cpl.tag == pwdata[TagW-1:0])) begin
      abort_cov.sample(AbortDone);
    end
  end

  // ===========================================================================
  // Parity error by memory and job phase
  // ===========================================================================

  typedef enum logic [1:0] {
    PhaseLoad   = 2'd0,
    PhaseDecode = 2'd1,
    PhaseOutput = 2'd2
  } phase_e;

  // Loading reads copy B and the bank's own signs, decoding reads every core
  // memory and copy A, and output reads the bank only
  covergroup parity_cg with function sample (phase_e phase, nyl_mem_e mem);
    parity_cp: coverpoint {phase, mem} {
      bins load_posterior = {{PhaseLoad, MemPosterior}};
      bins load_code_b = {{PhaseLoad, MemCodeB}};
      bins decode_posterior = {{PhaseDecode, MemPosterior}};
      bins decode_sign = {{PhaseDecode, MemSign}};
      bins decode_magnitude = {{PhaseDecode, MemMagnitude}};
      bins decode_q_fifo = {{PhaseDecode, MemQFifo}};
      bins decode_code_a = {{PhaseDecode, MemCodeA}};
      bins output_posterior = {{PhaseOutput, MemPosterior}};
    }
  endgroup

  parity_cg parity_cov = new;

  // The phase is the unit that first reports the status on the job's token
  always @(posedge clk) begin
    if (rst_n) begin
      if (ingest_handoff && ingest_tok.status == StParityError) begin
        parity_cov.sample(PhaseLoad, ingest_tok.mem);
      end
      if (out_handoff && out_tok.status == StParityError &&
          slot_core_status_q[out_tok.job.slot] != StParityError) begin
        parity_cov.sample(PhaseDecode, out_tok.mem);
      end
      if (cpl_push && cpl.status == StParityError &&
          slot_out_status_q[cpl_slot] != StParityError) begin
        parity_cov.sample(PhaseOutput, cpl.mem);
      end
    end
  end

  // ===========================================================================
  // Code table write while another code decodes
  // ===========================================================================

  covergroup code_write_cg with function sample (logic [CodeW-1:0] code);
    slot_cp: coverpoint code {bins slot[] = {[0 : NumCodes - 1]};}
  endgroup

  code_write_cg code_write_cov = new;

  always @(posedge clk) begin
    if (rst_n && ct_wr_valid && core_busy && ct_wr_addr.code != core_job.code) begin
      code_write_cov.sample(ct_wr_addr.code);
    end
  end

  // ===========================================================================
  // Code table clearing after reset
  // ===========================================================================

  // A transfer is checked in its first access cycle, the cycle before it
  // completes
  logic ct_clear_busy_q;
  logic ct_clear_busy_qq;
  logic table_request_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_clear_busy_q  <= 1'b1;
      ct_clear_busy_qq <= 1'b1;
    end else begin
      ct_clear_busy_q  <= ct_clear_busy;
      ct_clear_busy_qq <= ct_clear_busy_q;
    end
  end

  assign table_request_done = apb_done && pwrite && (paddr == RegSubmit || paddr == RegCtData);

  ct_clear_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
                  table_request_done && pslverr && ct_clear_busy_q);

  ct_clear_last_cycle_c :
  cover property (@(posedge clk) disable iff (!rst_n)
                  table_request_done && ct_clear_busy_q && !ct_clear_busy);

  ct_clear_first_free_c :
  cover property (@(posedge clk) disable iff (!rst_n)
                  table_request_done && !pslverr && !ct_clear_busy_q && ct_clear_busy_qq);

  // A copy A entry with good parity and a shift of Z or more, which only a
  // build with Z below 256 can hold
  if (LANES < 256) begin : gen_shift
    logic core_ct_rd_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) core_ct_rd_q <= 1'b0;
      else core_ct_rd_q <= core_ct_rd_en;
    end

    copy_a_shift_c :
    cover property (@(posedge clk) disable iff (!rst_n)
                    core_ct_rd_q && !core_ct_rd_perr &&
                    (ShiftW + 1)'(core_ct_rd_data.shift) >= (ShiftW + 1)'(LANES));
  end

  // ===========================================================================
  // Full queues
  // ===========================================================================

  logic [SlotW:0] jobs_q;
  logic [SlotW:0] records_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q    <= '0;
      records_q <= '0;
    end else begin
      jobs_q    <= jobs_q + (SlotW + 1)'(submit_ok) - (SlotW + 1)'(cpl_push);
      records_q <= records_q + (SlotW + 1)'(cpl_push) - (SlotW + 1)'(pop_ok);
    end
  end

  job_queue_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) jobs_q == (SlotW + 1)'(QueueDepth));

  submit_refused_full_c :
  cover property (@(posedge clk) disable iff (!rst_n)
                  submit_refused && jobs_q == (SlotW + 1)'(QueueDepth) && !cpl_push);

  cpl_queue_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) records_q == (SlotW + 1)'(CplDepth));

  cpl_held_c :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready);

  // ===========================================================================
  // Input corners and plane counts
  // ===========================================================================

  logic llr_zero;
  logic llr_extreme;

  // Entries the job's plane count can index
  always_comb begin
    llr_zero = 1'b1;
    llr_extreme = 1'b0;
    for (int entry = 0; entry < NumLlr; entry++) begin
      if (entry < (1 << ingest_tok.job.desc.planes)) begin
        if (ingest_tok.job.desc.llr[entry] != '0) llr_zero = 1'b0;
      end
    end
    for (int entry = 0; entry < NumLlr; entry++) begin
      if (core_job.llr[entry] == 8'sd127 || core_job.llr[entry] == -8'sd128) llr_extreme = 1'b1;
    end
  end

  covergroup input_cg with function sample (logic [1:0] planes, logic clean, logic zero);
    planes_cp: coverpoint planes {
      bins one = {1};
      bins two = {2};
      bins three = {3};
    }
    clean_cp: coverpoint clean {bins clean_on_arrival = {1};}
    zero_cp: coverpoint zero {bins all_zero_llr = {1};}
  endgroup

  input_cg input_cov = new;

  always @(posedge clk) begin
    if (rst_n && ingest_handoff && ingest_tok.loaded) begin
      input_cov.sample(ingest_tok.job.desc.planes, ingest_tok.clean, llr_zero);
    end
  end

  // Saturated lanes in the bank writes, searched only in write cycles to
  // keep the lane loops off the other cycles
  logic load_saturated_q;
  logic decode_saturated_q;

  always @(posedge clk) begin
    load_saturated_q   <= 1'b0;
    decode_saturated_q <= 1'b0;
    if (ingest_wr_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (ingest_wr_mask[lane] && (ingest_wr_data[lane].post == 8'sd127 ||
                                     ingest_wr_data[lane].post == -8'sd127)) begin
          load_saturated_q <= 1'b1;
        end
      end
    end
    if (core_wr_en && core_busy && llr_extreme) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (core_wr_mask[lane] && (core_wr_data[lane].post == 8'sd127 ||
                                   core_wr_data[lane].post == -8'sd127)) begin
          decode_saturated_q <= 1'b1;
        end
      end
    end
  end

  saturated_load_c :
  cover property (@(posedge clk) disable iff (!rst_n) load_saturated_q);

  // On a job whose LLR table starts at the extremes
  saturated_decode_c :
  cover property (@(posedge clk) disable iff (!rst_n) decode_saturated_q);

  // ===========================================================================
  // Freeze, release and refreeze
  // ===========================================================================

  if (ED) begin : gen_frozen

    // Shadow of the frozen bits of the bank the core holds, in bit order
    logic [LANES-1:0] frozen_q  [MaxCols];
    logic [LANES-1:0] released_q[MaxCols];
    logic             freeze_q;
    logic             release_q;
    logic             refreeze_q;

    always @(posedge clk) begin
      logic [LANES-1:0] frozen_new;
      logic [LANES-1:0] freeze_bits;
      logic [LANES-1:0] release_bits;
      freeze_q   <= 1'b0;
      release_q  <= 1'b0;
      refreeze_q <= 1'b0;
      if (ingest_handoff) begin
        for (int column = 0; column < MaxCols; column++) begin
          frozen_q[column]   <= '0;
          released_q[column] <= '0;
        end
      end else if (core_wr_en && core_wr_addr < ColW'(MaxCols)) begin
        for (int lane = 0; lane < LANES; lane++) frozen_new[lane] = core_wr_data[lane].frozen;
        freeze_bits  = core_wr_mask & frozen_new & ~frozen_q[core_wr_addr];
        release_bits = core_wr_mask & ~frozen_new & frozen_q[core_wr_addr];
        freeze_q   <= |freeze_bits;
        release_q  <= |release_bits;
        refreeze_q <= |(freeze_bits & released_q[core_wr_addr]);
        frozen_q[core_wr_addr] <= (frozen_q[core_wr_addr] & ~core_wr_mask) |
            (frozen_new & core_wr_mask);
        released_q[core_wr_addr] <= released_q[core_wr_addr] | release_bits;
      end
    end

    freeze_c :
    cover property (@(posedge clk) disable iff (!rst_n) freeze_q);

    release_c :
    cover property (@(posedge clk) disable iff (!rst_n) release_q);

    refreeze_c :
    cover property (@(posedge clk) disable iff (!rst_n) refreeze_q);

  end

endmodule
