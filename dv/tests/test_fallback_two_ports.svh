// =============================================================================
// test_fallback_two_ports.svh : two ports miss their deadlines in one hold
// =============================================================================

// Port 1 runs 2,000 words behind port 0 and has a later deadline, so its
// cutoff comes while port 0 solves and its deadline after port 0's. The
// testbench hook holds the solver's records from port 0's cutoff past port
// 1's deadline. Port 1's solve waits behind port 0's, walks once port 0's
// solve is dropped at its deadline, and then misses its own. The decisions
// of that walk stand, and nothing of either solve is written back.
//
// Port 0 has fixed windows due in every frame, so its fallback streams them.
// Port 1 has none, so its fallback is empty and its frame has no list.
class test_fallback_two_ports extends gdb_test_base;

  localparam int unsigned LATE_PORTS = 2;
  localparam int unsigned PORT_OFFSET = 2000;
  localparam int unsigned WINDOW_ONU = 127;
  localparam int unsigned LAST_DEADLINE = 30000;

  bit          missed [$] = '{0, 1, 0, 1, 1, 0};
  int unsigned holds;

  function new();
    super.new("test_fallback_two_ports");
    cutoff   = 20000;
    deadline = 26000;
    watchdog_cycles = (missed.size() + 12) * FRAME_WORDS;
  endfunction

  virtual function void build();
    env.framers[0].phase = 64;
    env.framers[1].phase = 64 + PORT_OFFSET;
  endfunction

  virtual task body();
    commit_result_t result;
    int unsigned    hold_cycles;
    longint         fallbacks_before;
    longint         empty_before;
    int unsigned    counted;

    reset_and_wait();
    for (int unsigned p = 0; p < LATE_PORTS; p++) begin
      standard_settings(p);
      if (p == 1) env.setups[p].shadow.cfg.deadline = LAST_DEADLINE;
      standard_population(p, 48, ALLOCS_PER_PORT / ONUS_PER_PORT, 1500);
      if (p == 0) begin
        env.setups[p].set_onu(WINDOW_ONU, 1, 90);
        spread_windows(p, 4, 0, WINDOW_ONU, 480, 40);
      end
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    for (int unsigned p = 0; p < LATE_PORTS; p++) env.scoreboard.fallback_allowed[p] = 1;
    env.wait_frames(1, 2);
    for (int unsigned p = 0; p < LATE_PORTS; p++) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(1, 1);

    // From port 0's cutoff to past port 1's deadline
    hold_cycles = PORT_OFFSET + LAST_DEADLINE - cutoff + 64;
    foreach (missed[f]) begin
      env.wait_position(0, 1000);
      fallbacks_before = env.scoreboard.fallbacks_seen[0];
      empty_before = env.scoreboard.lists_empty[1];
      if (missed[f]) begin
        stall_solve(0, hold_cycles);
        holds++;
        for (int unsigned p = 0; p < LATE_PORTS; p++) begin
          check(env.model.build[p] != null && env.model.build[p].resolved &&
                env.model.build[p].published_fallback, $sformatf(
                "frame %0d: port %0d published no fallback in the model", f, p));
        end
        check(env.model.build[1].walk_start < env.model.build[0].cutoff_cycle + hold_cycles,
              $sformatf("frame %0d: port 1's held solve did not walk in the model", f));
      end
      env.wait_frames(1, 1);
      env.wait_position(1, 1000);
      check(env.scoreboard.fallbacks_seen[0] == fallbacks_before + missed[f], $sformatf(
            "frame %0d: port 0 streamed %0d fallback lists, %0d deadlines missed", f,
            env.scoreboard.fallbacks_seen[0] - fallbacks_before, missed[f]));
      if (missed[f]) begin
        check(env.scoreboard.lists_empty[1] == empty_before + 1, $sformatf(
              "frame %0d: port 1 published %0d empty lists where its fallback was due", f,
              env.scoreboard.lists_empty[1] - empty_before));
      end
    end
    env.wait_frames(1, 1);

    for (int unsigned p = 0; p < LATE_PORTS; p++) begin
      check_lists(p, missed.size() - holds);
      env.regs.read_event_count(p, env.regs.EVENT_FALLBACK, counted);
      check(counted == holds && env.model.expected_event_total(p, EVENT_FALLBACK) == holds,
            $sformatf("port %0d: %0d fallback events counted, model %0d, %0d holds", p, counted,
                      env.model.expected_event_total(p, EVENT_FALLBACK), holds));
    end
    check(env.scoreboard.fallbacks_seen[1] == 0, $sformatf(
          "port 1: %0d fallback lists streamed, its fallback is empty",
          env.scoreboard.fallbacks_seen[1]));
    $display("holds %0d, fallback lists streamed on port 0: %0d, frames without a list on port 1: %0d",
             holds, env.scoreboard.fallbacks_seen[0], env.scoreboard.lists_empty[1]);
  endtask

endclass
