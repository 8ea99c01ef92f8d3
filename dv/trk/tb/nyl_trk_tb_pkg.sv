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

  // Page hand-overs to the estimator
  longint unsigned page_take_cycles[$];
  longint unsigned page_release_cycles[$];

  // Table read port and context command events
  longint unsigned grant_cycles[$];
  longint unsigned command_cycles[$];
  longint unsigned done_cycles[$];

  // Accepted lookups, kept only while a test asks for them
  typedef struct {
    longint unsigned cycle;
    int unsigned     ctx;
  } accept_log_t;

  bit lookup_logging;
  accept_log_t accept_log[$];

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

`ifdef NYL_NETLIST
  // ===========================================================================
  // Lookups on a netlist
  // ===========================================================================

  // The table's write port cannot be seen on a netlist. Every lookup result
  // must instead be one of the offsets its context took, and the results of
  // one context must follow them in order. Before the first offset a context
  // reads not valid.
  typedef struct {
    longint unsigned cycle;
    bit              error;
    nyl_trk_dac_t    offset;
  } lookup_result_t;

  nyl_trk_dac_t context_offsets[TrkContexts][$];
  lookup_result_t lookup_results[TrkContexts][$];

  function automatic void offset_taken(int unsigned ctx, nyl_trk_offset_t offset);
    context_offsets[ctx].push_back(nyl_trk_round_offset(offset));
  endfunction

  function automatic void lookup_seen(int unsigned ctx, longint unsigned accepted, bit error,
                                      nyl_trk_dac_t offset);
    lookup_results[ctx].push_back('{cycle: accepted, error: error, offset: offset});
  endfunction

  function automatic void check_lookups();
    int checked;
    checked = 0;
    foreach (lookup_results[ctx]) begin
      int taken;
      taken = -1;
      foreach (lookup_results[ctx][index]) begin
        lookup_result_t result;
        int found;
        result = lookup_results[ctx][index];
        found = -2;
        if (taken < 0 && result.error && result.offset == '0) found = -1;
        for (int next = (taken < 0) ? 0 : taken; next < context_offsets[ctx].size() && found < -1;
             next++)
        if (!result.error && context_offsets[ctx][next] == result.offset) found = next;
        if (found < -1) begin
          string offsets;
          offsets = "";
          foreach (context_offsets[ctx][next])
            offsets = {offsets, $sformatf(" %0d", $signed(context_offsets[ctx][next]))};
          fail($sformatf("lookup of context %0d in cycle %0d: error %0b offset %0d, not held at that point (offsets in order:%s, earlier lookups matched up to the %0d-th)",
                         ctx, result.cycle, result.error, $signed(result.offset), offsets,
                         taken + 1));
          return;
        end
        taken = found;
        checked++;
      end
    end
    note($sformatf("%0d lookups checked against the offsets of their contexts", checked));
  endfunction
`endif

  `include "nyl_trk_tb_bfm.svh"
  `include "nyl_trk_tb_env.svh"
  `include "nyl_trk_tb_tests.svh"
  `include "nyl_trk_tb_tests_sweep.svh"
  `include "nyl_trk_tb_tests_timing.svh"
  `include "nyl_trk_tb_tests_meet.svh"
  `include "nyl_trk_tb_tests_apb.svh"
  `include "nyl_trk_tb_tests_spec.svh"
  `include "nyl_trk_tb_tests_cover.svh"
  `include "nyl_trk_tb_tests_mutant.svh"
  `include "nyl_trk_tb_tests_probe.svh"
  `include "nyl_trk_tb_tests_cut.svh"
  `include "nyl_trk_tb_run.svh"

endpackage
