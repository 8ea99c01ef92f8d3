// =============================================================================
// nyl_cnu.sv
// Check node unit with message memories and Q FIFO
// =============================================================================

module nyl_cnu
  import nyl_pkg::*;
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
  // Sizes and types
  // ===========================================================================

  localparam int unsigned SignW = EarlyDecision ? 2 : 1;
  localparam int unsigned MagLaneW = $bits(nyl_mag_lane_t);
  localparam int unsigned MagGranuleLanes = (Lanes < 8) ? Lanes : 8;
  localparam int unsigned FifoAddrW = $clog2(QFifoDepth);
  localparam int unsigned ReadyDepth = 2;
  localparam int unsigned ReadyFillW = $clog2(ReadyDepth + 1);
  localparam int unsigned CountW = $clog2(MaxDeg + 1);

  // Write-pass fields stored beside the Q lanes
  typedef struct packed {
    logic [ColW-1:0]   column;
    logic [ShiftW-1:0] shift;
    logic [DegW-1:0]   position;
    logic [EdgeW-1:0]  edge_index;
    logic [SeqW-1:0]   seq;
    logic [IterW-1:0]  iteration;
    logic              fresh;
    logic              last;
    logic              void_op;
  } entry_t;

  typedef struct packed {
    entry_t                  entry;
    nyl_q_lane_t [Lanes-1:0] lanes;
  } fifo_word_t;

  localparam int unsigned FifoW = $bits(fifo_word_t);

  function automatic logic [FifoAddrW-1:0] fifo_next(logic [FifoAddrW-1:0] pointer);
    return (32'(pointer) == QFifoDepth - 1) ? '0 : pointer + 1'b1;
  endfunction

  // ===========================================================================
  // Read pass control (s1 to s5)
  // ===========================================================================

  logic    valid_s1;
  logic    valid_s2;
  logic    valid_s3;
  logic    valid_s4;
  logic    valid_s5;
  nyl_op_t op_s1;
  nyl_op_t op_s2;
  nyl_op_t op_s3;
  nyl_op_t op_s4;
  nyl_op_t op_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= sched_cnu_op_valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_cnu_op_valid_s0) begin
      op_s1 <= sched_cnu_op_s0;
    end
    if (valid_s1) begin
      op_s2 <= op_s1;
    end
    if (valid_s2) begin
      op_s3 <= op_s2;
    end
    if (valid_s3) begin
      op_s4 <= op_s3;
    end
    if (valid_s4) begin
      op_s5 <= op_s4;
    end
  end

  // ===========================================================================
  // Read pass poison (s2 to s5)
  // ===========================================================================

  // A parity error in a read of the read pass, or a void operation, reaches the
  // record of the whole layer. The flag follows the operation to s5 and then
  // the layer through the ready list, and the layer's write pass writes nothing.
  logic poison_s2;
  logic poison_s3;
  logic poison_s4;
  logic poison_s5;
  logic perr_post_s1;
  logic perr_mag_s3;
  logic perr_sign_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_s2 <= 1'b0;
      poison_s3 <= 1'b0;
      poison_s4 <= 1'b0;
      poison_s5 <= 1'b0;
    end else begin
      poison_s2 <= perr_post_s1 || (valid_s1 && op_s1.void_op);
      poison_s3 <= poison_s2;
      poison_s4 <= poison_s3 || perr_mag_s3;
      poison_s5 <= poison_s4 || perr_sign_s4;
    end
  end

  // ===========================================================================
  // Magnitude memory
  // ===========================================================================

  // The old record is read at s2 of a layer's first operation. A finished
  // record is written in a free cycle, one cycle late when it meets a read.
  logic                                 mag_read_s2;
  logic                                 mag_read_s3;
  logic                                 mag_write;
  logic                                 mag_pending_q;
  logic          [ RowW-1:0]            mag_layer_q;
  logic                                 mag_slot_q;
  nyl_mag_lane_t [Lanes-1:0]            mag_wr_data;
  nyl_mag_lane_t [Lanes-1:0]            mag_rd_data;
  logic                                 mag_rd_perr;
  nyl_rec_lane_t [      1:0][Lanes-1:0] records;

  assign mag_read_s2 = valid_s2 && op_s2.first && !op_s2.fresh && !op_s2.void_op;
  assign mag_write   = mag_pending_q && !mag_read_s2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      mag_wr_data[lane] = records[mag_slot_q][lane].mag;
    end
  end

  nyl_ram_1p #(
      .Depth  (MaxRows),
      .Width  (Lanes * MagLaneW),
      .Granule(MagGranuleLanes * MagLaneW)
  ) u_mag_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (mag_read_s2 || mag_write),
      .we     (!mag_read_s2),
      .addr   (mag_read_s2 ? op_s2.layer : mag_layer_q),
      .wr_mask('1),
      .wr_data(mag_wr_data),
      .rd_data(mag_rd_data),
      .rd_perr(mag_rd_perr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_read_s3 <= 1'b0;
    end else begin
      mag_read_s3 <= mag_read_s2;
    end
  end

  // ===========================================================================
  // Sign memory
  // ===========================================================================

  logic                             sign_read_s3;
  logic                             sign_read_s4;
  logic           [Lanes*SignW-1:0] sign_rd_word;
  logic                             sign_rd_perr;
  nyl_sign_lane_t [      Lanes-1:0] sign_s4;
  logic                             sign_wr_en;
  logic           [Lanes*SignW-1:0] sign_wr_word;
  nyl_sign_lane_t [      Lanes-1:0] sign_w5;
  logic           [      Lanes-1:0] sign_mask_w5;
  entry_t                           entry_w5;

  logic                             sign_read_s2;

  assign sign_read_s2 = valid_s2 && !op_s2.fresh && !op_s2.void_op;
  assign sign_read_s3 = valid_s3 && !op_s3.fresh && !op_s3.void_op;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      sign_s4[lane] = nyl_sign_lane_t'(sign_rd_word[lane*SignW+:SignW]);
      if (!EarlyDecision) begin
        sign_s4[lane].applied = 1'b1;
      end
      sign_wr_word[lane*SignW+:SignW] = SignW'(sign_w5[lane]);
    end
  end

  // The read is requested at s2 and made at s3, so the wrapper's own flop
  // copies drive the read pins of the 84 tiles at full size
  nyl_ram_1r1w #(
      .Depth  (MaxEdges),
      .Width  (Lanes * SignW),
      .Granule(SignW),
      .RdStage(1'b1)
  ) u_sign_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (sign_wr_en),
      .wr_addr(entry_w5.edge_index),
      .wr_mask(sign_mask_w5),
      .wr_data(sign_wr_word),
      .rd_en  (sign_read_s2),
      .rd_addr(op_s2.edge_index),
      .rd_data(sign_rd_word),
      .rd_perr(sign_rd_perr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_read_s4 <= 1'b0;
    end else begin
      sign_read_s4 <= sign_read_s3;
    end
  end

  // ===========================================================================
  // Read pass lanes
  // ===========================================================================

  nyl_q_lane_t [Lanes-1:0] q_s5;
  logic        [Lanes-1:0] check_s5;

  nyl_cnu_read #(
      .Lanes        (Lanes),
      .EarlyDecision(EarlyDecision)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid_s1   (valid_s1),
      .post_s1    (banks_core_rd_data),
      .valid_s2   (valid_s2),
      .valid_s3   (valid_s3),
      .shift_s2   (op_s2.shift),
      .old_load_s3(mag_read_s3),
      .old_s3     (mag_rd_data),
      .offset     (sched_cnu_job.offset),
      .use_old_s4 (!op_s4.fresh),
      .position_s4(op_s4.position),
      .sign_s4    (sign_s4),
      .valid_s4   (valid_s4),
      .valid_s5   (valid_s5),
      .first_s5   (op_s5.first),
      .position_s5(op_s5.position),
      .slot_s5    (op_s5.seq[0]),
      .q_s5       (q_s5),
      .check_s5   (check_s5),
      .records    (records)
  );

  // ===========================================================================
  // Layer end (s5)
  // ===========================================================================

  logic layer_end_s5;
  logic layer_poison_q;
  logic layer_poison_s5;

  assign layer_end_s5 = valid_s5 && op_s5.last;
  assign layer_poison_s5 = poison_s5 || (layer_poison_q && !op_s5.first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_poison_q <= 1'b0;
    end else if (valid_s5) begin
      layer_poison_q <= layer_poison_s5;
    end
  end

  assign cnu_term_check_valid = layer_end_s5;
  assign cnu_term_check_bits = check_s5;
  assign cnu_term_check_id.seq = op_s5.seq;
  assign cnu_term_check_id.layer = op_s5.layer;
  assign cnu_term_check_id.iteration = op_s5.iteration;
  assign cnu_term_check_id.final_layer = op_s5.final_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_pending_q <= 1'b0;
      mag_layer_q   <= '0;
      mag_slot_q    <= 1'b0;
    end else if (layer_end_s5) begin
      mag_pending_q <= !layer_poison_s5;
      mag_layer_q   <= op_s5.layer;
      mag_slot_q    <= op_s5.seq[0];
    end else if (mag_write) begin
      mag_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Q FIFO
  // ===========================================================================

  logic       [FifoAddrW-1:0] fifo_wr_ptr_q;
  logic       [FifoAddrW-1:0] fifo_rd_ptr_q;
  fifo_word_t                 fifo_wr_word;
  fifo_word_t                 fifo_rd_word;
  logic                       fifo_rd_perr;
  logic                       pop;
  logic                       pop_next;
  logic       [FifoAddrW-1:0] fifo_wr_ptr_next;
  logic       [FifoAddrW-1:0] fifo_rd_ptr_next;

  assign fifo_wr_ptr_next = sched_cnu_flush ? '0 : valid_s5 ? fifo_next(fifo_wr_ptr_q) : fifo_wr_ptr_q;
  assign fifo_rd_ptr_next = sched_cnu_flush ? '0 : pop ? fifo_next(fifo_rd_ptr_q) : fifo_rd_ptr_q;

  always_comb begin
    fifo_wr_word.entry.column     = op_s5.column;
    fifo_wr_word.entry.shift      = op_s5.shift;
    fifo_wr_word.entry.position   = op_s5.position;
    fifo_wr_word.entry.edge_index = op_s5.edge_index;
    fifo_wr_word.entry.seq        = op_s5.seq;
    fifo_wr_word.entry.iteration  = op_s5.iteration;
    fifo_wr_word.entry.fresh      = op_s5.fresh;
    fifo_wr_word.entry.last       = op_s5.last;
    fifo_wr_word.entry.void_op    = op_s5.void_op;
    fifo_wr_word.lanes            = q_s5;
  end

  // The write enable and address and the read request are given a cycle
  // ahead, from the next state of the pipeline, pops and pointers. The
  // wrapper's own flop copies then drive the pins of the 45 tiles at full
  // size, and the array is written and read in the same cycles as before.
  nyl_ram_1r1w #(
      .Depth  (QFifoDepth),
      .Width  (FifoW),
      .Granule(FifoW),
      .WrEarly(1'b1),
      .RdStage(1'b1)
  ) u_q_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (valid_s4),
      .wr_addr(fifo_wr_ptr_next),
      .wr_mask(1'b1),
      .wr_data(fifo_wr_word),
      .rd_en  (pop_next),
      .rd_addr(fifo_rd_ptr_next),
      .rd_data(fifo_rd_word),
      .rd_perr(fifo_rd_perr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
    end else begin
      fifo_wr_ptr_q <= fifo_wr_ptr_next;
      fifo_rd_ptr_q <= fifo_rd_ptr_next;
    end
  end

  // ===========================================================================
  // Write pass pops (w0)
  // ===========================================================================

  // A finished layer is queued at the end of its last s5 and pops from the next
  // cycle, which is LastReadToPop cycles after its last issue
  logic [ReadyFillW-1:0] ready_fill_q;
  logic [    CountW-1:0] ready_count_q   [ReadyDepth];
  logic                  ready_poison_q  [ReadyDepth];
  logic [    CountW-1:0] popped_q;
  logic                  pop_last;
  logic [ReadyFillW-1:0] ready_kept;
  logic [ReadyFillW-1:0] ready_fill_next;
  logic                  pop_q;

  // The pop leaves its own flop, the same as a non-empty ready list, so it
  // reaches the scheduler and the write pass without the fill compare
  assign pop = pop_q;
  assign pop_last = pop && ((popped_q + 1'b1) == ready_count_q[0]);
  assign ready_kept = ready_fill_q - ReadyFillW'(pop_last);
  assign ready_fill_next = sched_cnu_flush ? '0 : ready_kept + ReadyFillW'(layer_end_s5);
  assign pop_next = ready_fill_next != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= pop_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_fill_q <= '0;
      popped_q     <= '0;
      for (int unsigned slot = 0; slot < ReadyDepth; slot++) begin
        ready_count_q[slot]  <= '0;
        ready_poison_q[slot] <= 1'b0;
      end
    end else if (sched_cnu_flush) begin
      ready_fill_q <= '0;
      popped_q     <= '0;
    end else begin
      if (pop_last) begin
        for (int unsigned slot = 0; slot < ReadyDepth - 1; slot++) begin
          ready_count_q[slot]  <= ready_count_q[slot+1];
          ready_poison_q[slot] <= ready_poison_q[slot+1];
        end
      end
      if (layer_end_s5) begin
        for (int unsigned slot = 0; slot < ReadyDepth; slot++) begin
          if (ready_kept == ReadyFillW'(slot)) begin
            ready_count_q[slot]  <= op_s5.position + 1'b1;
            ready_poison_q[slot] <= layer_poison_s5;
          end
        end
      end
      ready_fill_q <= ready_fill_next;
      if (pop) begin
        popped_q <= pop_last ? '0 : popped_q + 1'b1;
      end
    end
  end

  assign cnu_sched_pop = pop;
  assign cnu_sched_layer_popped = pop_last;

  // ===========================================================================
  // Write pass control (w1 to w5)
  // ===========================================================================

  logic   valid_w1;
  logic   valid_w2;
  logic   valid_w3;
  logic   valid_w4;
  logic   valid_w5;
  logic   perr_fifo_w1;
  entry_t entry_w1;
  entry_t entry_w2;
  entry_t entry_w3;
  entry_t entry_w4;
  logic   corrupt_w2;
  logic   corrupt_w3;
  logic   corrupt_w4;
  logic   poison_w1;
  logic   poison_w2;
  logic   poison_w3;
  logic   poison_w4;
  logic   drop_w5;

  assign entry_w1 = fifo_rd_word.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w1 <= 1'b0;
      valid_w2 <= 1'b0;
      valid_w3 <= 1'b0;
      valid_w4 <= 1'b0;
      valid_w5 <= 1'b0;
    end else begin
      valid_w1 <= pop;
      valid_w2 <= valid_w1;
      valid_w3 <= valid_w2;
      valid_w4 <= valid_w3;
      valid_w5 <= valid_w4;
    end
  end

  // An operation whose Q FIFO word failed parity at w1 still retires at w5 but
  // writes neither the banks nor the sign memory, because its lanes are corrupt.
  // Every operation of a poisoned layer is dropped in the same way. Both flags
  // meet in one flop to keep the commit to four terms.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrupt_w2 <= 1'b0;
      corrupt_w3 <= 1'b0;
      corrupt_w4 <= 1'b0;
      poison_w1  <= 1'b0;
      poison_w2  <= 1'b0;
      poison_w3  <= 1'b0;
      poison_w4  <= 1'b0;
      drop_w5    <= 1'b0;
    end else begin
      corrupt_w2 <= perr_fifo_w1;
      corrupt_w3 <= corrupt_w2;
      corrupt_w4 <= corrupt_w3;
      poison_w1  <= pop && ready_poison_q[0];
      poison_w2  <= poison_w1;
      poison_w3  <= poison_w2;
      poison_w4  <= poison_w3;
      drop_w5    <= corrupt_w4 || poison_w4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_w1) begin
      entry_w2 <= entry_w1;
    end
    if (valid_w2) begin
      entry_w3 <= entry_w2;
    end
    if (valid_w3) begin
      entry_w4 <= entry_w3;
    end
    if (valid_w4) begin
      entry_w5 <= entry_w4;
    end
  end

  // ===========================================================================
  // Write pass lanes
  // ===========================================================================

  logic           [Lanes-1:0] flip_w2;
  nyl_post_lane_t [Lanes-1:0] post_w5;
  logic           [Lanes-1:0] post_mask_w5;

  nyl_cnu_write #(
      .Lanes        (Lanes),
      .EarlyDecision(EarlyDecision)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_w1    (valid_w1),
      .q_w1        (fifo_rd_word.lanes),
      .records     (records),
      .slot_w1     (entry_w1.seq[0]),
      .position_w1 (entry_w1.position),
      .offset      (sched_cnu_job.offset),
      .valid_w2    (valid_w2),
      .iteration_w2(entry_w2.iteration),
      .fresh_w2    (entry_w2.fresh),
      .ed_enable   (sched_cnu_job.ed_enable),
      .threshold   (sched_cnu_job.threshold),
      .flip_w2     (flip_w2),
      .valid_w3    (valid_w3),
      .valid_w4    (valid_w4),
      .shift_w3    (entry_w3.shift),
      .post_w5     (post_w5),
      .post_mask_w5(post_mask_w5),
      .sign_w5     (sign_w5),
      .sign_mask_w5(sign_mask_w5)
  );

  // ===========================================================================
  // Flip report (w2)
  // ===========================================================================

  logic flip_any_w2;
  logic flip_seen_q;

  assign flip_any_w2 = valid_w2 && !entry_w2.void_op && (|flip_w2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_seen_q <= 1'b0;
    end else if (sched_cnu_flush) begin
      flip_seen_q <= 1'b0;
    end else if (valid_w2) begin
      flip_seen_q <= entry_w2.last ? 1'b0 : (flip_seen_q || flip_any_w2);
    end
  end

  assign cnu_term_flip_valid = valid_w2 && entry_w2.last;
  assign cnu_term_flip_seq = entry_w2.seq;
  assign cnu_term_flip = flip_seen_q || flip_any_w2;

  // ===========================================================================
  // Stop and squash
  // ===========================================================================

  // Once a layer's verdict stops the job, writes of every later layer are
  // squashed. Writes of the deciding layer itself still commit.
  logic            verdict_stop;
  logic            stop_q;
  logic [SeqW-1:0] stop_seq_q;
  logic            squash_w5;
  logic            commit_w5;

  assign verdict_stop = term_verdict_valid && (term_verdict.stop != StopNone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q     <= 1'b0;
      stop_seq_q <= '0;
    end else if (sched_cnu_flush) begin
      stop_q <= 1'b0;
    end else if (verdict_stop && !stop_q) begin
      stop_q     <= 1'b1;
      stop_seq_q <= term_verdict.seq;
    end
  end

  assign squash_w5 = (stop_q && (entry_w5.seq != stop_seq_q)) ||
      (verdict_stop && (entry_w5.seq != term_verdict.seq));
  assign commit_w5 = valid_w5 && !entry_w5.void_op && !squash_w5 && !drop_w5;

  // ===========================================================================
  // Commit (w5)
  // ===========================================================================

  assign core_banks_wr_en = commit_w5;
  assign core_banks_wr_addr = entry_w5.column;
  assign core_banks_wr_mask = post_mask_w5;
  assign core_banks_wr_data = post_w5;
  assign sign_wr_en = commit_w5;

  assign cnu_sched_retire_valid = valid_w5;
  assign cnu_sched_retire_column = entry_w5.column;

  // ===========================================================================
  // Parity errors
  // ===========================================================================

  assign perr_post_s1 = valid_s1 && !op_s1.void_op && banks_core_rd_perr;
  assign perr_mag_s3 = mag_read_s3 && mag_rd_perr;
  assign perr_sign_s4 = sign_read_s4 && sign_rd_perr;
  assign perr_fifo_w1 = valid_w1 && fifo_rd_perr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnu_term_perr_valid <= 1'b0;
      cnu_term_perr_mem   <= MemNone;
    end else begin
      cnu_term_perr_valid <= perr_post_s1 || perr_mag_s3 || perr_sign_s4 || perr_fifo_w1;
      if (perr_post_s1) begin
        cnu_term_perr_mem <= MemPosterior;
      end else if (perr_sign_s4) begin
        cnu_term_perr_mem <= MemSign;
      end else if (perr_mag_s3) begin
        cnu_term_perr_mem <= MemMagnitude;
      end else if (perr_fifo_w1) begin
        cnu_term_perr_mem <= MemQFifo;
      end
    end
  end

  // ===========================================================================
  // Quiet and counters
  // ===========================================================================

  assign cnu_sched_quiet = !(valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5) &&
      (ready_fill_q == '0) && !(valid_w1 || valid_w2 || valid_w3 || valid_w4 || valid_w5) &&
      !mag_pending_q;

  logic                post_count_valid;
  logic [LaneCntW-1:0] post_count;
  logic                sign_count_valid;
  logic [LaneCntW-1:0] sign_count;

  nyl_popcount #(
      .Width (Lanes),
      .CountW(LaneCntW)
  ) u_post_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_w5),
      .in_bits  (post_mask_w5),
      .out_valid(post_count_valid),
      .out_count(post_count)
  );

  nyl_popcount #(
      .Width (Lanes),
      .CountW(LaneCntW)
  ) u_sign_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_w5),
      .in_bits  (sign_mask_w5),
      .out_valid(sign_count_valid),
      .out_count(sign_count)
  );

  // A layer's magnitude record is counted with its last committed slot
  assign cnu_core_useful = commit_w5;
  assign cnu_core_post_lanes = post_count_valid ? post_count : '0;
  assign cnu_core_sign_lanes = sign_count_valid ? sign_count : '0;
  assign cnu_core_mag_lanes = (commit_w5 && entry_w5.last) ? LaneCntW'(Lanes) : '0;

  logic unused_fields;
  assign unused_fields = ^{
    sched_cnu_job,
    entry_w5.shift,
    entry_w5.position,
    entry_w5.iteration,
    entry_w5.fresh
  };

endmodule
