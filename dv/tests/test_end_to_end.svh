// =============================================================================
// test_end_to_end.svh : reports in and lists out on four ports
// =============================================================================

// Port 0 carries a handful of allocations, the other ports larger mixed
// populations. Every list is compared with the model.
class test_end_to_end extends gdb_test_base;

  int unsigned frames = 6;

  function new();
    super.new("test_end_to_end");
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (frames + 8) * FRAME_WORDS;
  endfunction

  virtual task body();
    reset_and_wait();

    bring_up(0, 4, 3, 64);
    env.populations[1].silent_pct = 25;
    bring_up(1, 24, 2, 300);
    env.populations[2].sleeping_pct = 20;
    bring_up(2, 40, 3, 150);
    env.populations[3].rogue_pct = 10;
    bring_up(3, 64, 4, 80);
    env.wait_frames(3, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;

    env.wait_frames(3, frames);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, frames - 1);
      check(env.scoreboard.reports_taken[p] != 0, $sformatf("port %0d: no report was taken", p));
    end
    check(env.scoreboard.events_taken[1] != 0, "port 1: no burst event was taken");
  endtask

endclass
