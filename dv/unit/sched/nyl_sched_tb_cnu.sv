// =============================================================================
// nyl_sched_tb_cnu.sv
// Check node unit timing model for the scheduler testbench
// =============================================================================

// Pops, retires and reports keep the latencies of the core pipeline contract.
// Check bits and flips come from the plan of the codeword being decoded.
module nyl_sched_tb_cnu
  import nyl_pkg::*;
  import nyl_sched_tb_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          sched_cnu_op_valid_s0,
    input  nyl_op_t                       sched_cnu_op_s0,
    input  nyl_job_desc_t                 sched_cnu_job,
    input  logic                          sched_cnu_flush,
    input  nyl_post_lane_t [   Lanes-1:0] banks_core_rd_data,
    input  logic                          banks_core_rd_perr,
    output logic                          core_banks_wr_en,
    output logic           [    ColW-1:0] core_banks_wr_addr,
    output logic           [   Lanes-1:0] core_banks_wr_mask,
    output nyl_post_lane_t [   Lanes-1:0] core_banks_wr_data,
    output logic                          cnu_sched_pop,
    output logic                          cnu_sched_layer_popped,
    output logic                          cnu_sched_retire_valid,
    output logic           [    ColW-1:0] cnu_sched_retire_column,
    output logic                          cnu_sched_quiet,
    output logic                          cnu_term_check_valid,
    output nyl_layer_id_t                 cnu_term_check_id,
    output logic           [   Lanes-1:0] cnu_term_check_bits,
    output logic                          cnu_term_flip_valid,
    output logic           [    SeqW-1:0] cnu_term_flip_seq,
    output logic                          cnu_term_flip,
    output logic                          cnu_term_perr_valid,
    output nyl_mem_e                      cnu_term_perr_mem,
    input  logic                          term_verdict_valid,
    input  nyl_verdict_t                  term_verdict,
    output logic                          cnu_core_useful,
    output logic           [LaneCntW-1:0] cnu_core_post_lanes,
    output logic           [LaneCntW-1:0] cnu_core_sign_lanes,
    output logic           [LaneCntW-1:0] cnu_core_mag_lanes
);

  // ===========================================================================
  // Event calendar
  // ===========================================================================

  longint        now;
  bit            pop_at            [longint];
  bit            layer_popped_at   [longint];
  int            retire_column_at  [longint];
  int            retire_visit_at   [longint];
  bit            retire_void_at    [longint];
  bit            retire_last_at    [longint];
  int            flip_visit_at     [longint];
  int            flip_seq_at       [longint];
  int            check_visit_at    [longint];
  nyl_layer_id_t check_id_at       [longint];
  bit            perr_at           [longint];
  longint        busy_until;
  longint        last_issue;
  longint        previous_last_pop;
  int            visit_count;
  int            verdict_count;
  int            squash_from;
  int            layer_columns     [$];
  bit            layer_voids       [$];
  int            layer_visit;

  // Operations issued, squashed writes and flushes seen, for the testbench
  int            flushes;
  int            squashed;
  int            committed;

  function automatic void clear();
    pop_at.delete();
    layer_popped_at.delete();
    retire_column_at.delete();
    retire_visit_at.delete();
    retire_void_at.delete();
    retire_last_at.delete();
    flip_visit_at.delete();
    flip_seq_at.delete();
    check_visit_at.delete();
    check_id_at.delete();
    perr_at.delete();
    busy_until = -100;
    last_issue = -100;
    previous_last_pop = -100;
    visit_count = 0;
    verdict_count = 0;
    squash_from = 1 << 30;
    layer_columns.delete();
    layer_voids.delete();
    layer_visit = 0;
  endfunction

  function automatic bit empty();
    return pop_at.size() == 0 && retire_column_at.size() == 0 && flip_visit_at.size() == 0 &&
        check_visit_at.size() == 0 && perr_at.size() == 0;
  endfunction

  initial begin
    now = 0;
    flushes = 0;
    squashed = 0;
    committed = 0;
    clear();
  end

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  // Inputs are those of cycle now, outputs are set for cycle now + 1
  always @(posedge clk or negedge rst_n) begin
    longint next;
    if (!rst_n) begin
      clear();
      core_banks_wr_en        <= 1'b0;
      core_banks_wr_addr      <= '0;
      core_banks_wr_mask      <= '0;
      core_banks_wr_data      <= '0;
      cnu_sched_pop           <= 1'b0;
      cnu_sched_layer_popped  <= 1'b0;
      cnu_sched_retire_valid  <= 1'b0;
      cnu_sched_retire_column <= '0;
      cnu_sched_quiet         <= 1'b1;
      cnu_term_check_valid    <= 1'b0;
      cnu_term_check_id       <= '0;
      cnu_term_check_bits     <= '0;
      cnu_term_flip_valid     <= 1'b0;
      cnu_term_flip_seq       <= '0;
      cnu_term_flip           <= 1'b0;
      cnu_term_perr_valid     <= 1'b0;
      cnu_term_perr_mem       <= MemNone;
      cnu_core_useful         <= 1'b0;
      cnu_core_post_lanes     <= '0;
      cnu_core_sign_lanes     <= '0;
      cnu_core_mag_lanes      <= '0;
    end else begin
      // Flush
      if (sched_cnu_flush) begin
        if (!cnu_sched_quiet) $error("check node model: flush at cycle %0d while busy", now);
        flushes++;
        clear();
      end

      // Read pass
      if (sched_cnu_op_valid_s0) begin
        if (sched_cnu_op_s0.first) begin
          layer_columns.delete();
          layer_voids.delete();
          layer_visit = visit_count;
          visit_count++;
        end
        if (active_plan.cnu_perr_visit == layer_visit &&
            active_plan.cnu_perr_position == layer_columns.size())
          perr_at[now+1] = 1'b1;
        layer_columns.push_back(int'(sched_cnu_op_s0.column));
        layer_voids.push_back(sched_cnu_op_s0.void_op);
        last_issue = now;
        if (sched_cnu_op_s0.last) begin
          longint start;
          int degree;
          nyl_layer_id_t id;
          degree = layer_columns.size();
          id.seq = sched_cnu_op_s0.seq;
          id.layer = sched_cnu_op_s0.layer;
          id.iteration = sched_cnu_op_s0.iteration;
          id.final_layer = sched_cnu_op_s0.final_layer;
          check_visit_at[now+ReadToCheck] = layer_visit;
          check_id_at[now+ReadToCheck] = id;
          start = now + LastReadToPop;
          if (start < previous_last_pop + 1) start = previous_last_pop + 1;
          for (int slot = 0; slot < degree; slot++) begin
            pop_at[start+slot] = 1'b1;
            retire_column_at[start+slot+PopToCommit] = layer_columns[slot];
            retire_visit_at[start+slot+PopToCommit] = layer_visit;
            retire_void_at[start+slot+PopToCommit] = layer_voids[slot];
            retire_last_at[start+slot+PopToCommit] = slot == degree - 1;
          end
          previous_last_pop = start + degree - 1;
          layer_popped_at[previous_last_pop] = 1'b1;
          flip_visit_at[previous_last_pop+PopToFlip] = layer_visit;
          flip_seq_at[previous_last_pop+PopToFlip] = int'(sched_cnu_op_s0.seq);
          if (busy_until < previous_last_pop + PopToCommit)
            busy_until = previous_last_pop + PopToCommit;
        end
      end

      // Verdicts
      if (term_verdict_valid) begin
        if (active_plan.cnu_perr_verdict == verdict_count) perr_at[now+1] = 1'b1;
        if (term_verdict.stop != StopNone && squash_from > verdict_count)
          squash_from = verdict_count + 1;
        verdict_count++;
      end

      // Outputs of the next cycle
      next = now + 1;
      cnu_sched_pop <= pop_at.exists(next);
      cnu_sched_layer_popped <= layer_popped_at.exists(next);

      cnu_sched_retire_valid <= retire_column_at.exists(next);
      core_banks_wr_en <= 1'b0;
      cnu_core_useful <= 1'b0;
      cnu_core_post_lanes <= '0;
      cnu_core_sign_lanes <= '0;
      cnu_core_mag_lanes <= '0;
      if (retire_column_at.exists(next)) begin
        bit commit;
        cnu_sched_retire_column <= ColW'(retire_column_at[next]);
        commit = retire_visit_at[next] < squash_from && !retire_void_at[next];
        if (commit) committed++;
        else squashed++;
        core_banks_wr_en <= commit;
        core_banks_wr_addr <= ColW'(retire_column_at[next]);
        core_banks_wr_mask <= '1;
        cnu_core_useful <= commit;
        cnu_core_post_lanes <= commit ? LaneCntW'(Lanes) : '0;
        cnu_core_sign_lanes <= commit ? LaneCntW'(Lanes) : '0;
        cnu_core_mag_lanes <= (commit && retire_last_at[next]) ? LaneCntW'(Lanes) : '0;
      end

      cnu_term_check_valid <= check_visit_at.exists(next);
      if (check_visit_at.exists(next)) begin
        cnu_term_check_id <= check_id_at[next];
        cnu_term_check_bits <= Lanes'(check_bits(
            active_plan.count(check_visit_at[next]), active_code.z
        ));
      end
      cnu_term_perr_valid <= perr_at.exists(next);
      cnu_term_perr_mem   <= perr_at.exists(next) ? active_plan.cnu_perr_mem : MemNone;

      cnu_term_flip_valid <= flip_visit_at.exists(next);
      if (flip_visit_at.exists(next)) begin
        cnu_term_flip_seq <= SeqW'(flip_seq_at[next]);
        cnu_term_flip     <= active_plan.flip(flip_visit_at[next]);
      end

      cnu_sched_quiet <= (last_issue + ReadToCheck < next) && (busy_until < next);

      pop_at.delete(now);
      layer_popped_at.delete(now);
      retire_column_at.delete(now);
      retire_visit_at.delete(now);
      retire_void_at.delete(now);
      retire_last_at.delete(now);
      flip_visit_at.delete(now);
      flip_seq_at.delete(now);
      check_visit_at.delete(now);
      check_id_at.delete(now);
      perr_at.delete(now);
    end
    now <= now + 1;
  end

  logic unused_inputs;
  assign unused_inputs = ^{sched_cnu_job, banks_core_rd_data, banks_core_rd_perr, EarlyDecision};

endmodule
