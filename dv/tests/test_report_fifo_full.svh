// =============================================================================
// test_report_fifo_full.svh : report FIFOs filled over the freeze
// =============================================================================

class test_report_fifo_full extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 40;

  int unsigned frames = 3;

  function new();
    super.new("test_report_fifo_full");
  endfunction

  // Equal phases freeze the four ports together
  virtual function void build();
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  // 700 back-to-back reports of one port from the given tick on
  function void flood(int unsigned port, longint start_tick);
    logic [TAG_W-1:0] tag;
    tag = TAG_W'(env.model.superframe(port));
    for (int unsigned k = 0; k < 700; k++) begin
      int unsigned alloc;
      alloc = k % env.setups[port].allocs_used;
      if (env.setups[port].active.sla[alloc].enable && env.setups[port].active.sla[alloc].reporting)
        env.framers[port].queue_report(alloc, env.populations[port].occupancy(alloc), tag,
                                       start_tick);
    end
  endfunction

  virtual task body();
    commit_result_t result;
    int unsigned    allocs[$];
    int unsigned    sizes [$];

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      standard_population(p, 32, 4, 100);
      env.setups[p].set_onu(WINDOW_ONU, 1, 50);
      spread_windows(p, 0, 4, WINDOW_ONU, 200, 32);
      env.configure_port(p, result);
      env.seed_reports(p);
    end
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(0, 1);

    // Reports and hints back to back from just after the cutoff, while the
    // ingress is frozen, so every report FIFO fills and its ready falls.
    // Hints are never held.
    repeat (frames) begin
      longint start_tick;
      env.wait_position(0, cutoff + 2);
      start_tick = env.sys.edges_total + 1;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        flood(p, start_tick);
        void'(env.setups[p].lc_windows(allocs, sizes));
        for (int unsigned k = 0; k < 16; k++) begin
          env.hints.add(start_tick, p, allocs[k%allocs.size()], $urandom_range(32, 1));
        end
      end
      env.wait_frames(0, 1);
    end
    env.wait_frames(0, 2);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check(env.framers[p].report_stall_cycles != 0, $sformatf(
            "port %0d: report ready never fell with the FIFO full", p));
      check(env.framers[p].report_queue.size() == 0, $sformatf(
            "port %0d: %0d reports never taken", p, env.framers[p].report_queue.size()));
      check_lists(p, frames + 1);
    end
    check(env.hints.stall_cycles == 0, "hint ready fell, hints take one word per cycle");
  endtask

endclass
