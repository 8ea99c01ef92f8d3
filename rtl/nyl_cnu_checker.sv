// =============================================================================
// nyl_cnu_checker.sv
// Check node unit pipeline and memory assertions
// =============================================================================

/* verilator lint_off SYNCASYNCNET */  // disable iff samples the asynchronous reset
module nyl_cnu_checker
  import nyl_pkg::*;
#(
    parameter int unsigned Lanes         = 256,
    parameter bit          EarlyDecision = 1'b1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sched_cnu_op_valid_s0,
    input nyl_op_t                    sched_cnu_op_s0,
    input logic                       sched_cnu_flush,
    input logic                       cnu_sched_pop,
    input logic                       cnu_sched_layer_popped,
    input logic                       cnu_sched_retire_valid,
    input logic                       cnu_sched_quiet,
    input logic                       cnu_term_check_valid,
    input logic                       cnu_term_flip_valid,
    input logic                       cnu_term_perr_valid,
    input nyl_mem_e                   cnu_term_perr_mem,
    input logic                       core_banks_wr_en,
    input logic           [ ColW-1:0] core_banks_wr_addr,
    input logic           [Lanes-1:0] core_banks_wr_mask,
    input nyl_post_lane_t [Lanes-1:0] core_banks_wr_data,
    input nyl_post_lane_t [Lanes-1:0] banks_core_rd_data,
    input logic                       valid_s1,
    input logic                       void_s1,
    input logic           [ ColW-1:0] column_s1,
    input logic           [ SeqW-1:0] seq_s1,
    input logic                       perr_post_s1,
    input logic                       perr_mag_s3,
    input logic           [ SeqW-1:0] seq_s3,
    input logic                       perr_sign_s4,
    input logic           [ SeqW-1:0] seq_s4,
    input logic           [ SeqW-1:0] seq_s5,
    input logic                       valid_s5,
    input logic                       slot_s5,
    input logic                       layer_end_s5,
    input logic                       mag_read_s2,
    input logic           [ RowW-1:0] layer_s2,
    input logic                       mag_write,
    input logic                       mag_pending_q,
    input logic           [ RowW-1:0] mag_layer_q,
    input logic                       mag_slot_q,
    input logic                       sign_read_s3,
    input logic           [EdgeW-1:0] sign_rd_addr,
    input logic                       sign_wr_en,
    input logic           [EdgeW-1:0] sign_wr_addr,
    input logic           [      1:0] ready_fill_q,
    input logic                       valid_w1,
    input logic                       perr_fifo_w1,
    input logic                       slot_w1,
    input logic                       last_w1,
    input logic                       valid_w5,
    input logic                       void_w5,
    input logic           [ ColW-1:0] column_w5,
    input logic           [ SeqW-1:0] seq_w5
);

  // ===========================================================================
  // Q FIFO occupancy
  // ===========================================================================

  logic [$clog2(QFifoDepth+1)-1:0] fill_q;
  logic                            pop_last_w1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q        <= '0;
      pop_last_w1_q <= 1'b0;
    end else begin
      pop_last_w1_q <= cnu_sched_layer_popped;
      if (sched_cnu_flush) begin
        fill_q <= '0;
      end else begin
        fill_q <= fill_q + valid_s5 - cnu_sched_pop;
      end
    end
  end

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_q) <= QFifoDepth);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_sched_pop |-> fill_q != '0);

  // ===========================================================================
  // Write pass order
  // ===========================================================================

  a_ready_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    layer_end_s5 |-> (ready_fill_q < 2'd2) || cnu_sched_layer_popped);

  a_pop_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    cnu_sched_pop && !cnu_sched_layer_popped && !sched_cnu_flush |=> cnu_sched_pop);

  // The pop is registered from the next fill, so it must track the list
  a_pop_is_fill :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_sched_pop == (ready_fill_q != '0));

  a_layer_popped_with_pop :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_sched_layer_popped |-> cnu_sched_pop);

  a_last_entry_matches :
  assert property (@(posedge clk) disable iff (!rst_n) valid_w1 |-> last_w1 == pop_last_w1_q);

  a_flip_once_per_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
    cnu_sched_layer_popped |-> ##2 cnu_term_flip_valid);

  // ===========================================================================
  // Records and memories
  // ===========================================================================

  // The read pass of layer s + 2 must not build its record in the slot that
  // the write pass of layer s is still decoding
  a_record_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s5 && valid_w1 |-> slot_s5 != slot_w1);

  a_record_slot_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid_s5 && mag_pending_q |-> slot_s5 != mag_slot_q || layer_end_s5);

  a_mag_write_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    layer_end_s5 |-> !mag_pending_q || mag_write);

  a_mag_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    mag_read_s2 |-> !(mag_pending_q && (mag_layer_q == layer_s2)));

  a_sign_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
    sign_read_s3 && sign_wr_en |-> sign_rd_addr != sign_wr_addr);

  a_perr_names_memory :
  assert property (@(posedge clk) disable iff (!rst_n)
    cnu_term_perr_valid |-> cnu_term_perr_mem inside {MemPosterior, MemSign, MemMagnitude,
                                                     MemQFifo});

  // ===========================================================================
  // Flush and outputs
  // ===========================================================================

  a_flush_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cnu_flush |-> cnu_sched_quiet);

  a_no_op_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cnu_flush |-> !sched_cnu_op_valid_s0);

  a_commit_at_w5 :
  assert property (@(posedge clk) disable iff (!rst_n) core_banks_wr_en |-> valid_w5);

  a_sign_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) sign_wr_en == core_banks_wr_en);

  a_retire_at_w5 :
  assert property (@(posedge clk) disable iff (!rst_n) cnu_sched_retire_valid == valid_w5);

  a_corrupt_retires :
  assert property (@(posedge clk) disable iff (!rst_n) perr_fifo_w1 |-> ##4 cnu_sched_retire_valid);

  a_corrupt_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) perr_fifo_w1 |-> ##4 !core_banks_wr_en);

  // ===========================================================================
  // Poisoned layers
  // ===========================================================================

  // A layer visit that saw a posterior, sign or magnitude parity error in its
  // read pass, or a void operation, must not write the banks, the sign memory
  // or its magnitude record. Visits are told apart by seq, which cannot wrap
  // before the parity stop and the flush that follows it.
  localparam int unsigned Visits = 2 ** SeqW;

  logic [Visits-1:0] poisoned_q;
  logic [  SeqW-1:0] mag_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q <= '0;
      mag_seq_q  <= '0;
    end else begin
      if (sched_cnu_flush) begin
        poisoned_q <= '0;
      end else begin
        if (perr_post_s1 || (valid_s1 && void_s1)) begin
          poisoned_q[seq_s1] <= 1'b1;
        end
        if (perr_mag_s3) begin
          poisoned_q[seq_s3] <= 1'b1;
        end
        if (perr_sign_s4) begin
          poisoned_q[seq_s4] <= 1'b1;
        end
      end
      if (layer_end_s5) begin
        mag_seq_q <= seq_s5;
      end
    end
  end

  a_poisoned_no_post_write :
  assert property (@(posedge clk) disable iff (!rst_n) core_banks_wr_en |-> !poisoned_q[seq_w5]);

  a_poisoned_no_sign_write :
  assert property (@(posedge clk) disable iff (!rst_n) sign_wr_en |-> !poisoned_q[seq_w5]);

  a_poisoned_no_mag_write :
  assert property (@(posedge clk) disable iff (!rst_n) mag_write |-> !poisoned_q[mag_seq_q]);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cnu_sched_pop,
        cnu_sched_layer_popped,
        cnu_sched_retire_valid,
        cnu_sched_quiet,
        cnu_term_check_valid,
        cnu_term_flip_valid,
        cnu_term_perr_valid,
        core_banks_wr_en
      }
  ));

  // ===========================================================================
  // Frozen posteriors at the bank port
  // ===========================================================================

  // A frozen bit's decision must not change while it is frozen. The posterior
  // word read for an operation is kept by column until that operation retires,
  // and a write to a lane that was frozen must carry the same posterior with the
  // frozen bit clear (a release). A column read twice before it retires, which
  // only a table repeating a column in a row can cause, is not checked.
  if (EarlyDecision) begin : gen_frozen_hold
    localparam int unsigned ReadsW = $clog2(MaxDeg + 1);

    nyl_post_lane_t [  Lanes-1:0] seen_q         [MaxCols];
    logic           [ ReadsW-1:0] reads_q        [MaxCols];
    logic                         read_s1;
    logic                         retire_w5;
    logic           [  Lanes-1:0] changed_w5;
    logic           [  Lanes-1:0] frozen_read_w5;
    logic           [MaxCols-1:0] dropped_q;

    assign read_s1   = valid_s1 && !void_s1;
    assign retire_w5 = valid_w5 && !void_w5;

    // The flush drops the reads of a partly read layer from the Q FIFO without
    // a retire, and the counts are cleared with it, as in the scoreboard. No
    // read or retire falls in the flush cycle, because the unit is quiet then.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned column = 0; column < MaxCols; column++) begin
          reads_q[column] <= '0;
        end
      end else if (sched_cnu_flush) begin
        for (int unsigned column = 0; column < MaxCols; column++) begin
          reads_q[column] <= '0;
        end
      end else begin
        for (int unsigned column = 0; column < MaxCols; column++) begin
          reads_q[column] <= reads_q[column] +
              ReadsW'(read_s1 && (32'(column_s1) == column)) -
              ReadsW'(retire_w5 && (32'(column_w5) == column));
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_s1 && (32'(column_s1) < MaxCols)) begin
        seen_q[column_s1] <= banks_core_rd_data;
      end
    end

    always_comb begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        frozen_read_w5[lane] = seen_q[core_banks_wr_addr][lane].frozen;
        changed_w5[lane] = frozen_read_w5[lane] && core_banks_wr_mask[lane] &&
            ((core_banks_wr_data[lane].post != seen_q[core_banks_wr_addr][lane].post) ||
             core_banks_wr_data[lane].frozen);
      end
    end

    a_frozen_decision_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      core_banks_wr_en && (reads_q[core_banks_wr_addr] == ReadsW'(1)) |-> changed_w5 == '0);

    a_reads_balanced :
    assert property (@(posedge clk) disable iff (!rst_n) retire_w5 |-> reads_q[column_w5] != '0);

    // Columns whose count a flush has cleared
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dropped_q <= '0;
      end else if (sched_cnu_flush) begin
        for (int unsigned column = 0; column < MaxCols; column++) begin
          if (reads_q[column] != '0) begin
            dropped_q[column] <= 1'b1;
          end
        end
      end
    end

    c_frozen_checked_after_flush :
    cover property (@(posedge clk) disable iff (!rst_n)
      dropped_q[core_banks_wr_addr] && core_banks_wr_en &&
      (reads_q[core_banks_wr_addr] == ReadsW'(1)) &&
      ((frozen_read_w5 & core_banks_wr_mask) != '0));
  end else begin : gen_no_frozen
    logic unused_bank_port;
    assign unused_bank_port = ^{
      core_banks_wr_addr,
      core_banks_wr_mask,
      core_banks_wr_data,
      banks_core_rd_data,
      valid_s1,
      void_s1,
      column_s1,
      void_w5,
      column_w5
    };
  end

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cnu_op_valid_s0 |-> !$isunknown(
      sched_cnu_op_s0
  ));

endmodule

bind nyl_cnu nyl_cnu_checker #(
    .Lanes        (Lanes),
    .EarlyDecision(EarlyDecision)
) u_nyl_cnu_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .sched_cnu_op_valid_s0 (sched_cnu_op_valid_s0),
    .sched_cnu_op_s0       (sched_cnu_op_s0),
    .sched_cnu_flush       (sched_cnu_flush),
    .cnu_sched_pop         (cnu_sched_pop),
    .cnu_sched_layer_popped(cnu_sched_layer_popped),
    .cnu_sched_retire_valid(cnu_sched_retire_valid),
    .cnu_sched_quiet       (cnu_sched_quiet),
    .cnu_term_check_valid  (cnu_term_check_valid),
    .cnu_term_flip_valid   (cnu_term_flip_valid),
    .cnu_term_perr_valid   (cnu_term_perr_valid),
    .cnu_term_perr_mem     (cnu_term_perr_mem),
    .core_banks_wr_en      (core_banks_wr_en),
    .core_banks_wr_addr    (core_banks_wr_addr),
    .core_banks_wr_mask    (core_banks_wr_mask),
    .core_banks_wr_data    (core_banks_wr_data),
    .banks_core_rd_data    (banks_core_rd_data),
    .valid_s1              (valid_s1),
    .void_s1               (op_s1.void_op),
    .column_s1             (op_s1.column),
    .seq_s1                (op_s1.seq),
    .perr_post_s1          (perr_post_s1),
    .perr_mag_s3           (perr_mag_s3),
    .seq_s3                (op_s3.seq),
    .perr_sign_s4          (perr_sign_s4),
    .seq_s4                (op_s4.seq),
    .seq_s5                (op_s5.seq),
    .valid_s5              (valid_s5),
    .slot_s5               (op_s5.seq[0]),
    .layer_end_s5          (layer_end_s5),
    .mag_read_s2           (mag_read_s2),
    .layer_s2              (op_s2.layer),
    .mag_write             (mag_write),
    .mag_pending_q         (mag_pending_q),
    .mag_layer_q           (mag_layer_q),
    .mag_slot_q            (mag_slot_q),
    .sign_read_s3          (sign_read_s3),
    .sign_rd_addr          (op_s3.edge_index),
    .sign_wr_en            (sign_wr_en),
    .sign_wr_addr          (entry_w5.edge_index),
    .ready_fill_q          (ready_fill_q),
    .valid_w1              (valid_w1),
    .perr_fifo_w1          (perr_fifo_w1),
    .slot_w1               (entry_w1.seq[0]),
    .last_w1               (entry_w1.last),
    .valid_w5              (valid_w5),
    .void_w5               (entry_w5.void_op),
    .column_w5             (entry_w5.column),
    .seq_w5                (entry_w5.seq)
);
