// =============================================================================
// nyl_sched_formal_cnu.sv
// Check node and verdict timing model for the scheduler proof
// =============================================================================

// Carries column, layer and void flag of each operation through the read
// stages, the Q FIFO and the write stages with the pipeline contract of the
// microarchitecture specification (section 4.1). Verdicts follow each layer's
// flip report by two cycles, as in nyl_term, and their stop field is free.
module nyl_sched_formal_cnu
  import nyl_pkg::*;
#(
    parameter int unsigned FifoSlots = 8,
    parameter int unsigned ColumnW   = 2
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 sched_cnu_op_valid_s0,
    input  nyl_op_t              sched_cnu_op_s0,
    input  logic                 sched_cnu_flush,
    input  logic                 sched_term_start,
    input  logic                 sched_term_perr_valid,
    input  nyl_stop_e            verdict_stop,
    output logic                 cnu_sched_pop,
    output logic                 cnu_sched_layer_popped,
    output logic                 cnu_sched_retire_valid,
    output logic      [ColW-1:0] cnu_sched_retire_column,
    output logic                 cnu_sched_retire_void,
    output logic                 cnu_sched_quiet,
    output logic                 term_verdict_valid,
    output nyl_verdict_t         term_verdict,
    output logic      [     4:0] fifo_count,
    output logic      [     1:0] ready_layers
);

  localparam int unsigned ReadStages = 5;
  localparam int unsigned WriteStages = 5;
  localparam int unsigned FifoPtrW = $clog2(FifoSlots);

  // Only the column bits the table can set are carried
  typedef struct packed {
    logic [ColumnW-1:0] column;
    logic [SeqW-1:0]    seq;
    logic [DegW-1:0]    position;
    logic               first;
    logic               last;
    logic               void_op;
  } entry_t;

  entry_t entry_s0;

  assign entry_s0 = '{
          column: ColumnW'(sched_cnu_op_s0.column),
          seq: sched_cnu_op_s0.seq,
          position: sched_cnu_op_s0.position,
          first: sched_cnu_op_s0.first,
          last: sched_cnu_op_s0.last,
          void_op: sched_cnu_op_s0.void_op
      };

  // ===========================================================================
  // Read stages s1 to s5
  // ===========================================================================

  logic   [ReadStages-1:0] read_valid_q;
  entry_t                  read_entry_q [ReadStages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[ReadStages-2:0], sched_cnu_op_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    read_entry_q[0] <= entry_s0;
    for (int unsigned stage = 1; stage < ReadStages; stage++) begin
      read_entry_q[stage] <= read_entry_q[stage-1];
    end
  end

  // ===========================================================================
  // Q FIFO and layer pops
  // ===========================================================================

  entry_t                fifo_q         [FifoSlots];
  logic   [FifoPtrW-1:0] fifo_read_q;
  logic   [FifoPtrW-1:0] fifo_write_q;
  logic   [         4:0] fifo_count_q;
  logic   [         1:0] ready_layers_q;
  logic                  push;
  logic                  pop;
  logic                  pop_last;
  entry_t                push_entry;
  entry_t                pop_entry;

  assign push       = read_valid_q[ReadStages-1];
  assign push_entry = read_entry_q[ReadStages-1];
  assign pop_entry  = fifo_q[fifo_read_q];

  // A finished layer pops one entry per cycle from the cycle after its last s5
  assign pop      = ready_layers_q != '0;
  assign pop_last = pop && pop_entry.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_read_q    <= '0;
      fifo_write_q   <= '0;
      fifo_count_q   <= '0;
      ready_layers_q <= '0;
    end else if (sched_cnu_flush) begin
      fifo_read_q    <= '0;
      fifo_write_q   <= '0;
      fifo_count_q   <= '0;
      ready_layers_q <= '0;
    end else begin
      if (push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      fifo_count_q   <= fifo_count_q + 5'(push) - 5'(pop);
      ready_layers_q <= ready_layers_q + 2'(push && push_entry.last) - 2'(pop_last);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[fifo_write_q] <= push_entry;
    end
  end

  // ===========================================================================
  // Write stages w1 to w5
  // ===========================================================================

  logic   [WriteStages-1:0] write_valid_q;
  entry_t                   write_entry_q [WriteStages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= '0;
    end else begin
      write_valid_q <= {write_valid_q[WriteStages-2:0], pop};
    end
  end

  always_ff @(posedge clk) begin
    write_entry_q[0] <= pop_entry;
    for (int unsigned stage = 1; stage < WriteStages; stage++) begin
      write_entry_q[stage] <= write_entry_q[stage-1];
    end
  end

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  logic            active_q;
  logic            perr_q;
  logic            flip_valid;
  logic [     1:0] verdict_valid_q;
  logic [SeqW-1:0] verdict_seq_q   [2];
  logic            stop_any;

  // Flip report at w2 of a layer's last entry
  assign flip_valid = write_valid_q[1] && write_entry_q[1].last;
  assign stop_any   = verdict_valid_q[1] && verdict_stop != StopNone;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      perr_q          <= 1'b0;
      verdict_valid_q <= '0;
    end else begin
      if (sched_term_start) begin
        active_q <= 1'b1;
      end else if (stop_any) begin
        active_q <= 1'b0;
      end
      if (sched_term_start) begin
        perr_q <= 1'b0;
      end else if (sched_term_perr_valid) begin
        perr_q <= 1'b1;
      end
      verdict_valid_q <= {verdict_valid_q[0] && active_q && !stop_any,
                          flip_valid && active_q && !stop_any};
    end
  end

  always_ff @(posedge clk) begin
    verdict_seq_q[0] <= write_entry_q[1].seq;
    verdict_seq_q[1] <= verdict_seq_q[0];
  end

  // A parity error in code table copy A stops the job at the next verdict
  always_comb begin
    if (rst_n) begin
      assume (verdict_stop inside {StopNone, StopConverged, StopLimit, StopStall, StopAbort,
                                   StopParity});
      if (verdict_valid_q[1] && perr_q) assume (verdict_stop != StopNone);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cnu_sched_pop           = pop;
  assign cnu_sched_layer_popped  = pop_last;
  assign cnu_sched_retire_valid  = write_valid_q[WriteStages-1];
  assign cnu_sched_retire_column = ColW'(write_entry_q[WriteStages-1].column);
  assign cnu_sched_retire_void   = write_entry_q[WriteStages-1].void_op;
  assign cnu_sched_quiet         = read_valid_q == '0 && write_valid_q == '0 &&
      ready_layers_q == '0;
  assign term_verdict_valid      = verdict_valid_q[1];
  assign term_verdict.seq        = verdict_seq_q[1];
  assign term_verdict.stop       = verdict_stop;
  assign fifo_count              = fifo_count_q;
  assign ready_layers            = ready_layers_q;

endmodule
