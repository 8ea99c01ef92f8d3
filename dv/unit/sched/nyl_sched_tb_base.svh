// =============================================================================
// nyl_sched_tb_base.svh
// Scheduler testbench clock, errors and port signals
// =============================================================================

// Included in the body of a testbench module that imports nyl_pkg and sets
// MaxErrors

// =============================================================================
// Clock, reset and cycle count
// =============================================================================

logic   clk;
logic   rst_n;
longint cycle;
int     errors;

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

initial cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

function automatic void fail(string message);
  errors++;
  $display("ERROR cycle %0d: %s", cycle, message);
  if (errors >= MaxErrors) $fatal(1, "too many errors");
endfunction

// =============================================================================
// Scheduler ports
// =============================================================================

logic                            ingest_core_tok_valid;
nyl_token_t                      ingest_core_tok;
logic                            core_ingest_tok_ready;
logic                            core_out_tok_valid;
nyl_token_t                      core_out_tok;
logic                            out_core_tok_ready;
logic           [QueueDepth-1:0] jobq_abort;
nyl_code_hdr_t                   jobq_code_hdr           [NumCodes];
logic                            core_ct_rd_en;
nyl_ct_addr_t                    core_ct_rd_addr;
nyl_ct_entry_t                   ct_core_rd_data;
logic                            ct_core_rd_perr;
logic                            sched_cnu_op_valid_s0;
nyl_op_t                         sched_cnu_op_s0;
nyl_job_desc_t                   sched_cnu_job;
logic                            sched_cnu_flush;
logic                            cnu_sched_pop;
logic                            cnu_sched_layer_popped;
logic                            cnu_sched_retire_valid;
logic           [      ColW-1:0] cnu_sched_retire_column;
logic                            cnu_sched_quiet;
logic                            sched_term_start;
nyl_token_t                      sched_term_token;
logic           [      RowW-1:0] sched_term_rows;
logic                            sched_term_perr_valid;
logic                            sched_term_abort;
logic                            term_verdict_valid;
nyl_verdict_t                    term_verdict;
logic           [     IterW-1:0] term_sched_iterations;
logic           [    UnsatW-1:0] term_sched_unsat;
nyl_mem_e                        term_sched_mem;
logic                            sched_core_bank;
logic                            sched_core_busy;
logic                            sched_core_stall;
