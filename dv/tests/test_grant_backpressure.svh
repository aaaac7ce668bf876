// =============================================================================
// test_grant_backpressure.svh : framers that stall the grant streams
// =============================================================================

class test_grant_backpressure extends gdb_test_base;

  int unsigned frames = 5;

  function new();
    super.new("test_grant_backpressure");
    watchdog_cycles = 14 * FRAME_WORDS;
  endfunction

  virtual task body();
    reset_and_wait();
    // Every kind of ONU population, on every port
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.populations[p].silent_pct = 15;
      env.populations[p].sleeping_pct = 15;
      env.populations[p].rogue_pct = 10;
      bring_up(p, 12, 3, 200);
      env.framers[p].backpressure_pct = 30 + 15 * p;
      env.framers[p].stall_cycles = 300;
      env.receivers[p].loss_pct = 5;
      env.receivers[p].late_pct = 5;
      env.receivers[p].late_words = 20;
    end
    env.wait_frames(NUM_PORTS - 1, 2);
    for (int unsigned p = 0; p < NUM_PORTS; p++) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(NUM_PORTS - 1, frames + 1);
    for (int unsigned p = 0; p < NUM_PORTS; p++) check_lists(p, frames);
  endtask

endclass
