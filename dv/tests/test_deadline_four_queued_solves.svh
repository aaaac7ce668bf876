// =============================================================================
// test_deadline_four_queued_solves.svh : four coincident solves at the tightest deadline
// =============================================================================

class test_deadline_four_queued_solves extends gdb_test_base;

  int unsigned frames = 4;

  function new();
    super.new("test_deadline_four_queued_solves");
    cutoff   = 18000;
    deadline = 18000 + 6000;
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  virtual task body();
    commit_result_t result;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      standard_population(p, ONUS_PER_PORT, ALLOCS_PER_PORT / ONUS_PER_PORT, 1000);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(0, frames + 1);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, frames);
      check(env.scoreboard.fallbacks_seen[p] == 0, $sformatf(
            "port %0d: %0d fallback lists at the earliest deadline the commit accepts",
            p,
            env.scoreboard.fallbacks_seen[p]
            ));
    end
  endtask

endclass
