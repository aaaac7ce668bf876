// =============================================================================
// test_monitor_activation_freeze.svh : monitor activations during a freeze
// =============================================================================

// Most ONUs do not report, so their allocations are linked by the traffic
// monitor from usage events. The four ports solve together, and usage events
// keep arriving during every freeze, where their activations must wait.
class test_monitor_activation_freeze extends gdb_test_base;

  int unsigned frames = 8;

  function new();
    super.new("test_monitor_activation_freeze");
    watchdog_cycles = (frames + 12) * FRAME_WORDS;
  endfunction

  virtual function void build();
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  virtual task body();
    commit_result_t result;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.populations[p].silent_pct = 75;
      env.populations[p].usage_pct  = 60;
      standard_settings(p);
      standard_population(p, 48, 3, 500);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(0, frames);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, frames - 1);
      check(env.scoreboard.events_taken[p] != 0, $sformatf("port %0d: no usage event taken", p));
    end
  endtask

endclass
