// =============================================================================
// nyl_trk_tb_run.svh
// Test selection of the tracking engine testbench
// =============================================================================

`ifdef NYL_NETLIST
// Tests that read no probe and inject no fault
function automatic bit port_test(string name);
  case (name)
    "smoke", "random_jobs", "back_to_back", "framing", "submit_refuse", "pop_empty",
    "no_context", "lookup_updates", "one_column", "throughput", "throughput_mix",
    "throughput_short", "long_after_short", "long_after_cut", "latency", "gain_sweep", "measure_pages",
    "backpressure", "offset_limits", "extreme_pages", "extreme_levels", "tag_reuse":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction
`endif

task automatic run_test(nyl_trk_env env);
`ifdef NYL_NETLIST
  // A netlist has no probes or fault hooks, so only tests that check at the
  // ports alone may run on it
  if (!port_test(env.test_name)) begin
    fail($sformatf("test %s needs the RTL build", env.test_name));
    return;
  end
`endif
  env.begin_test();
  case (env.test_name)
    "smoke":         test_smoke(env);
    "random_jobs":   test_random_jobs(env);
    "back_to_back":  test_back_to_back(env);
    "framing":       test_framing(env);
    "submit_refuse": test_submit_refuse(env);
    "pop_empty":     test_pop_empty(env);
    "no_context":    test_no_context(env);
    "parity":        test_parity(env);
    "lookup_updates": test_lookup_updates(env);
    "reset":         test_reset(env);
    "abort_sweep":   test_abort_sweep(env);
    "abort_frame":   test_abort_frame(env);
    "write_sweep":   test_write_sweep(env);
    "one_column":    test_one_column(env);
    "throughput":    test_throughput(env);
    "throughput_mix": test_throughput_mix(env);
    "throughput_short": test_throughput_short(env);
    "long_after_short": test_long_after_short(env);
    "long_after_cut": test_long_after_cut(env);
    "latency":       test_latency(env);
    "gain_sweep":    test_gain_sweep(env);
    "meet_sweep":    test_meet_sweep(env);
    "abort_traffic": test_abort_traffic(env);
    "apb_abandon":   test_apb_abandon(env);
    "statuses":      test_statuses(env);
    "measure_pages": test_measure_pages(env);
    "write_meet":    test_write_meet(env);
    "read_meet":     test_read_meet(env);
    "abort_planes":  test_abort_planes(env);
    "backpressure":  test_backpressure(env);
    "abort_resubmit": test_abort_resubmit(env);
    "wdata_held":    test_wdata_held(env);
    "offset_limits": test_offset_limits(env);
    "abort_one_beat": test_abort_one_beat(env);
    "one_beat_offer": test_one_beat_offer(env);
    "extreme_pages": test_extreme_pages(env);
    "ctx_status":    test_ctx_status(env);
    "extreme_levels": test_extreme_levels(env);
    "abort_queued":  test_abort_queued(env);
    "tag_reuse":     test_tag_reuse(env);
    "page_slots":    test_page_slots(env);
    "cut_release":   test_cut_release(env);
    "page_release":  test_page_release(env);
    default: begin
      fail($sformatf("unknown test %s", env.test_name));
      return;
    end
  endcase
  env.end_test();
endtask
