// =============================================================================
// nyl_trk_tb_pkg.sv
// Bus models, scoreboard and tests of the tracking engine
// =============================================================================

package nyl_trk_tb_pkg;

  timeunit 1ns; timeprecision 1ps;

  import nyl_trk_pkg::*;
  import nyl_trk_model_pkg::*;

  localparam string StatusNames[8] = '{
      "UPDATED",
      "CLEAN",
      "ONE_SIDED",
      "NO_UPDATE",
      "NO_CONTEXT",
      "INPUT_ERROR",
      "PARITY_ERROR",
      "ABORTED"
  };

  localparam string ErrNames[TrkNumErr] = '{
      "SUBMIT_FULL",
      "SUBMIT_TAG",
      "SUBMIT_RANGE",
      "BAD_ACCESS",
      "UNKNOWN_FRAME",
      "POP_EMPTY",
      "CTX_BUSY"
  };

  function automatic string err_names(bit [31:0] bits);
    string text;
    text = "";
    for (int index = 0; index < TrkNumErr; index++)
    if (bits[index]) text = {text, (text.len() != 0) ? " " : "", ErrNames[index]};
    if (bits[31:TrkNumErr] != 0) text = {text, $sformatf(" reserved 0x%0h", bits[31:TrkNumErr])};
    return (text.len() == 0) ? "none" : text;
  endfunction

  // ===========================================================================
  // Run state
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned progress_cycle;
  longint unsigned stall_limit = 50_000;
  longint unsigned cycle_limit = 4_000_000;
  int error_count;
  int error_limit = 10;
  bit finished;

  function automatic void progress();
    progress_cycle = cycle;
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void finish_test();
    if (finished) return;
    finished = 1'b1;
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction

  function automatic void fail(string message);
    error_count++;
    $display("[%0d] ERROR %s", cycle, message);
    if (error_count >= error_limit) begin
      $display("[%0d] error limit reached", cycle);
      finish_test();
    end
  endfunction

  // ===========================================================================
  // Events seen by nyl_trk_tb
  // ===========================================================================

  typedef struct {
    longint unsigned cycle;
    logic [7:0]      tag;
    nyl_trk_status_e status;
  } push_log_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     ctx;
    nyl_trk_ctx_t    word;
  } write_log_t;

  longint unsigned reset_cycles;
  longint unsigned abort_cycles[$];
  longint unsigned ctx_cmd_cycles[$];
  longint unsigned first_beat_cycles[$];
  longint unsigned tlast_cycles[$];
  int beat_of_frame;
  longint unsigned tready_low_cycles;
  longint unsigned tready_held_cycles;
  push_log_t push_log[$];
  write_log_t est_write_log[$];
  write_log_t table_write_log[$];
  longint unsigned unknown_cycles[$];

  // Table contents as landed at the write port of the table
  nyl_trk_ctx_t landed_word[TrkContexts];
  bit landed_known[TrkContexts];
  bit landed_valid[TrkContexts];
  bit landed_perr[TrkContexts];
  longint unsigned table_writes;

  // Lookup driver and counts
  bit lkp_drive;
  int lkp_percent;
  int lkp_contexts[$];
  longint unsigned lookup_count;
  longint unsigned lookup_errors;
  longint unsigned lookup_stalls;
  longint unsigned lookup_ready_low;

  // Bit flips in the table, applied between edges
  typedef struct {
    int unsigned ctx;
    int unsigned bit_index;
  } fault_t;

  fault_t fault_requests[$];

  int ctx_busy_refusals;

  function automatic void lookups_on(int percent, int first = 0, int last = TrkContexts - 1);
    lkp_contexts.delete();
    for (int ctx = first; ctx <= last; ctx++) lkp_contexts.push_back(ctx);
    lkp_percent = percent;
    lkp_drive = 1'b1;
  endfunction

  `include "nyl_trk_tb_bfm.svh"
  `include "nyl_trk_tb_env.svh"
  `include "nyl_trk_tb_tests.svh"
  `include "nyl_trk_tb_tests_sweep.svh"
  `include "nyl_trk_tb_tests_timing.svh"
  `include "nyl_trk_tb_tests_meet.svh"
  `include "nyl_trk_tb_tests_apb.svh"
  `include "nyl_trk_tb_tests_mutant.svh"
  `include "nyl_trk_tb_run.svh"

endpackage
