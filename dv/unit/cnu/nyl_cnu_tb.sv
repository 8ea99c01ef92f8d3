// =============================================================================
// nyl_cnu_tb.sv
// Check node unit testbench against the sequential model
// =============================================================================

module nyl_cnu_tb
  import nyl_pkg::*;
  import nyl_cnu_tb_pkg::*;
#(
    parameter int unsigned Lanes         = 32,
    parameter bit          EarlyDecision = 1'b1
);

  // ===========================================================================
  // Device
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          sched_cnu_op_valid_s0;
  nyl_op_t                       sched_cnu_op_s0;
  nyl_job_desc_t                 sched_cnu_job;
  logic                          sched_cnu_flush;
  nyl_post_lane_t [   Lanes-1:0] banks_core_rd_data;
  logic                          banks_core_rd_perr;
  logic                          core_banks_wr_en;
  logic           [    ColW-1:0] core_banks_wr_addr;
  logic           [   Lanes-1:0] core_banks_wr_mask;
  nyl_post_lane_t [   Lanes-1:0] core_banks_wr_data;
  logic                          cnu_sched_pop;
  logic                          cnu_sched_layer_popped;
  logic                          cnu_sched_retire_valid;
  logic           [    ColW-1:0] cnu_sched_retire_column;
  logic                          cnu_sched_quiet;
  logic                          cnu_term_check_valid;
  nyl_layer_id_t                 cnu_term_check_id;
  logic           [   Lanes-1:0] cnu_term_check_bits;
  logic                          cnu_term_flip_valid;
  logic           [    SeqW-1:0] cnu_term_flip_seq;
  logic                          cnu_term_flip;
  logic                          cnu_term_perr_valid;
  nyl_mem_e                      cnu_term_perr_mem;
  logic                          term_verdict_valid;
  nyl_verdict_t                  term_verdict;
  logic                          cnu_core_useful;
  logic           [LaneCntW-1:0] cnu_core_post_lanes;
  logic           [LaneCntW-1:0] cnu_core_sign_lanes;
  logic           [LaneCntW-1:0] cnu_core_mag_lanes;

  nyl_cnu #(
      .Lanes        (Lanes),
      .EarlyDecision(EarlyDecision)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_cnu_op_valid_s0  (sched_cnu_op_valid_s0),
      .sched_cnu_op_s0        (sched_cnu_op_s0),
      .sched_cnu_job          (sched_cnu_job),
      .sched_cnu_flush        (sched_cnu_flush),
      .banks_core_rd_data     (banks_core_rd_data),
      .banks_core_rd_perr     (banks_core_rd_perr),
      .core_banks_wr_en       (core_banks_wr_en),
      .core_banks_wr_addr     (core_banks_wr_addr),
      .core_banks_wr_mask     (core_banks_wr_mask),
      .core_banks_wr_data     (core_banks_wr_data),
      .cnu_sched_pop          (cnu_sched_pop),
      .cnu_sched_layer_popped (cnu_sched_layer_popped),
      .cnu_sched_retire_valid (cnu_sched_retire_valid),
      .cnu_sched_retire_column(cnu_sched_retire_column),
      .cnu_sched_quiet        (cnu_sched_quiet),
      .cnu_term_check_valid   (cnu_term_check_valid),
      .cnu_term_check_id      (cnu_term_check_id),
      .cnu_term_check_bits    (cnu_term_check_bits),
      .cnu_term_flip_valid    (cnu_term_flip_valid),
      .cnu_term_flip_seq      (cnu_term_flip_seq),
      .cnu_term_flip          (cnu_term_flip),
      .cnu_term_perr_valid    (cnu_term_perr_valid),
      .cnu_term_perr_mem      (cnu_term_perr_mem),
      .term_verdict_valid     (term_verdict_valid),
      .term_verdict           (term_verdict),
      .cnu_core_useful        (cnu_core_useful),
      .cnu_core_post_lanes    (cnu_core_post_lanes),
      .cnu_core_sign_lanes    (cnu_core_sign_lanes),
      .cnu_core_mag_lanes     (cnu_core_mag_lanes)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Jobs
  // ===========================================================================

  typedef enum int {
    FaultNone,
    FaultPost,
    FaultSign,
    FaultMag,
    FaultFifo,
    FaultVoid
  } fault_e;

  localparam int PopcountSettle = 6;
  localparam int FaultKinds = 6;

  class cnu_job;
    string     name;
    cnu_code   code;
    int        offset;
    bit        ed_enable;
    int        threshold   [Thresholds];
    int        stop_visit;
    nyl_stop_e stop_reason;
    int        post        [        ];
    bit        frozen      [        ];
    int        gap_percent;
    fault_e    fault;
    int        fault_visit;
    int        fault_edge;
  endclass

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  int             errors;
  int             checks;
  longint         now;
  bit             job_active;
  cnu_job         job;
  cnu_visit       visits             [         $];
  nyl_op_t        ops                [         $];
  int             op_visit           [         $];
  int             next_op;
  nyl_post_lane_t bank               [   MaxCols] [Lanes];
  int             busy               [   MaxCols];
  int             inflight;
  int             open_layers;
  longint         last_issue;
  longint         previous_last_pop;
  bit             void_halt;
  bit             stop_issued;
  int             stop_visit;
  longint         stop_cycle;
  int             next_verdict_visit;
  longint         last_verdict_cycle;
  int             verdict_at         [longint];
  bit             check_seen         [int];
  bit             flip_seen          [int];
  bit             perr_seen;
  nyl_mem_e       perr_expected;
  int             fault_pending;
  int             corrupt_visit;
  int             corrupt_edge;
  int             sign_fault_edge;
  int             mag_owner;
  bit             mag_owed;
  bit             verbose;
  int             pause_left;
  int             last_visit;

  // Expected pipeline events, by cycle
  int             pop_at             [longint];
  bit             layer_popped_at    [longint];
  int             check_at           [longint];
  int             flip_at            [longint];
  int             retire_visit_at    [longint];
  int             retire_edge_at     [longint];
  bit             retire_void_at     [longint];
  bit             retire_last_at     [longint];

  // Early-decision events over the run, from committed writes
  int             seen_freezes;
  int             seen_releases;
  int             seen_sign_skips;
  int             seen_late_commits;
  int             seen_ed_off_jobs;

  // Poisoned layer visits over the run, by fault: layer ends, and writes that
  // only the poison dropped
  int             poisoned_layers    [FaultKinds];
  int             poisoned_drops     [FaultKinds];

  // Counters of one job
  longint         want_useful;
  longint         want_post;
  longint         want_sign;
  longint         want_mag;
  longint         got_useful;
  longint         got_post;
  longint         got_sign;
  longint         got_mag;

  // Inputs for the next cycle
  bit             next_op_valid;
  nyl_op_t        next_op_value;
  bit             next_rd_valid;
  nyl_post_lane_t next_rd_data       [     Lanes];
  bit             next_rd_perr;
  bit             next_verdict_valid;
  nyl_verdict_t   next_verdict;
  bit             next_flush;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20)
      $display("ERROR cycle %0d job %s: %s", now, (job == null) ? "-" : job.name, text);
  endfunction

  function automatic void clear_job_state();
    visits.delete();
    ops.delete();
    op_visit.delete();
    next_op = 0;
    foreach (busy[column]) busy[column] = 0;
    inflight           = 0;
    open_layers        = 0;
    last_issue         = -100;
    last_visit         = -1;
    previous_last_pop  = -100;
    void_halt          = 1'b0;
    stop_issued        = 1'b0;
    stop_visit         = 1 << 30;
    stop_cycle         = 1 << 40;
    next_verdict_visit = 0;
    last_verdict_cycle = -100;
    verdict_at.delete();
    check_seen.delete();
    flip_seen.delete();
    perr_seen     = 1'b0;
    perr_expected = MemNone;
    fault_pending = -1;
    corrupt_visit = -1;
    corrupt_edge  = -1;
    mag_owner     = -1;
    mag_owed      = 1'b0;
    pause_left    = 0;
    pop_at.delete();
    layer_popped_at.delete();
    check_at.delete();
    flip_at.delete();
    retire_visit_at.delete();
    retire_edge_at.delete();
    retire_void_at.delete();
    retire_last_at.delete();
    want_useful = 0;
    want_post   = 0;
    want_sign   = 0;
    want_mag    = 0;
    got_useful  = 0;
    got_post    = 0;
    got_sign    = 0;
    got_mag     = 0;
  endfunction

  // Events still owed, leaving out those of a visit whose last operation is
  // only now at s0
  function automatic bit events_pending();
    int skip;
    skip = (now == last_issue) ? last_visit : -1;
    foreach (pop_at[cycle]) if (cycle >= now && pop_at[cycle] != skip) return 1'b1;
    foreach (retire_visit_at[cycle]) begin
      if (cycle >= now && retire_visit_at[cycle] != skip) return 1'b1;
    end
    foreach (check_at[cycle]) if (cycle >= now && check_at[cycle] != skip) return 1'b1;
    foreach (flip_at[cycle]) if (cycle >= now && flip_at[cycle] != skip) return 1'b1;
    return 1'b0;
  endfunction

  // A parity error in a read-pass read, or a void operation, poisons its layer
  // visit, which then writes no bank, sign or magnitude word
  function automatic bit poisoned(int visit);
    return job.fault inside {FaultPost, FaultSign, FaultMag, FaultVoid} && visit == job.fault_visit;
  endfunction

  // Values of a visit are compared unless a fault or a squash makes them moot
  function automatic bit values_valid(int visit);
    if (job.fault != FaultNone && visit >= job.fault_visit) return 1'b0;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Job set-up
  // ===========================================================================

  function automatic void start_job(cnu_job new_job);
    cnu_model model;
    int       max_visits;
    clear_job_state();
    job = new_job;
    model = new(job.code, job.offset, EarlyDecision, job.ed_enable, job.threshold, job.post,
                job.frozen);

    for (int column = 0; column < MaxCols; column++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        bank[column][lane].post   = '0;
        bank[column][lane].frozen = EarlyDecision ? 1'b0 : 1'($urandom);
        if (column < job.code.cols) begin
          bank[column][lane].post = nyl_post_t'(job.post[column*Lanes+lane]);
          if (EarlyDecision) bank[column][lane].frozen = job.frozen[column*Lanes+lane];
        end
      end
    end

    // Visits past the stop are issued as lookahead, so the model runs ahead
    max_visits = job.stop_visit + 4;
    for (int visit = 0; visit < max_visits; visit++) begin
      int layer;
      int iteration;
      layer     = visit % job.code.rows;
      iteration = visit / job.code.rows + 1;
      visits.push_back(model.visit(layer, iteration));
      for (int j = 0; j < job.code.degree[layer]; j++) begin
        nyl_op_t op;
        int      edge_index;
        edge_index     = job.code.first_edge[layer] + j;
        op             = '0;
        op.seq         = SeqW'(visit);
        op.layer       = RowW'(layer);
        op.iteration   = IterW'(iteration);
        op.edge_index  = EdgeW'(edge_index);
        op.position    = DegW'(j);
        op.column      = ColW'(job.code.column[edge_index]);
        op.shift       = ShiftW'(job.code.shift[edge_index]);
        op.first       = j == 0;
        op.last        = j == job.code.degree[layer] - 1;
        op.fresh       = iteration == 1;
        op.final_layer = layer == job.code.rows - 1;
        op.void_op     = job.fault == FaultVoid && visit == job.fault_visit && j >= job.fault_edge;
        ops.push_back(op);
        op_visit.push_back(visit);
      end
    end

    sched_cnu_job        = '0;
    sched_cnu_job.offset = OffsetW'(job.offset);
    for (int index = 0; index < $bits(nyl_job_desc_t) - OffsetW; index++) begin
      if ($urandom_range(1)) sched_cnu_job[index+OffsetW] = 1'b1;
    end
    sched_cnu_job.offset = OffsetW'(job.offset);
    sched_cnu_job.ed_enable = job.ed_enable;
    for (int index = 0; index < Thresholds; index++) begin
      sched_cnu_job.threshold[index] = ThrW'(job.threshold[index]);
    end
    job_active = 1'b1;
  endfunction

  // ===========================================================================
  // Cycle engine
  // ===========================================================================

  // At each falling edge the inputs of the new cycle are applied, the outputs
  // of that cycle are checked, and the inputs of the next cycle are chosen.
  // Pops, retires and reports follow Nylon-LDPC Microarchitecture, section 4.1.
  always @(negedge clk) begin
    if (!rst_n) begin
      sched_cnu_op_valid_s0 = 1'b0;
      term_verdict_valid    = 1'b0;
      sched_cnu_flush       = 1'b0;
      banks_core_rd_perr    = 1'b0;
    end else begin
      apply_inputs();
      #1;
      if (job_active || next_flush) begin
        check_outputs();
        choose_inputs();
      end
    end
    now++;
  end

  task automatic apply_inputs();
    sched_cnu_op_valid_s0 = next_op_valid;
    sched_cnu_op_s0       = next_op_valid ? next_op_value : nyl_op_t'($urandom);
    for (int lane = 0; lane < Lanes; lane++) begin
      banks_core_rd_data[lane] = next_rd_valid ? next_rd_data[lane] : nyl_post_lane_t'($urandom);
    end
    banks_core_rd_perr = next_rd_valid ? next_rd_perr : 1'($urandom);
    term_verdict_valid = next_verdict_valid;
    term_verdict       = next_verdict_valid ? next_verdict : nyl_verdict_t'($urandom);
    sched_cnu_flush    = next_flush;
    if (fault_pending >= 0 && job_active) begin
      inject_fault();
    end
  endtask

  // ===========================================================================
  // Fault injection
  // ===========================================================================

  task automatic inject_fault();
    int bit_index;
    case (job.fault)
      FaultSign: begin
        bit_index = int'($urandom_range(Lanes * (EarlyDecision ? 2 : 1) - 1));
        u_dut.u_sign_mem.fault_flip(fault_pending, bit_index);
        perr_expected = MemSign;
      end
      FaultMag: begin
        bit_index = int'($urandom_range(Lanes * $bits(nyl_mag_lane_t) - 1));
        u_dut.u_mag_mem.fault_flip(fault_pending, bit_index);
        perr_expected = MemMagnitude;
      end
      FaultFifo: begin
        bit_index = int'($urandom_range(Lanes * $bits(nyl_q_lane_t) - 1));
        u_dut.u_q_fifo.fault_flip(fault_pending, bit_index);
        perr_expected = MemQFifo;
      end
      default: ;
    endcase
    fault_pending = -1;
  endtask

  // The flush empties the Q FIFO, so the operation issued n-th in a job owns
  // slot n modulo the depth. The corrupt word is the latest one in the slot.
  function automatic void corrupt_fifo_word(int slot);
    int index;
    index = next_op - 1 - ((next_op - 1 - slot) % int'(QFifoDepth));
    if (next_op - 1 < slot) begin
      fail($sformatf("Q FIFO slot %0d corrupted before it was written", slot));
    end else begin
      corrupt_visit = op_visit[index];
      corrupt_edge  = int'(ops[index].position);
    end
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================

  task automatic check_outputs();
    bit want_pop;
    bit want_retire;

    // Pops and layer ends
    want_pop = pop_at.exists(now);
    if (cnu_sched_pop !== want_pop) fail($sformatf("pop %b, expected %b", cnu_sched_pop, want_pop));
    if (cnu_sched_layer_popped !== layer_popped_at.exists(now)) begin
      fail($sformatf(
           "layer_popped %b, expected %b", cnu_sched_layer_popped, layer_popped_at.exists(now)));
    end
    if (cnu_sched_pop === 1'b1) inflight--;
    if (cnu_sched_layer_popped === 1'b1) open_layers--;

    // Magnitude records, owned by the layer end before the write
    if (u_dut.u_mag_mem.en === 1'b1 && u_dut.u_mag_mem.we === 1'b1) begin
      if (poisoned(mag_owner)) begin
        fail($sformatf("magnitude record of poisoned visit %0d written", mag_owner));
      end else if (!mag_owed) begin
        fail($sformatf("magnitude write with none owed (last layer end visit %0d)", mag_owner));
      end
      mag_owed = 1'b0;
    end
    if (check_at.exists(now)) begin
      if (mag_owed) fail($sformatf("magnitude record of visit %0d not written", mag_owner));
      mag_owner = check_at[now];
      mag_owed  = !poisoned(mag_owner);
      if (poisoned(mag_owner)) poisoned_layers[int'(job.fault)]++;
    end

    // Check reports
    if (cnu_term_check_valid !== check_at.exists(now)) begin
      fail($sformatf("check_valid %b, expected %b", cnu_term_check_valid, check_at.exists(now)));
    end else if (check_at.exists(now)) begin
      int visit;
      visit = check_at[now];
      check_seen[visit] = 1'b1;
      if (job.fault == FaultFifo && visit == job.fault_visit) begin
        // The Q FIFO entry written in the previous cycle is not popped yet
        fault_pending = (int'(u_dut.fifo_wr_ptr_q) + int'(QFifoDepth) - 1) % int'(QFifoDepth);
        corrupt_fifo_word(fault_pending);
      end
      if (cnu_term_check_id.seq !== SeqW'(visit) ||
          cnu_term_check_id.layer !== RowW'(visits[visit].layer) ||
          cnu_term_check_id.iteration !== IterW'(visits[visit].iteration) ||
          cnu_term_check_id.final_layer !== (visits[visit].layer == job.code.rows - 1)) begin
        fail($sformatf("check id of visit %0d", visit));
      end
      if (values_valid(visit) && (!stop_issued || visit <= stop_visit + 1)) begin
        checks++;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (cnu_term_check_bits[lane] !== visits[visit].check[lane]) begin
            fail($sformatf(
                 "check bit lane %0d of visit %0d is %b", lane, visit, cnu_term_check_bits[lane]));
            break;
          end
        end
      end
    end

    // Flip reports and verdict scheduling
    if (cnu_term_flip_valid !== flip_at.exists(now)) begin
      fail($sformatf("flip_valid %b, expected %b", cnu_term_flip_valid, flip_at.exists(now)));
    end else if (flip_at.exists(now)) begin
      int visit;
      visit = flip_at[now];
      flip_seen[visit] = 1'b1;
      if (cnu_term_flip_seq !== SeqW'(visit)) fail($sformatf("flip seq of visit %0d", visit));
      if (values_valid(visit) && (!stop_issued || visit <= stop_visit)) begin
        checks++;
        if (cnu_term_flip !== visits[visit].flip) begin
          fail($sformatf("flip of visit %0d is %b", visit, cnu_term_flip));
        end
      end
      if (!stop_issued && visit == next_verdict_visit && check_seen.exists(visit)) begin
        longint at;
        // The contract allows four cycles after the last w2, the same cycle as
        // the first commit of the next layer, so that delay is favoured
        at = now + (($urandom_range(1) == 0) ? 4 : longint'($urandom_range(1, 3)));
        if (at <= last_verdict_cycle) at = last_verdict_cycle + 1;
        verdict_at[at]     = visit;
        last_verdict_cycle = at;
        next_verdict_visit++;
      end
    end

    // Retires and commits
    want_retire = retire_visit_at.exists(now);
    if (cnu_sched_retire_valid !== want_retire) begin
      fail($sformatf("retire %b, expected %b", cnu_sched_retire_valid, want_retire));
    end else if (want_retire) begin
      int       visit;
      int       j;
      bit       commit;
      cnu_write write;
      visit  = retire_visit_at[now];
      j      = retire_edge_at[now];
      write  = visits[visit].writes[j];
      commit = !retire_void_at[now] && !(stop_cycle <= now && visit > stop_visit);

      // A write whose Q FIFO word failed parity retires without committing,
      // and so does every write of a poisoned layer visit
      if (visit == corrupt_visit && j == corrupt_edge) commit = 1'b0;
      if (commit && poisoned(visit)) begin
        commit = 1'b0;
        poisoned_drops[int'(job.fault)]++;
      end

      if (cnu_sched_retire_column !== ColW'(write.column)) begin
        fail($sformatf("retire column %0d, expected %0d", cnu_sched_retire_column, write.column));
      end
      if (retire_void_at[now] === 1'b0) begin
        busy[write.column]--;
      end
      if (core_banks_wr_en !== commit) begin
        fail($sformatf(
             "bank write %b, expected %b (visit %0d edge %0d)", core_banks_wr_en, commit, visit, j
             ));
      end else if (commit) begin
        if (core_banks_wr_addr !== ColW'(write.column)) fail("bank write address");
        if (values_valid(visit)) begin
          checks++;
          for (int lane = 0; lane < Lanes; lane++) begin
            if (core_banks_wr_mask[lane] !== write.mask[lane]) begin
              fail($sformatf("write mask lane %0d of visit %0d edge %0d", lane, visit, j));
              break;
            end
            if (write.mask[lane] && (core_banks_wr_data[lane].post !== nyl_post_t'(write.post[lane]) ||
                                     (EarlyDecision &&
                                      core_banks_wr_data[lane].frozen !== write.frozen[lane]))) begin
              fail($sformatf(
                   "write lane %0d of visit %0d edge %0d: %0d, expected %0d",
                   lane,
                   visit,
                   j,
                   $signed(
                       core_banks_wr_data[lane].post
                   ),
                   write.post[lane]
                   ));
              break;
            end
          end
        end
        if (values_valid(visit)) begin
          for (int lane = 0; lane < Lanes; lane++) begin
            if (u_dut.sign_mask_w5[lane] !== write.sign_mask[lane]) begin
              fail($sformatf("sign mask lane %0d of visit %0d edge %0d", lane, visit, j));
              break;
            end
          end
          seen_freezes += write.freezes;
          seen_releases += write.releases;
          seen_sign_skips += write.sign_skips;
          if (visits[visit].iteration > Thresholds) seen_late_commits++;
        end
        // Lane counts of a visit whose values are moot follow its own masks
        want_useful++;
        if (values_valid(visit)) begin
          foreach (write.sign_mask[lane]) want_sign += write.sign_mask[lane];
          foreach (write.mask[lane]) want_post += write.mask[lane];
        end else begin
          want_sign += $countones(u_dut.sign_mask_w5);
          want_post += $countones(core_banks_wr_mask);
        end
        if (retire_last_at[now]) want_mag += Lanes;
      end
    end else if (core_banks_wr_en !== 1'b0) begin
      fail("bank write outside a retire");
    end
    if (u_dut.u_sign_mem.wr_en !== core_banks_wr_en) begin
      fail($sformatf("sign write %b with bank write %b", u_dut.u_sign_mem.wr_en, core_banks_wr_en));
    end

    // Bank array, with read-before-write in the same cycle
    if (core_banks_wr_en === 1'b1) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (core_banks_wr_mask[lane]) bank[core_banks_wr_addr][lane] = core_banks_wr_data[lane];
      end
    end

    // A sign word is corrupted the cycle after its commit
    if (job.fault == FaultSign && sign_fault_edge >= 0 && u_dut.sign_wr_en === 1'b1 &&
        int'(u_dut.entry_w5.edge_index) == sign_fault_edge) begin
      fault_pending   = sign_fault_edge;
      sign_fault_edge = -1;
    end

    // Parity reports
    if (cnu_term_perr_valid === 1'b1) begin
      if (perr_expected == MemNone) begin
        fail($sformatf("unexpected parity error report %s", cnu_term_perr_mem.name()));
      end else if (cnu_term_perr_mem !== perr_expected) begin
        fail($sformatf(
             "parity error in %s, expected %s", cnu_term_perr_mem.name(), perr_expected.name()));
      end
      perr_seen = 1'b1;
    end

    // Counters
    got_useful += cnu_core_useful;
    got_post += cnu_core_post_lanes;
    got_sign += cnu_core_sign_lanes;
    got_mag += cnu_core_mag_lanes;

    // A quiet unit has nothing left to report
    if (cnu_sched_quiet === 1'b1 && (events_pending() || (now > last_issue && now <= last_issue + 5))) begin
      fail($sformatf(
           "quiet with events pending (last issue %0d, pops %0d, retires %0d, checks %0d, flips %0d)",
           last_issue,
           pop_at.size(),
           retire_visit_at.size(),
           check_at.size(),
           flip_at.size()
           ));
      foreach (pop_at[cycle]) $display("  pop at %0d", cycle);
      foreach (check_at[cycle]) $display("  check at %0d", cycle);
      foreach (flip_at[cycle]) $display("  flip at %0d", cycle);
    end
    if (cnu_sched_quiet !== 1'b1 && !events_pending() && now > last_issue + 8) begin
      fail("not quiet after the pipeline drained");
    end

    pop_at.delete(now);
    layer_popped_at.delete(now);
    check_at.delete(now);
    flip_at.delete(now);
    retire_visit_at.delete(now);
    retire_edge_at.delete(now);
    retire_void_at.delete(now);
    retire_last_at.delete(now);
  endtask

  // ===========================================================================
  // Input choice
  // ===========================================================================

  task automatic choose_inputs();
    longint issue_cycle;

    issue_cycle        = now + 1;
    next_flush         = 1'b0;
    next_rd_valid      = 1'b0;
    next_verdict_valid = 1'b0;

    // Verdicts, with a pending parity error taken into the next one
    if (verdict_at.exists(issue_cycle) && !stop_issued) begin
      int visit;
      visit              = verdict_at[issue_cycle];
      next_verdict_valid = 1'b1;
      next_verdict.seq   = SeqW'(visit);
      next_verdict.stop  = StopNone;
      if (perr_seen) begin
        next_verdict.stop = StopParity;
      end else if (job.fault == FaultNone && visit == job.stop_visit) begin
        next_verdict.stop = job.stop_reason;
      end
      if (next_verdict.stop != StopNone) begin
        stop_issued = 1'b1;
        stop_visit  = visit;
        stop_cycle  = issue_cycle;
      end
    end
    verdict_at.delete(issue_cycle);

    // Read data for the operation of this cycle
    if (sched_cnu_op_valid_s0 === 1'b1) begin
      next_rd_valid = 1'b1;
      next_rd_perr  = 1'b0;
      for (int lane = 0; lane < Lanes; lane++) begin
        next_rd_data[lane] = sched_cnu_op_s0.void_op ? nyl_post_lane_t'($urandom) :
            bank[sched_cnu_op_s0.column][lane];
      end
      if (sched_cnu_op_s0.void_op) begin
        next_rd_perr = 1'b1;
      end else if (job.fault == FaultPost && op_visit[next_op-1] == job.fault_visit &&
                   int'(sched_cnu_op_s0.position) == job.fault_edge) begin
        next_rd_perr  = 1'b1;
        perr_expected = MemPosterior;
      end
    end

    // Scheduler
    next_op_valid = 1'b0;
    if (job_active && !stop_issued && !void_halt && next_op < ops.size() && int'($urandom_range(
            99
        )) >= job.gap_percent) begin
      nyl_op_t op;
      op = ops[next_op];
      if (op.first && pause_left > 0) begin
        pause_left--;
      end else if ((op.void_op || busy[op.column] == 0) && inflight < int'(QFifoDepth) &&
                   (!op.first || open_layers < 2)) begin
        issue(op, op_visit[next_op], issue_cycle);
        next_op++;
      end
    end

  endtask

  task automatic issue(nyl_op_t op, int visit, longint issue_cycle);
    next_op_valid = 1'b1;
    next_op_value = op;
    inflight++;
    if (!op.void_op) busy[op.column]++;
    if (op.first) open_layers++;
    last_issue = issue_cycle;
    last_visit = visit;

    if (job.fault == FaultSign && visit == job.fault_visit - job.code.rows &&
        int'(op.position) == job.fault_edge) begin
      // The sign word is corrupted after this visit writes it, before the next
      // visit of the layer reads it
      sign_fault_edge = int'(op.edge_index);
    end
    if (job.fault == FaultMag && op.first && visit == job.fault_visit - job.code.rows + 3) begin
      fault_pending = int'(visits[job.fault_visit].layer);
    end
    if (op.void_op && op.position == DegW'(job.fault_edge)) begin
      // The scheduler reports the code table parity error to nyl_term
      perr_seen = 1'b1;
    end
    if (op.void_op && op.last) void_halt = 1'b1;
    if (op.last && $urandom_range(1) == 0) pause_left = int'($urandom_range(6));

    if (op.last) begin
      longint start;
      int     degree;
      int     first_index;
      degree                  = int'(op.position) + 1;
      first_index             = next_op - degree + 1;
      check_at[issue_cycle+5] = visit;
      start                   = issue_cycle + LastReadToPop;
      if (start < previous_last_pop + 1) start = previous_last_pop + 1;
      for (int j = 0; j < degree; j++) begin
        pop_at[start+j]                      = visit;
        retire_visit_at[start+j+PopToCommit] = visit;
        retire_edge_at[start+j+PopToCommit]  = j;
        retire_void_at[start+j+PopToCommit]  = ops[first_index+j].void_op;
        retire_last_at[start+j+PopToCommit]  = j == degree - 1;
      end
      previous_last_pop = start + degree - 1;
      layer_popped_at[previous_last_pop] = 1'b1;
      flip_at[previous_last_pop+2] = visit;
    end
  endtask

  // ===========================================================================
  // Job completion
  // ===========================================================================

  function automatic void compare_bank(int post[], bit frozen[]);
    for (int column = 0; column < job.code.cols; column++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        int b;
        b = column * Lanes + lane;
        if (bank[column][lane].post !== nyl_post_t'(post[b]) ||
            (EarlyDecision && bank[column][lane].frozen !== frozen[b])) begin
          fail($sformatf(
               "bank column %0d lane %0d holds %0d, expected %0d",
               column,
               lane,
               $signed(
                   bank[column][lane].post
               ),
               post[b]
               ));
          return;
        end
      end
    end
  endfunction

  task automatic finish_job();
    // Wait for the stop and the drain
    while (!(stop_issued && !events_pending() && cnu_sched_quiet === 1'b1 &&
             now > last_issue + 8)) begin
      @(negedge clk);
      if (now > 200000 + last_issue) begin
        fail("job did not stop");
        break;
      end
    end
    repeat (PopcountSettle) @(negedge clk);
    #2;

    if (mag_owed) fail($sformatf("magnitude record of visit %0d not written", mag_owner));

    if (job.fault == FaultNone) begin
      if (stop_visit != job.stop_visit) fail("stopped at the wrong visit");
      compare_bank(visits[stop_visit].post_after, visits[stop_visit].frozen_after);
      checks++;
    end else if (poisoned(job.fault_visit) && stop_visit < job.fault_visit) begin
      compare_bank(visits[stop_visit].post_after, visits[stop_visit].frozen_after);
      checks++;
    end else if (poisoned(job.fault_visit) && stop_visit == job.fault_visit) begin
      // The poisoned visit decided the stop, so the bank is as the visit
      // before it left it
      if (job.fault_visit == 0) begin
        compare_bank(job.post, job.frozen);
      end else begin
        compare_bank(visits[job.fault_visit-1].post_after, visits[job.fault_visit-1].frozen_after);
      end
      checks++;
    end
    if (job.fault != FaultNone && job.fault != FaultVoid && !perr_seen) begin
      fail($sformatf("no parity error for %s", job.fault.name()));
    end

    if (got_useful != want_useful || got_post != want_post || got_sign != want_sign ||
        got_mag != want_mag) begin
      fail($sformatf(
           "counters useful %0d/%0d post %0d/%0d sign %0d/%0d mag %0d/%0d",
           got_useful,
           want_useful,
           got_post,
           want_post,
           got_sign,
           want_sign,
           got_mag,
           want_mag
           ));
    end

    if (verbose) begin
      $display("job %s: %0d issued, stop at visit %0d, %0d commits, fault %s, parity %b", job.name,
               next_op, stop_visit, want_useful, job.fault.name(), perr_seen);
    end

    // Flush, which the scheduler sends once the unit is quiet
    job_active = 1'b0;
    next_flush = 1'b1;
    @(negedge clk);
    #2;
    next_flush = 1'b0;
    repeat ($urandom_range(0, 4)) @(negedge clk);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic cnu_job make_job(string name, cnu_code code, int llr_mode, bit frozen_bits,
                                      fault_e fault);
    cnu_job new_job;
    int     bits;
    new_job             = new;
    new_job.name        = name;
    new_job.code        = code;
    new_job.offset      = int'($urandom_range(7));
    new_job.stop_visit  = int'($urandom_range(code.rows * 5 - 1));
    new_job.stop_reason = nyl_stop_e'($urandom_range(int'(StopConverged), int'(StopParity)));
    new_job.gap_percent = (llr_mode % 2) ? 0 : int'($urandom_range(40));
    new_job.fault       = fault;
    bits                = code.cols * Lanes;
    new_job.post        = new[bits];
    new_job.frozen      = new[bits];
    foreach (new_job.post[b]) begin
      int noise;
      case (llr_mode)
        0: new_job.post[b] = int'($urandom_range(254)) - 127;
        1: new_job.post[b] = 0;
        2:
        new_job.post[b] = $urandom_range(3) == 0 ?
            int'($urandom_range(254)) - 127 : ($urandom_range(1) ? 127 : -127);
        3: new_job.post[b] = int'($urandom_range(8)) - 4;
        default: begin
          noise = int'($urandom_range(24)) - 12;
          new_job.post[b] = saturate(6 + noise);
        end
      endcase
      new_job.frozen[b] = frozen_bits && ($urandom_range(9) == 0);
    end

    // Threshold tables: rising, flat, random, and ones that freeze at once or
    // only on saturated posteriors
    new_job.ed_enable = $urandom_range(4) != 0;
    case ($urandom_range(
        4
    ))
      0: foreach (new_job.threshold[index]) new_job.threshold[index] = 8 * index + 4;
      1: foreach (new_job.threshold[index]) new_job.threshold[index] = 20 * index + 12;
      2: foreach (new_job.threshold[index]) new_job.threshold[index] = int'($urandom_range(127));
      3: foreach (new_job.threshold[index]) new_job.threshold[index] = (index == 3) ? 127 : 0;
      default: begin
        new_job.threshold[0] = int'($urandom_range(40));
        for (int index = 1; index < Thresholds; index++) begin
          new_job.threshold[index] = new_job.threshold[index-1] + int'($urandom_range(30));
          if (new_job.threshold[index] > 127) new_job.threshold[index] = 127;
        end
      end
    endcase

    if (fault != FaultNone) begin
      int layer;
      layer              = int'($urandom_range(code.rows - 1));
      new_job.fault_edge = int'($urandom_range(code.degree[layer] - 1));
      new_job.stop_visit = code.rows * 3;
      case (fault)
        FaultSign, FaultMag: new_job.fault_visit = layer + code.rows;
        FaultFifo: begin
          new_job.fault_visit = layer + code.rows * int'($urandom_range(1));
        end
        default: new_job.fault_visit = layer + code.rows * int'($urandom_range(2));
      endcase
    end
    return new_job;
  endfunction

  task automatic run_job(cnu_job new_job);
    sign_fault_edge = -1;
    start_job(new_job);
    finish_job();
  endtask

  cnu_code codes[$];

  initial begin
    int     seed;
    int     jobs;
    int     reset_job;
    int     reset_issued;
    int     fault_next;
    cnu_job new_job;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 60;
    verbose = $test$plusargs("verbose");
    process::self().srandom(seed);
    errors = 0;
    checks = 0;
    seen_freezes = 0;
    seen_releases = 0;
    seen_sign_skips = 0;
    seen_late_commits = 0;
    seen_ed_off_jobs = 0;
    foreach (poisoned_layers[kind]) begin
      poisoned_layers[kind] = 0;
      poisoned_drops[kind]  = 0;
    end
    now = 0;
    job = null;
    job_active = 1'b0;
    next_op_valid = 1'b0;
    next_rd_valid = 1'b0;
    next_verdict_valid = 1'b0;
    next_flush = 1'b0;
    sign_fault_edge = -1;
    clear_job_state();

    codes.push_back(cnu_code::random("mixed", Lanes, 4, 12, 4, 7, 0));
    codes.push_back(cnu_code::random("hazard", Lanes, 4, 7, 5, 6, 4));
    codes.push_back(cnu_code::random("wide", Lanes, 5, 44, 4, int'(MaxDeg), 0));
    codes.push_back(cnu_code::random("deep", Lanes, int'(MaxRows), 24, 4, 6, 2));

    // Reset from random state
    rst_n = 1'b0;
    sched_cnu_flush = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    @(negedge clk);

    reset_job  = int'($urandom_range(jobs / 2, jobs - 1));
    fault_next = int'($urandom_range(int'(FaultVoid) - int'(FaultPost)));
    for (int index = 0; index < jobs; index++) begin
      cnu_code code;
      fault_e  fault;
      int      mode;
      code  = (index == reset_job) ? codes[2] : codes[index%codes.size()];
      mode  = int'($urandom_range(4));
      fault = FaultNone;
      // Every seventh job takes the next fault kind in turn, from a random
      // start, so a run of 60 jobs injects each kind at least once
      if (index % 7 == 6 && index != reset_job) begin
        fault = fault_e'(int'(FaultPost) + fault_next);
        fault_next = (fault_next + 1) % (int'(FaultVoid) - int'(FaultPost) + 1);
      end
      new_job = make_job(
          $sformatf(
              "%0d-%s", index, code.name
          ),
          code,
          mode,
          EarlyDecision && ($urandom_range(
              2
          ) == 0),
          fault
      );

      if (index == reset_job) begin
        new_job.fault      = FaultNone;
        new_job.stop_visit = code.rows * 4;
        // Reset in mid-traffic, then start again from a clean schedule
        fork
          run_job(new_job);
          begin
            int issued;
            issued = int'($urandom_range(1, 60));
            wait (job_active && next_op >= issued);
            repeat ($urandom_range(0, 8)) @(negedge clk);
            #2 rst_n = 1'b0;
          end
        join_any
        disable fork;
        if (rst_n !== 1'b0) fail("mid-traffic reset did not happen");
        reset_issued = next_op;
        job_active   = 1'b0;
        clear_job_state();
        next_op_valid = 1'b0;
        next_rd_valid = 1'b0;
        next_verdict_valid = 1'b0;
        next_flush = 1'b0;
        repeat (3) @(posedge clk);
        #2 rst_n = 1'b1;
        @(negedge clk);
        $display("reset in mid-traffic during job %s after %0d operations", new_job.name,
                 reset_issued);
        continue;
      end

      if (!new_job.ed_enable) seen_ed_off_jobs++;
      run_job(new_job);
    end

    // Early-decision cases that must have been exercised
    if (EarlyDecision) begin
      if (seen_freezes == 0) fail("no lane froze");
      if (seen_releases == 0) fail("no lane was released");
      if (seen_sign_skips == 0) fail("no frozen lane skipped its sign write");
      if (seen_late_commits == 0) fail($sformatf("no commit after iteration %0d", Thresholds));
      if (seen_ed_off_jobs == 0) fail("no job ran with early decision off");
    end
    $display("early decision: %0d freezes, %0d releases, %0d sign skips, %0d late commits",
             seen_freezes, seen_releases, seen_sign_skips, seen_late_commits);

    // Every read-pass memory must have poisoned a layer visit
    foreach (poisoned_layers[kind]) begin
      fault_e fault;
      fault = fault_e'(kind);
      if (fault inside {FaultPost, FaultSign, FaultMag, FaultVoid}) begin
        if (poisoned_layers[kind] == 0)
          fail($sformatf("no layer visit poisoned by %s", fault.name()));
        $display("poisoned by %s: %0d layer visits, %0d writes dropped that would have committed",
                 fault.name(), poisoned_layers[kind], poisoned_drops[kind]);
      end
    end

    if (checks < jobs) fail($sformatf("only %0d checks ran", checks));
    $display("%s nyl_cnu_tb Lanes=%0d EarlyDecision=%0d seed=%0d jobs=%0d checks=%0d errors=%0d",
             (errors == 0) ? "PASS" : "FAIL", Lanes, EarlyDecision, seed, jobs, checks, errors);
    $finish;
  end

endmodule
