// =============================================================================
// test_fallback_missed_deadline.svh : fallback lists after missed deadlines
// =============================================================================

// Queued solves finish well inside the shortest deadline the commit accepts,
// so the ports alone cannot make a solve late. The test uses the testbench
// hook on the solver's record ready (stall_solve) to hold one port's grant
// records past its deadline in chosen frames, while the other ports run
// normally half a frame away.
class test_fallback_missed_deadline extends gdb_test_base;

  localparam int unsigned LATE_PORT = NUM_PORTS - 1;
  localparam int unsigned WINDOW_ONU = 127;
  localparam int unsigned DOZE_ONU = 126;

  // Missed deadlines by frame of the loop
  bit          missed            [$] = '{0, 1, 0, 1, 1, 1, 0, 0};
  int unsigned period_most           = 1;
  int unsigned stall_cycles;
  int unsigned frame_index;
  int unsigned longest_run;
  int unsigned run_length;
  bit          last_was_fallback;

  function new(string test_name = "test_fallback_missed_deadline");
    super.new(test_name);
  endfunction

  virtual function void build();
    watchdog_cycles = (missed.size() + 12) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
    env.framers[LATE_PORT].phase = 64 + FRAME_WORDS / 2;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != LATE_PORT) return;
    if (list.fallback) begin
      run_length = last_was_fallback ? run_length + 1 : 1;
      if (run_length > longest_run) longest_run = run_length;
      foreach (list.grants[i]) begin
        check(list.grants[i].kind == GRANT_WINDOW && list.grants[i].fallback, $sformatf(
              "fallback entry %0d is not a window entry with its fallback bit", i));
      end
    end
    last_was_fallback = list.fallback;
  endfunction

  // Changes made at word 1,000 of every frame of the loop
  virtual task frame_changes();
    bit error;
    env.regs.write_live_delay(LATE_PORT, WINDOW_ONU, $urandom_range(eqd_max), 1, error);
    check(!error, "delay write refused");
  endtask

  virtual task body();
    commit_result_t result;
    int unsigned    published;
    int unsigned    stalls;
    int unsigned    others;
    longint         lists_before;
    longint         fallbacks_before;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      if (p == LATE_PORT) env.setups[p].shadow.cfg.deadline = cutoff + 6000;
      standard_population(p, 120, ALLOCS_PER_PORT / ONUS_PER_PORT, 2000);
      env.setups[p].set_onu(WINDOW_ONU, 1, 90);
      env.setups[p].set_onu(DOZE_ONU, 0, 30, 1, POWER_DOZE, 1, 0);
      spread_windows(p, 4, 4, WINDOW_ONU, 480, 40, period_most);
      env.setups[p].set_alloc(479, DOZE_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, 40);
      env.setups[p].set_window(8, WINDOW_FIXED, 479, FRAME_WORDS - 400, 40 + 28);

      // A window due in every frame keeps every fallback list non-empty
      env.setups[p].set_alloc(478, WINDOW_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, 40);
      env.setups[p].set_window(9, WINDOW_FIXED, 478, FRAME_WORDS - 200, 40 + 16);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    stall_cycles = env.setups[LATE_PORT].active.cfg.deadline -
        env.setups[LATE_PORT].active.cfg.cutoff + 64;
    env.hints.hints_on = 1;
    env.scoreboard.fallback_allowed[LATE_PORT] = 1;
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(LATE_PORT, 2);

    // The window ONU's delay moves between frames, so every fallback must
    // restate its window starts from the live delay.
    foreach (missed[f]) begin
      env.wait_position(LATE_PORT, 1000);
      lists_before = env.scoreboard.lists_seen[LATE_PORT];
      fallbacks_before = env.scoreboard.fallbacks_seen[LATE_PORT];
      frame_index = f;
      frame_changes();
      if (missed[f]) begin
        stall_solve(LATE_PORT, stall_cycles);
        stalls++;
      end
      env.wait_frames(LATE_PORT, 1);
      check(env.scoreboard.lists_seen[LATE_PORT] == lists_before + 1, $sformatf(
            "frame %0d: %0d lists streamed, one expected",
            f,
            env.scoreboard.lists_seen[LATE_PORT] - lists_before
            ));
      check(env.scoreboard.fallbacks_seen[LATE_PORT] == fallbacks_before + missed[f], $sformatf(
            "frame %0d: %0d fallback lists with %0d stalled solves",
            f,
            env.scoreboard.fallbacks_seen[LATE_PORT] - fallbacks_before,
            missed[f]
            ));
    end
    env.wait_frames(LATE_PORT, 1);

    for (int unsigned p = 0; p < NUM_PORTS; p++) check_lists(p, missed.size());
    env.regs.read_event_count(LATE_PORT, env.regs.EVENT_FALLBACK, published);
    check(published == stalls && published == env.scoreboard.fallbacks_seen[LATE_PORT], $sformatf(
          "%0d fallback events counted, %0d stalled solves, %0d fallback lists streamed",
          published,
          stalls,
          env.scoreboard.fallbacks_seen[LATE_PORT]
          ));
    check(env.model.expected_event_total(LATE_PORT, env.regs.EVENT_FALLBACK) == stalls, $sformatf(
          "model counted %0d fallbacks, %0d stalled solves",
          env.model.expected_event_total(
              LATE_PORT, env.regs.EVENT_FALLBACK
          ),
          stalls
          ));
    for (int unsigned p = 0; p < LATE_PORT; p++) begin
      env.regs.read_event_count(p, env.regs.EVENT_FALLBACK, others);
      check(others == 0, $sformatf("port %0d: %0d fallback events without a stall", p, others));
    end
    check(longest_run == expected_longest_run(), $sformatf(
          "longest run of missed deadlines %0d, %0d expected", longest_run, expected_longest_run()
          ));
    check(!last_was_fallback, "no complete list after the last stalled solve");
    $display("fallback lists on port %0d: %0d, longest run %0d", LATE_PORT,
             env.scoreboard.fallbacks_seen[LATE_PORT], longest_run);
  endtask

  function int unsigned expected_longest_run();
    int unsigned run;
    int unsigned most;
    foreach (missed[f]) begin
      run = missed[f] ? run + 1 : 0;
      if (run > most) most = run;
    end
    return most;
  endfunction

endclass
