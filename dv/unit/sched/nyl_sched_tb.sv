// =============================================================================
// nyl_sched_tb.sv
// Scheduler and termination unit testbench
// =============================================================================

module nyl_sched_tb;

  import nyl_pkg::*;
  import nyl_sched_tb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

`ifdef NYL_TB_LANES
  localparam int unsigned Lanes = `NYL_TB_LANES;
`else
  localparam int unsigned Lanes = TbLanes;
`endif
  localparam int StartBound = 6;
  localparam int Watchdog = 40_000;
  localparam int DataSlots = 12;
  localparam int MaxErrors = 20;
  // An abort flag or parity report this many cycles before a verdict is in it
  localparam int ForcedLatency = 3;

  typedef enum int {
    KindConverge,
    KindLimit,
    KindStall,
    KindAbort,
    KindCodeParity,
    KindCnuParity,
    KindRandom,
    KindPass
  } tok_kind_e;

  typedef enum int {
    ForceNone,
    ForceAbort,
    ForceParity
  } force_e;

  `include "nyl_sched_tb_base.svh"

  // ===========================================================================
  // Check node, termination and bank signals
  // ===========================================================================

  logic                            cnu_term_check_valid;
  nyl_layer_id_t                   cnu_term_check_id;
  logic           [     Lanes-1:0] cnu_term_check_bits;
  logic                            cnu_term_flip_valid;
  logic           [      SeqW-1:0] cnu_term_flip_seq;
  logic                            cnu_term_flip;
  logic                            cnu_term_perr_valid;
  nyl_mem_e                        cnu_term_perr_mem;
  logic                            core_banks_wr_en;
  logic           [      ColW-1:0] core_banks_wr_addr;
  logic           [     Lanes-1:0] core_banks_wr_mask;
  nyl_post_lane_t [     Lanes-1:0] core_banks_wr_data;
  logic                            cnu_core_useful;
  logic           [  LaneCntW-1:0] cnu_core_post_lanes;
  logic           [  LaneCntW-1:0] cnu_core_sign_lanes;
  logic           [  LaneCntW-1:0] cnu_core_mag_lanes;

`ifdef NYL_SCHED_TB_CORE

  // The core with its own check node unit, on a posterior bank model
  localparam bit CoreMode = 1'b1;

  logic                       core_banks_bank;
  logic                       core_banks_rd_en;
  logic           [ ColW-1:0] core_banks_rd_addr;
  nyl_post_lane_t [Lanes-1:0] banks_core_rd_data;
  logic                       banks_core_rd_perr;
  nyl_perf_t                  core_jobq_perf;
  nyl_post_lane_t [Lanes-1:0] bank_mem           [2][MaxCols];

  nyl_core #(
      .Lanes        (Lanes),
      .EarlyDecision(1'b1)
  ) u_core (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ingest_core_tok_valid(ingest_core_tok_valid),
      .ingest_core_tok      (ingest_core_tok),
      .core_ingest_tok_ready(core_ingest_tok_ready),
      .core_out_tok_valid   (core_out_tok_valid),
      .core_out_tok         (core_out_tok),
      .out_core_tok_ready   (out_core_tok_ready),
      .jobq_abort           (jobq_abort),
      .jobq_code_hdr        (jobq_code_hdr),
      .core_ct_rd_en        (core_ct_rd_en),
      .core_ct_rd_addr      (core_ct_rd_addr),
      .ct_core_rd_data      (ct_core_rd_data),
      .ct_core_rd_perr      (ct_core_rd_perr),
      .core_banks_bank      (core_banks_bank),
      .core_banks_rd_en     (core_banks_rd_en),
      .core_banks_rd_addr   (core_banks_rd_addr),
      .banks_core_rd_data   (banks_core_rd_data),
      .banks_core_rd_perr   (banks_core_rd_perr),
      .core_banks_wr_en     (core_banks_wr_en),
      .core_banks_wr_addr   (core_banks_wr_addr),
      .core_banks_wr_mask   (core_banks_wr_mask),
      .core_banks_wr_data   (core_banks_wr_data),
      .core_jobq_perf       (core_jobq_perf)
  );

  assign sched_cnu_op_valid_s0 = u_core.sched_cnu_op_valid_s0;
  assign sched_cnu_op_s0       = u_core.sched_cnu_op_s0;
  assign sched_cnu_flush       = u_core.sched_cnu_flush;
  assign sched_term_perr_valid = u_core.sched_term_perr_valid;
  assign cnu_sched_retire_valid = u_core.cnu_sched_retire_valid;
  assign cnu_sched_retire_column = u_core.cnu_sched_retire_column;
  assign cnu_term_check_valid  = u_core.cnu_term_check_valid;
  assign cnu_term_check_bits   = u_core.cnu_term_check_bits;
  assign cnu_term_flip_valid   = u_core.cnu_term_flip_valid;
  assign cnu_term_flip         = u_core.cnu_term_flip;
  assign cnu_term_perr_valid   = u_core.cnu_term_perr_valid;
  assign cnu_term_perr_mem     = u_core.cnu_term_perr_mem;
  assign term_verdict_valid    = u_core.term_verdict_valid;
  assign term_verdict          = u_core.term_verdict;
  assign sched_core_busy       = core_jobq_perf.busy;
  assign sched_core_stall      = core_jobq_perf.stall;

  // A bank read fails its parity when the plan names the operation
  always @(posedge clk) begin
    if (core_banks_rd_en) begin
      banks_core_rd_data <= bank_mem[core_banks_bank][core_banks_rd_addr];
      banks_core_rd_perr <= active_plan != null && active_code != null &&
          active_plan.cnu_perr_visit ==
          (int'(sched_cnu_op_s0.iteration) - 1) * active_code.rows + int'(sched_cnu_op_s0.layer) &&
          active_plan.cnu_perr_position == int'(sched_cnu_op_s0.position);
    end
    if (core_banks_wr_en) begin
      for (int lane = 0; lane < Lanes; lane++)
      if (core_banks_wr_mask[lane])
        bank_mem[core_banks_bank][core_banks_wr_addr][lane] <= core_banks_wr_data[lane];
    end
  end

  // All-zero codeword with a number of wrong hard decisions
  function automatic void load_bank(bit bank, sched_code code, int wrong);
    for (int column = 0; column < MaxCols; column++)
    for (int lane = 0; lane < Lanes; lane++) begin
      bank_mem[bank][column][lane].frozen = 1'b0;
      bank_mem[bank][column][lane].post   = nyl_post_t'($urandom_range(31, 12));
    end
    for (int index = 0; index < wrong; index++)
    bank_mem[bank][$urandom_range(code.cols-1)][$urandom_range(Lanes-1)].post =
        -nyl_post_t'($urandom_range(8, 1));
  endfunction

  function automatic bit design_empty();
    return u_core.u_sched.sb_busy_q == '0 && u_core.u_sched.inflight_q == '0 &&
        u_core.u_sched.open_q == '0 && u_core.cnu_sched_quiet;
  endfunction

`else

  localparam bit CoreMode = 1'b0;

  `include "nyl_sched_tb_dut.svh"

  nyl_term #(
      .Lanes(Lanes)
  ) u_term (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_term_start     (sched_term_start),
      .sched_term_token     (sched_term_token),
      .sched_term_rows      (sched_term_rows),
      .sched_term_perr_valid(sched_term_perr_valid),
      .sched_term_abort     (sched_term_abort),
      .cnu_term_check_valid (cnu_term_check_valid),
      .cnu_term_check_id    (cnu_term_check_id),
      .cnu_term_check_bits  (cnu_term_check_bits),
      .cnu_term_flip_valid  (cnu_term_flip_valid),
      .cnu_term_flip_seq    (cnu_term_flip_seq),
      .cnu_term_flip        (cnu_term_flip),
      .cnu_term_perr_valid  (cnu_term_perr_valid),
      .cnu_term_perr_mem    (cnu_term_perr_mem),
      .term_verdict_valid   (term_verdict_valid),
      .term_verdict         (term_verdict),
      .term_sched_iterations(term_sched_iterations),
      .term_sched_unsat     (term_sched_unsat),
      .term_sched_mem       (term_sched_mem)
  );

  nyl_sched_tb_cnu #(
      .Lanes(Lanes)
  ) u_cnu (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sched_cnu_op_valid_s0  (sched_cnu_op_valid_s0),
      .sched_cnu_op_s0        (sched_cnu_op_s0),
      .sched_cnu_job          (sched_cnu_job),
      .sched_cnu_flush        (sched_cnu_flush),
      .banks_core_rd_data     ('0),
      .banks_core_rd_perr     (1'b0),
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

  function automatic void load_bank(bit bank, sched_code code, int wrong);
  endfunction

  function automatic bit design_empty();
    return u_sched.sb_busy_q == '0 && u_sched.inflight_q == '0 && u_sched.open_q == '0 &&
        u_cnu.empty();
  endfunction

`endif

  // ===========================================================================
  // Code tables
  // ===========================================================================

  sched_code     codes          [NumCodes];
  nyl_ct_entry_t ct_table       [NumCodes] [MaxEdges];
  int            ct_perr_entry;
  int            ct_perr_read;
  int            ct_entry_reads;

  function automatic void load_slot(int slot, sched_code code);
    codes[slot] = code;
    jobq_code_hdr[slot] = code.header();
    for (int entry = 0; entry < MaxEdges; entry++) begin
      ct_table[slot][entry] = '0;
      if (entry < code.edges()) begin
        ct_table[slot][entry].column = ColW'(code.column[entry]);
        ct_table[slot][entry].shift  = ShiftW'(code.shift[entry]);
      end
    end
  endfunction

  // Read data and parity flag hold until the next read, as in the RAM wrapper
  always @(posedge clk) begin
    if (rst_n && core_ct_rd_en) begin
      int code_slot;
      int entry;
      code_slot = int'(core_ct_rd_addr.code);
      entry = int'(core_ct_rd_addr.entry);
      if (codes[code_slot] == null || entry >= codes[code_slot].edges()) begin
        fail($sformatf("code table read past the table, slot %0d entry %0d", code_slot, entry));
        ct_core_rd_data <= '0;
      end else begin
        ct_core_rd_data <= ct_table[code_slot][entry];
      end
      ct_core_rd_perr <= 1'b0;
      if (entry == ct_perr_entry) begin
        ct_entry_reads++;
        ct_core_rd_perr <= ct_entry_reads == ct_perr_read;
      end
    end
  end

  // ===========================================================================
  // Tokens
  // ===========================================================================

  class sched_tok;
    tok_kind_e  kind;
    nyl_token_t token;
    sched_plan  plan;
    bit         abort_at_accept;
    // Wrong hard decisions in the bank, for the core with its own check node unit
    int         wrong;
  endclass

  sched_tok pending       [$];
  int       last_slot;
  int       issued_tokens;
  int       completed;
  int       decoded;
  int       dropped;
  bit       next_bank;
  int       ready_percent;
  int       gap_max;

  function automatic bit decodes(sched_tok tok);
    return tok.token.loaded && !tok.token.clean && tok.token.status == StSuccess &&
        !tok.abort_at_accept && tok.token.job.desc.limit != '0;
  endfunction

  function automatic nyl_token_t pass_result(sched_tok tok);
    nyl_token_t result;
    result = tok.token;
    if (tok.token.status != StSuccess) return result;
    if (tok.abort_at_accept) begin
      result.status = StAborted;
      result.mem = MemNone;
      result.iterations = '0;
      result.unsat = '0;
    end else if (!tok.token.loaded) begin
      return result;
    end else if (tok.token.clean) begin
      result.iterations = '0;
      result.unsat = '0;
    end else begin
      result.status = StLimit;
      result.iterations = '0;
    end
    return result;
  endfunction

  function automatic sched_tok new_tok(tok_kind_e kind, int slot, int limit, int window, int unsat);
    sched_tok tok;
    tok = new();
    tok.kind = kind;
    tok.plan = new();
    tok.token = '0;
    tok.token.job.slot = SlotW'($urandom_range(DataSlots - 1));
    tok.token.job.desc.tag = TagW'($urandom);
    tok.token.job.desc.code = CodeW'(slot);
    tok.token.job.desc.planes = PlanesW'($urandom_range(3, 1));
    tok.token.job.desc.offset = OffsetW'($urandom);
    tok.token.job.desc.ed_enable = 1'($urandom);
    tok.token.job.desc.limit = IterW'(limit);
    tok.token.job.desc.stall_window = StallW'(window);
    for (int k = 0; k < NumLlr; k++) tok.token.job.desc.llr[k] = LlrW'($urandom);
    for (int k = 0; k < NumThr; k++) tok.token.job.desc.threshold[k] = ThrW'($urandom);
    tok.token.loaded = 1'b1;
    tok.token.status = StSuccess;
    tok.token.mem = MemNone;
    tok.token.unsat = UnsatW'(unsat);
    return tok;
  endfunction

  function automatic int random_unsat(sched_code code);
    return $urandom_range(code.rows * code.z, 1);
  endfunction

  // Neighbours never share a queue slot, so an abort flag raised for one
  // token cannot reach the other
  function automatic void add(sched_tok tok);
    while (int'(tok.token.job.slot) == last_slot)
    tok.token.job.slot = SlotW'($urandom_range(DataSlots - 1));
    last_slot = int'(tok.token.job.slot);
    tok.token.bank = next_bank;
    next_bank = !next_bank;
    pending.push_back(tok);
    issued_tokens++;
  endfunction

  // Converges after a run of clean layers ending at the given visit
  function automatic sched_tok plan_converge(int slot, int stop_visit, int window);
    sched_code code;
    sched_tok  tok;
    code = codes[slot];
    tok = new_tok(
        KindConverge,
        slot,
        stop_visit / code.rows + 1 + $urandom_range(
            2
        ),
        window,
        random_unsat(
            code)
    );
    for (int v = 0; v <= stop_visit + 3 * code.rows; v++) begin
      if (v > stop_visit) tok.plan.add_random(code.z);
      else if (v > stop_visit - code.rows) tok.plan.add_clean();
      else tok.plan.add_dirty(code.z);
    end
    return tok;
  endfunction

  function automatic sched_tok plan_dirty(tok_kind_e kind, int slot, int limit, int window,
                                          int unsat);
    sched_code code;
    sched_tok  tok;
    code = codes[slot];
    tok  = new_tok(kind, slot, limit, window, unsat);
    for (int v = 0; v < (limit + 2) * code.rows; v++) tok.plan.add_dirty(code.z);
    return tok;
  endfunction

  function automatic sched_tok plan_abort(int slot, int visit);
    sched_code code;
    sched_tok  tok;
    code = codes[slot];
    tok = plan_dirty(KindAbort, slot, visit / code.rows + 3, 0, random_unsat(code));
    tok.plan.abort_visit = visit;
    tok.plan.abort_position = $urandom_range(code.degree[visit%code.rows] - 1);
    return tok;
  endfunction

  function automatic sched_tok plan_code_parity(int slot, int visit);
    sched_code code;
    sched_tok  tok;
    int        layer;
    code = codes[slot];
    layer = visit % code.rows;
    tok = plan_dirty(KindCodeParity, slot, visit / code.rows + 3, 0, random_unsat(code));
    tok.plan.ct_perr_entry = code.layer_first[layer] + $urandom_range(code.degree[layer] - 1);
    tok.plan.ct_perr_read = visit / code.rows + 1;
    return tok;
  endfunction

  function automatic sched_tok plan_cnu_parity(int slot, int visit);
    sched_code code;
    sched_tok  tok;
    nyl_mem_e  memories[4] = '{MemPosterior, MemSign, MemMagnitude, MemQFifo};
    code = codes[slot];
    tok = plan_dirty(KindCnuParity, slot, visit / code.rows + 3, 0, random_unsat(code));
    tok.plan.cnu_perr_visit = visit;
    tok.plan.cnu_perr_position = $urandom_range(code.degree[visit%code.rows] - 1);
    tok.plan.cnu_perr_mem = memories[$urandom_range(3)];
    return tok;
  endfunction

  function automatic sched_tok plan_random(int slot);
    sched_code code;
    sched_tok  tok;
    int        limit;
    code  = codes[slot];
    limit = $urandom_range(4, 1);
    tok   = new_tok(KindRandom, slot, limit, $urandom_range(3), random_unsat(code));
    for (int v = 0; v < (limit + 2) * code.rows; v++) begin
      if ($urandom_range(2) == 0) tok.plan.add_clean();
      else if ($urandom_range(5) == 0) tok.plan.add_random(code.z);
      else tok.plan.add_dirty(code.z);
    end
    unique case ($urandom_range(
        9
    ))
      0: begin
        tok.plan.abort_visit = $urandom_range(limit * code.rows - 1);
        tok.plan.abort_position = $urandom_range(code.degree[tok.plan.abort_visit%code.rows] - 1);
      end
      1: begin
        tok.plan.ct_perr_entry = $urandom_range(code.edges() - 1);
        tok.plan.ct_perr_read  = $urandom_range(limit, 1);
      end
      2: begin
        tok.plan.cnu_perr_visit = $urandom_range(limit * code.rows - 1);
        tok.plan.cnu_perr_mem   = MemSign;
      end
      default: ;
    endcase
    return tok;
  endfunction

  // Tokens that pass the core without decoding
  function automatic sched_tok plan_pass(int slot);
    sched_tok tok;
    tok = new_tok(KindPass, slot, $urandom_range(5, 1), 0, random_unsat(codes[slot]));
    unique case ($urandom_range(
        5
    ))
      0: tok.token.clean = 1'b1;
      1: tok.token.job.desc.limit = '0;
      2: tok.abort_at_accept = 1'b1;
      3: begin
        tok.token.loaded = 1'b0;
        tok.token.status = StInputError;
        tok.token.unsat  = '0;
      end
      4: begin
        tok.token.status = StParityError;
        tok.token.mem = MemCodeB;
        tok.token.unsat = '0;
      end
      default: begin
        tok.token.clean = 1'b1;
        tok.abort_at_accept = 1'b1;
      end
    endcase
    return tok;
  endfunction

  // ===========================================================================
  // Coverage
  // ===========================================================================

  // Stop layer positions per code slot and stop reason
  int stop_seen[NumCodes][6][MaxRows];
  int length_checks[NumCodes];

  function automatic void clear_coverage();
    for (int slot = 0; slot < NumCodes; slot++) begin
      length_checks[slot] = 0;
      for (int reason = 0; reason < 6; reason++)
      for (int layer = 0; layer < MaxRows; layer++) stop_seen[slot][reason][layer] = 0;
    end
  endfunction

  // ===========================================================================
  // Current token
  // ===========================================================================

  sched_tok         presented;
  sched_tok         current;
  sched_issue_model issue_model;
  sched_term_model  term_model;
  longint           accept_cycle;
  longint           first_read;
  longint           stop_cycle;
  longint           last_progress;
  int               op_index;
  int               verdict_index;
  int               stall_run;
  int               busy_cycles;
  int               flush_count;
  int               iteration_first     [$];
  bit               stopped;
  force_e           forced;
  longint           forced_cycle;
  nyl_mem_e         forced_mem;
  int               forced_over_natural;
  int               seen_count          [$];
  bit               seen_flip           [$];
  nyl_token_t       expected;
  int               gap;
  bit               in_reset;

  function automatic int visits_needed(sched_tok tok);
    return (int'(tok.token.job.desc.limit) + 2) * codes[tok.token.job.desc.code].rows;
  endfunction

  function automatic void on_accept();
    sched_code code;
    int        perr_visit;
    int        perr_position;
    int        bad_entry;
    current = presented;
    presented = null;
    accept_cycle = cycle;
    last_progress = cycle;
    first_read = -1;
    stop_cycle = -1;
    op_index = 0;
    verdict_index = 0;
    stall_run = 0;
    busy_cycles = 0;
    flush_count = 0;
    iteration_first.delete();
    seen_count.delete();
    seen_flip.delete();
    stopped  = 1'b0;
    forced   = ForceNone;
    expected = pass_result(current);
    if (ingest_core_tok != current.token) fail("token at the port differs from the one presented");
    if (!decodes(current)) return;
    code = codes[current.token.job.desc.code];
    active_plan = current.plan;
    active_code = code;
    ct_perr_entry = current.plan.ct_perr_entry;
    ct_perr_read = current.plan.ct_perr_read;
    ct_entry_reads = 0;
    perr_visit = -1;
    perr_position = 0;
    if (current.plan.ct_perr_entry >= 0) begin
      for (int layer = 0; layer < code.rows; layer++)
      if (current.plan.ct_perr_entry >= code.layer_first[layer] &&
            current.plan.ct_perr_entry < code.layer_first[layer] + code.degree[layer]) begin
        perr_visit = (current.plan.ct_perr_read - 1) * code.rows + layer;
        perr_position = current.plan.ct_perr_entry - code.layer_first[layer];
      end
    end
    // A column outside the code fails its first read like a copy A parity error
    bad_entry = code.first_bad_entry();
    if (bad_entry >= 0) begin
      for (int layer = 0; layer < code.rows; layer++)
      if (bad_entry >= code.layer_first[layer] &&
            bad_entry < code.layer_first[layer] + code.degree[layer] &&
            (perr_visit < 0 || layer < perr_visit ||
             (layer == perr_visit && bad_entry - code.layer_first[layer] < perr_position))) begin
        perr_visit = layer;
        perr_position = bad_entry - code.layer_first[layer];
      end
    end
    issue_model = new();
    issue_model.run(code, visits_needed(current), perr_visit, perr_position);
    term_model = new(
        code.rows,
        int'(current.token.job.desc.limit),
        int'(current.token.job.desc.stall_window),
        int'(current.token.unsat)
    );
  endfunction

  function automatic void on_op();
    sched_code code;
    nyl_op_t   op;
    nyl_op_t   want;
    int        v;
    int        p;
    int        layer;
    int        entry;
    op = sched_cnu_op_s0;
    if (current == null || !decodes(current)) begin
      fail("operation issued without a decoded token");
      return;
    end
    if (stopped) begin
      fail("operation issued after the stop verdict");
      return;
    end
    code = codes[current.token.job.desc.code];
    if (op_index >= issue_model.issue.size()) begin
      fail($sformatf("operation %0d beyond the model's %0d", op_index, issue_model.issue.size()));
      return;
    end
    v = issue_model.visit[op_index];
    p = issue_model.position[op_index];
    layer = v % code.rows;
    entry = code.layer_first[layer] + p;
    want = '0;
    want.seq = SeqW'(v);
    want.layer = RowW'(layer);
    want.iteration = IterW'((v / code.rows + 1 > 255) ? 255 : v / code.rows + 1);
    want.edge_index = EdgeW'(entry);
    want.position = DegW'(p);
    want.column = ColW'(code.column[entry]);
    want.shift = ShiftW'(code.shift[entry]);
    want.first = p == 0;
    want.last = p == code.degree[layer] - 1;
    want.fresh = v < code.rows;
    want.final_layer = layer == code.rows - 1;
    want.void_op = issue_model.void_op[op_index];
    if (op != want) fail($sformatf("operation %0d is %p, expected %p", op_index, op, want));

    // Issue cycle and stalls against the issue model
    if (op_index == 0) begin
      first_read = cycle;
      if (cycle - accept_cycle > StartBound)
        fail($sformatf("first read %0d cycles after the token", cycle - accept_cycle));
    end else begin
      if (cycle != first_read + issue_model.issue[op_index])
        fail($sformatf(
             "operation %0d (visit %0d position %0d) issued at +%0d, expected +%0d",
             op_index,
             v,
             p,
             cycle - first_read,
             issue_model.issue[op_index]
             ));
      if (stall_run != issue_model.stall[op_index])
        fail($sformatf(
             "operation %0d: %0d stall cycles, expected %0d",
             op_index,
             stall_run,
             issue_model.stall[op_index]
             ));
    end
    stall_run = 0;

    if (p == 0 && layer == 0) iteration_first.push_back(int'(cycle - first_read));

    // Faults tied to this operation
    if (sched_term_perr_valid != (want.void_op && (p == 0 || !issue_model.void_op[op_index-1])))
      fail("copy A parity report does not match the bad entry");
    if (sched_term_perr_valid && forced == ForceNone) begin
      forced = ForceParity;
      forced_cycle = cycle;
      forced_mem = MemCodeA;
    end
    if (current.plan.abort_visit == v && current.plan.abort_position == p) begin
      jobq_abort[current.token.job.slot] <= 1'b1;
      if (forced == ForceNone) begin
        forced = ForceAbort;
        forced_cycle = cycle + 1;
      end
    end
    op_index++;
  endfunction

  // ===========================================================================
  // Read after write
  // ===========================================================================

  // Reads wait here, in issue order, until their write slot retires. A read
  // of a column with a write of another layer visit still outstanding breaks
  // the rule, also when that write retires in the cycle of the read.
  typedef struct {
    int              column;
    logic [SeqW-1:0] seq;
    bit              void_op;
  } raw_op_t;

  raw_op_t raw_ops[$];
  int      raw_outstanding[int];
  int      early_retires;
  int      repeat_reads;

  function automatic void raw_issue();
    int column;
    column = int'(sched_cnu_op_s0.column);
    if (!sched_cnu_op_s0.void_op) begin
      foreach (raw_ops[index])
      if (!raw_ops[index].void_op && raw_ops[index].column == column &&
            raw_ops[index].seq != sched_cnu_op_s0.seq) begin
        fail($sformatf("column %0d read while a write of an earlier layer visit is outstanding",
                       column));
        break;
      end
      if (raw_outstanding.exists(column) && raw_outstanding[column] != 0) repeat_reads++;
      raw_outstanding[column] = raw_outstanding.exists(column) ? raw_outstanding[column] + 1 : 1;
    end
    raw_ops.push_back('{column: column, seq: sched_cnu_op_s0.seq,
                        void_op: sched_cnu_op_s0.void_op});
  endfunction

  function automatic void raw_retire();
    raw_op_t op;
    if (raw_ops.size() == 0) begin
      fail("write slot retired with no read outstanding");
      return;
    end
    op = raw_ops.pop_front();
    if (int'(cnu_sched_retire_column) != op.column)
      fail($sformatf("column %0d retired, the oldest read is of column %0d",
                     cnu_sched_retire_column, op.column));
    if (!op.void_op) begin
      raw_outstanding[op.column]--;
      if (raw_outstanding[op.column] != 0) early_retires++;
    end
  endfunction

  function automatic void raw_clear();
    raw_ops.delete();
    raw_outstanding.delete();
  endfunction

  function automatic nyl_status_e status_of(nyl_stop_e stop);
    unique case (stop)
      StopLimit:  return StLimit;
      StopStall:  return StStall;
      StopAbort:  return StAborted;
      StopParity: return StParityError;
      default:    return StSuccess;
    endcase
  endfunction

  function automatic void on_verdict();
    nyl_stop_e natural;
    nyl_stop_e forced_stop;
    int        iterations;
    int        unsat;
    int        owed;
    sched_code code;
    if (current == null || !decodes(current) || stopped) begin
      fail("verdict outside a decoded codeword");
      return;
    end
    code = codes[current.token.job.desc.code];
    if (term_verdict.seq != SeqW'(verdict_index)) fail("verdict out of order");
    if (verdict_index >= seen_count.size() || verdict_index >= seen_flip.size()) begin
      fail("verdict before the check and flip reports of its layer");
      return;
    end
    if (!CoreMode && (seen_count[verdict_index] != current.plan.count(
            verdict_index
        ) || seen_flip[verdict_index] != current.plan.flip(
            verdict_index
        )))
      fail("check node model reports differ from the plan");
    natural =
        term_model.next(seen_count[verdict_index], seen_flip[verdict_index], iterations, unsat);
    forced_stop = (forced == ForceAbort) ? StopAbort : StopParity;

    // An abort or parity error is in every verdict from a few cycles after it
    if (forced == ForceNone || cycle <= forced_cycle) begin
      if (term_verdict.stop != natural)
        fail($sformatf(
             "verdict %0d is %s, expected %s",
             verdict_index,
             term_verdict.stop.name(),
             natural.name()
             ));
    end else if (cycle < forced_cycle + ForcedLatency) begin
      if (term_verdict.stop != natural && term_verdict.stop != forced_stop)
        fail($sformatf(
             "verdict %0d is %s, expected %s or %s",
             verdict_index,
             term_verdict.stop.name(),
             natural.name(),
             forced_stop.name()
             ));
    end else if (term_verdict.stop != forced_stop) begin
      fail($sformatf(
           "verdict %0d is %s, expected %s",
           verdict_index,
           term_verdict.stop.name(),
           forced_stop.name()
           ));
    end

    if (term_verdict.stop != StopNone) begin
      stopped = 1'b1;
      stop_cycle = cycle;
      expected.status = status_of(term_verdict.stop);
      expected.mem = MemNone;
      if (term_verdict.stop == natural) begin
        expected.iterations = IterW'(iterations);
        expected.unsat = UnsatW'(unsat);
      end else begin
        expected.iterations = '0;
        expected.unsat = '0;
        if (forced == ForceParity) expected.mem = forced_mem;
      end
      stop_seen[current.token.job.desc.code][int'(term_verdict.stop)][verdict_index%code.rows]++;
      if (term_verdict.stop == forced_stop && natural != StopNone) forced_over_natural++;

      // Every read the rules allowed before the stop has issued
      owed = 0;
      foreach (issue_model.issue[k]) if (first_read + issue_model.issue[k] < cycle) owed++;
      if (owed != op_index)
        fail($sformatf("%0d reads issued before the stop, the rules allow %0d", op_index, owed));
    end
    if (current.plan.abort_verdict == verdict_index) begin
      jobq_abort[current.token.job.slot] <= 1'b1;
      if (forced == ForceNone) begin
        forced = ForceAbort;
        forced_cycle = cycle + 1;
      end
    end
    verdict_index++;
  endfunction

  function automatic void on_handover();
    sched_code code;
    if (current == null) begin
      fail("hand-over without a token");
      return;
    end
    if (core_out_tok != expected)
      fail($sformatf(
           "%s token handed on as %p, expected %p", current.kind.name(), core_out_tok, expected));
    if (!design_empty()) fail("scoreboard, credits or check node unit not empty at hand-over");
    if (decodes(current)) begin
      code = codes[current.token.job.desc.code];
      if (!stopped) fail("hand-over before a stop verdict");
      if (flush_count != 1) fail($sformatf("%0d flushes for one codeword", flush_count));
      if (busy_cycles != cycle - accept_cycle)
        fail($sformatf("busy for %0d cycles, held for %0d", busy_cycles, cycle - accept_cycle));
      for (int t = 1; t + 1 < iteration_first.size(); t++) begin
        int length;
        length = iteration_first[t+1] - iteration_first[t];
        if (length != issue_model.iteration_length(code, t + 1))
          fail($sformatf(
               "iteration %0d took %0d cycles, model %0d",
               t + 1,
               length,
               issue_model.iteration_length(
                   code, t + 1
               )
               ));
        // Void reads of a bad entry skip the scoreboard, so such runs are not steady
        if (code.iteration_length != 0 && current.plan.ct_perr_entry < 0) begin
          length_checks[current.token.job.desc.code]++;
          if (length != code.iteration_length)
            fail($sformatf(
                 "%s: steady iteration of %0d cycles, the code file gives %0d",
                 code.name,
                 length,
                 code.iteration_length
                 ));
        end
      end
      decoded++;
    end else begin
      if (busy_cycles != 0 || flush_count != 0 || op_index != 0)
        fail("a token that is not decoded kept the core busy");
    end
    if (verbose)
      $display(
          "cycle %0d: %s token on slot %0d handed on as %s after %0d verdicts, %0d reads",
          cycle,
          current.kind.name(),
          current.token.job.desc.code,
          core_out_tok.status.name(),
          verdict_index,
          op_index
      );
    jobq_abort[current.token.job.slot] <= 1'b0;
    current = null;
    completed++;
    last_progress = cycle;
  endfunction

  // ===========================================================================
  // Monitor and drivers
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      // A token waits at the port through reset, so it meets the first cycle after
      if (core_ingest_tok_ready || core_out_tok_valid || sched_cnu_op_valid_s0 || core_ct_rd_en)
        fail("a port is active in reset");
      if (current != null) dropped++;
      current = null;
      jobq_abort <= '0;
      if (presented == null && pending.size() != 0) begin
        presented = pending.pop_front();
        ingest_core_tok_valid <= 1'b1;
        ingest_core_tok <= presented.token;
      end
      if (presented != null && presented.abort_at_accept)
        jobq_abort[presented.token.job.slot] <= 1'b1;
      ct_perr_entry = -1;
      gap = 0;
      in_reset = 1'b1;
      raw_clear();
      last_progress = cycle;
    end else begin
      if (in_reset && core_ingest_tok_ready) fail("token ready in the first cycle after reset");
      in_reset = 1'b0;
      // Verdicts before operations, so a read in the stop cycle is caught. A
      // check node parity report wins over a copy A report in the same cycle.
      if (term_verdict_valid) on_verdict();
      if (cnu_term_perr_valid && current != null && !stopped && forced == ForceNone) begin
        forced = ForceParity;
        forced_cycle = cycle;
        forced_mem = cnu_term_perr_mem;
      end
      if (sched_cnu_op_valid_s0) begin
        on_op();
        raw_issue();
      end
      if (cnu_sched_retire_valid) raw_retire();
      if (sched_cnu_flush) raw_clear();
      if (sched_core_stall) begin
        if (first_read < 0) fail("stall before the first read");
        stall_run++;
      end
      if (current != null && !stopped) begin
        if (cnu_term_check_valid) seen_count.push_back($countones(cnu_term_check_bits));
        if (cnu_term_flip_valid) seen_flip.push_back(cnu_term_flip);
      end
      if (sched_cnu_flush) flush_count++;
      if (sched_core_busy) begin
        busy_cycles++;
        if (current == null) fail("busy without a token");
      end
      if (core_out_tok_valid && out_core_tok_ready) on_handover();
      if (ingest_core_tok_valid && core_ingest_tok_ready) begin
        on_accept();
        ingest_core_tok_valid <= 1'b0;
        gap = $urandom_range(gap_max);
      end else if (!ingest_core_tok_valid && presented == null && pending.size() != 0) begin
        if (gap > 0) begin
          gap--;
        end else begin
          presented = pending.pop_front();
          ingest_core_tok_valid <= 1'b1;
          ingest_core_tok <= presented.token;
          if (decodes(presented))
            load_bank(presented.token.bank, codes[presented.token.job.desc.code], presented.wrong);
          if (presented.abort_at_accept) jobq_abort[presented.token.job.slot] <= 1'b1;
        end
      end

      // Abort flags of slots that no token uses
      if ($urandom_range(7) == 0) begin
        int slot;
        slot = $urandom_range(QueueDepth - 1, DataSlots);
        jobq_abort[slot] <= !jobq_abort[slot];
      end

      if (cycle - last_progress > Watchdog) $fatal(1, "no token moved for %0d cycles", Watchdog);
    end
    out_core_tok_ready <= $urandom_range(99) < ready_percent;
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task automatic reset_for(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic drain();
    while (pending.size() != 0 || presented != null || current != null) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_stops(int slot, int reason, string label);
    for (int layer = 0; layer < codes[slot].rows; layer++)
      if (stop_seen[slot][reason][layer] == 0)
        fail($sformatf("%s: no %s stop at layer %0d", codes[slot].name, label, layer));
  endtask

  // Faults aimed at every layer until each layer has seen the stop
  task automatic cover_layers(int slot, tok_kind_e kind, int reason);
    sched_code code;
    code = codes[slot];
    for (int round = 0; round < 8; round++) begin
      bit missing;
      missing = 1'b0;
      for (int layer = 0; layer < code.rows; layer++) begin
        int visit;
        if (stop_seen[slot][reason][layer] != 0) continue;
        missing = 1'b1;
        visit   = code.rows * $urandom_range(1, 0) + layer + round % 2;
        unique case (kind)
          KindAbort:      add(plan_abort(slot, visit));
          KindCodeParity: add(plan_code_parity(slot, visit));
          default:        add(plan_cnu_parity(slot, visit));
        endcase
        if ($urandom_range(3) == 0) add(plan_pass(slot));
      end
      if (!missing) break;
      drain();
    end
  endtask

  sched_code file_codes[NumCodes];
  bit        usable    [NumCodes] = '{default: 1'b1};
  string     codes_dir;
  bit        verbose;

  // ===========================================================================
  // Scheduler and termination with the check node model
  // ===========================================================================

  task automatic sched_sequence();
    // Convergence at every layer, back to back, with tokens passing between
    for (int slot = 0; slot < NumCodes; slot++) begin
      for (int layer = 0; layer < codes[slot].rows; layer++) begin
        int visit;
        visit = (layer == codes[slot].rows - 1) ? layer : codes[slot].rows + layer;
        add(plan_converge(slot, visit, 0));
        if (layer % 3 == 0) add(plan_pass(slot));
      end
    end
    drain();
    for (int slot = 0; slot < NumCodes; slot++) check_stops(slot, StopConverged, "converged");

    // A flip in the last layer of a clean run restarts the run
    for (int slot = 0; slot < NumCodes; slot++) begin
      sched_tok tok;
      int       rows;
      rows = codes[slot].rows;
      tok  = new_tok(KindConverge, slot, 4, 0, random_unsat(codes[slot]));
      for (int v = 0; v < rows - 1; v++) tok.plan.add_clean();
      tok.plan.counts.push_back(0);
      tok.plan.flips.push_back(1'b1);
      for (int v = 0; v < 3 * rows; v++) tok.plan.add_clean();
      add(tok);
    end
    drain();
    for (int slot = 0; slot < NumCodes; slot++)
      if (stop_seen[slot][StopConverged][codes[slot].rows-1] < 2)
        fail($sformatf("%s: no convergence after a late flip", codes[slot].name));

    // Limit and stall at several settings, with output backpressure
    ready_percent = 40;
    gap_max = 3;
    for (int slot = 0; slot < NumCodes; slot++) begin
      for (int limit = 1; limit <= 3; limit++) begin
        add(plan_dirty(KindLimit, slot, limit, 0, random_unsat(codes[slot])));
        add(plan_dirty(KindStall, slot, limit + 2, limit, 1));
        add(plan_pass(slot));
      end
      add(plan_dirty(KindLimit, slot, 1, 1, 1));
    end
    // Iteration counts equal to the best count do not reset the stall counter
    for (int slot = 0; slot < NumCodes; slot++) begin
      for (int window = 1; window <= 3; window++) begin
        sched_tok tok;
        int       rows;
        rows = codes[slot].rows;
        tok  = new_tok(KindStall, slot, window + 2, window, 0);
        for (int v = 0; v < (window + 4) * rows; v++) begin
          tok.plan.counts.push_back(v % rows + 1);
          tok.plan.flips.push_back(1'b0);
        end
        tok.token.unsat = UnsatW'(rows * (rows + 1) / 2);
        add(tok);
      end
    end
    drain();
    for (int slot = 0; slot < NumCodes; slot++) begin
      if (stop_seen[slot][StopLimit][codes[slot].rows-1] == 0) fail("no limit stop");
      if (stop_seen[slot][StopStall][codes[slot].rows-1] == 0) fail("no stall stop");
    end

    // Abort and parity stops at every layer
    ready_percent = 70;
    for (int slot = 0; slot < NumCodes; slot++) begin
      cover_layers(slot, KindAbort, StopAbort);
      check_stops(slot, StopAbort, "abort");
      cover_layers(slot, KindCodeParity, StopParity);
      check_stops(slot, StopParity, "parity");
    end
    clear_coverage();
    for (int slot = 0; slot < NumCodes; slot++) begin
      cover_layers(slot, KindCnuParity, StopParity);
      check_stops(slot, StopParity, "check node parity");
    end

    // Abort and parity errors meeting a converging layer
    forced_over_natural = 0;
    for (int slot = 0; slot < NumCodes; slot++) begin
      for (int index = 0; index < 4; index++) begin
        sched_tok tok;
        int       visit;
        visit = codes[slot].rows + $urandom_range(codes[slot].rows - 1);
        tok = plan_converge(slot, visit, 0);
        tok.plan.abort_verdict = visit - 1;
        add(tok);
        tok = plan_converge(slot, visit, 0);
        tok.plan.cnu_perr_verdict = visit - 1;
        tok.plan.cnu_perr_mem = MemMagnitude;
        add(tok);
      end
    end
    drain();
    if (forced_over_natural < 2 * 4 * NumCodes)
      fail($sformatf("abort or parity won over convergence %0d times", forced_over_natural));

    // Two parity errors in one codeword report the first memory
    for (int slot = 0; slot < NumCodes; slot++) begin
      for (int order = 0; order < 2; order++) begin
        sched_tok tok;
        int       layer;
        layer = $urandom_range(codes[slot].rows - 1);
        tok = plan_code_parity(slot, codes[slot].rows + layer);
        tok.plan.ct_perr_entry = codes[slot].layer_first[layer] + 3 * (1 - order);
        tok.plan.cnu_perr_visit = codes[slot].rows + layer;
        tok.plan.cnu_perr_position = 3 * order;
        tok.plan.cnu_perr_mem = MemSign;
        add(tok);
      end
    end
    drain();

    // Pass-through tokens only
    for (int index = 0; index < 24; index++) add(plan_pass($urandom_range(NumCodes - 1)));
    drain();

    // Reset while a codeword decodes, then a token in the first cycle after it
    add(plan_dirty(KindLimit, 0, 3, 0, 7));
    add(plan_converge(2, 9, 0));
    while (current == null || op_index < 200) @(posedge clk);
    reset_for(3);
    drain();

    // Random tables in slot 3, then tables that repeat columns in every row,
    // then repeats with one column outside the code
    early_retires = 0;
    repeat_reads  = 0;
    for (int table_index = 0; table_index < 10; table_index++) begin
      sched_code random_code;
      random_code = new();
      random_code.randomize_table($sformatf("random%0d", table_index), table_index >= 4,
                                  table_index >= 8);
      if (table_index >= 4 && random_code.repeat_rows() == 0)
        fail($sformatf("%s repeats no column", random_code.name));
      load_slot(3, random_code);
      for (int index = 0; index < 8; index++) begin
        add(plan_random(3));
        if ($urandom_range(3) == 0) add(plan_pass(3));
      end
      drain();
    end
    load_slot(3, file_codes[3]);
    $display("nyl_sched_tb: repeated columns read %0d times, %0d writes retired before the last",
             repeat_reads, early_retires);
    if (early_retires == 0) fail("no write of a repeated column retired before the last one");

    // Random mix on the file codes
    gap_max = 2;
    for (int index = 0; index < random_tokens; index++) begin
      int slot;
      slot = $urandom_range(NumCodes - 1);
      ready_percent = $urandom_range(100, 30);
      unique case ($urandom_range(
          4
      ))
        0: add(plan_pass(slot));
        1:
        add(plan_converge(
            slot, $urandom_range(3 * codes[slot].rows - 1, codes[slot].rows - 1), $urandom_range(3)
            ));
        default: add(plan_random(slot));
      endcase
    end
    drain();

    for (int slot = 0; slot < NumCodes; slot++)
      if (length_checks[slot] == 0)
        fail($sformatf("%s: steady iteration length never measured", codes[slot].name));

  endtask

  // ===========================================================================
  // Core with its own check node unit
  // ===========================================================================

  // Stops come from real check updates here, so the plans only set the limit,
  // the stall window, the wrong bits and the faults
  task automatic core_sequence();
    int slots[$];
    foreach (codes[slot]) if (usable[slot]) slots.push_back(slot);
    if (slots.size() == 0) $fatal(1, "no code matches %0d lanes", Lanes);
    gap_max = 2;
    for (int index = 0; index < random_tokens; index++) begin
      int       slot;
      sched_tok tok;
      slot = slots[(index/8)%slots.size()];
      ready_percent = $urandom_range(100, 40);
      unique case (index % 8)
        0: tok = plan_dirty(KindConverge, slot, 4, 0, random_unsat(codes[slot]));
        1: tok = plan_dirty(KindLimit, slot, 3, 0, random_unsat(codes[slot]));
        2: tok = plan_dirty(KindStall, slot, 6, $urandom_range(2, 1), 1);
        3: tok = plan_abort(slot, $urandom_range(2 * codes[slot].rows - 1));
        4: tok = plan_code_parity(slot, $urandom_range(2 * codes[slot].rows - 1));
        5: tok = plan_cnu_parity(slot, $urandom_range(2 * codes[slot].rows - 1));
        default: tok = plan_pass(slot);
      endcase
      tok.wrong = $urandom_range(codes[slot].cols * Lanes / 3, codes[slot].cols * Lanes / 8);
      if (tok.kind == KindConverge) begin
        tok.wrong = $urandom_range(6, 1);
        tok.token.job.desc.ed_enable = 1'b0;
        tok.token.job.desc.offset = OffsetW'(1);
      end
      add(tok);
    end
    drain();
    foreach (slots[index]) begin
      if (length_checks[slots[index]] == 0)
        fail($sformatf("%s: steady iteration length never measured", codes[slots[index]].name));
    end
    for (int reason = 1; reason < 6; reason++) begin
      int total;
      total = 0;
      foreach (slots[index])
      for (int layer = 0; layer < MaxRows; layer++) total += stop_seen[slots[index]][reason][layer];
      if (total == 0) fail($sformatf("no stop of kind %0d", reason));
    end
  endtask

  int seed;
  int random_tokens;

  initial begin
    string names[NumCodes] = '{"default", "hazard", "small", "small_hazard"};

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("codes=%s", codes_dir)) $fatal(1, "+codes=<directory> is required");
    if (!$value$plusargs("random=%d", random_tokens)) random_tokens = 60;
    void'($urandom(seed));
    $display("nyl_sched_tb: seed %0d", seed);

    errors = 0;
    issued_tokens = 0;
    completed = 0;
    decoded = 0;
    dropped = 0;
    next_bank = 1'b0;
    ready_percent = 100;
    gap_max = 0;
    presented = null;
    current = null;
    gap = 0;
    in_reset = 1'b0;
    last_slot = -1;
    ct_perr_entry = -1;
    jobq_abort = '0;
    ingest_core_tok_valid = 1'b0;
    ingest_core_tok = '0;
    out_core_tok_ready = 1'b1;
    clear_coverage();
    foreach (codes[slot]) begin
      file_codes[slot] = new();
      file_codes[slot].load({codes_dir, "/", names[slot], ".code"});
      load_slot(slot, file_codes[slot]);
    end
    if (CoreMode) begin
      foreach (codes[slot]) if (codes[slot].z != Lanes) usable[slot] = 1'b0;
    end

    // A falling edge before the first clock edge resets every flop at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (CoreMode) core_sequence();
    else sched_sequence();

    foreach (codes[slot])
    if (length_checks[slot] != 0)
      $display(
          "nyl_sched_tb: %s steady iteration %0d cycles, measured %0d times",
          codes[slot].name,
          codes[slot].iteration_length,
          length_checks[slot]
      );
    $display("nyl_sched_tb: %0d tokens, %0d decoded, %0d dropped by reset, %0d errors", completed,
             decoded, dropped, errors);
    if (completed + dropped != issued_tokens) fail("tokens lost");
    if (errors != 0) $fatal(1, "nyl_sched_tb: FAILED");
    $display("nyl_sched_tb: PASSED");
    $finish;
  end

endmodule
