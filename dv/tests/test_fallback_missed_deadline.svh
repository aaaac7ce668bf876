// =============================================================================
// test_fallback_missed_deadline.svh : fallback lists after missed deadlines
// =============================================================================

// Four coincident cutoffs at full load are solved in port order, so port 3
// is solved last. Its deadline is set to the earliest the commit allows,
// which is the only way the ports offer to make a solve miss it.
class test_fallback_missed_deadline extends gdb_test_base;

  localparam int unsigned LATE_PORT = NUM_PORTS - 1;
  localparam int unsigned WINDOW_ONU = 127;
  localparam int unsigned DOZE_ONU = 126;

  int unsigned frames             = 8;
  int unsigned run_length;
  int unsigned longest_run;
  bit          last_was_fallback;

  function new();
    super.new("test_fallback_missed_deadline");
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (frames + 12) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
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

  virtual task body();
    commit_result_t result;
    int unsigned    published;
    bit             error;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      if (p == LATE_PORT) env.setups[p].shadow.cfg.deadline = cutoff + 6000;
      standard_population(p, 120, ALLOCS_PER_PORT / ONUS_PER_PORT, 2000);
      env.setups[p].set_onu(WINDOW_ONU, 1, 90);
      env.setups[p].set_onu(DOZE_ONU, 0, 30, 1, POWER_DOZE, 1, 0);
      spread_windows(p, 4, 4, WINDOW_ONU, 480, 40, 1);
      env.setups[p].set_alloc(479, DOZE_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, 40);
      env.setups[p].set_window(8, WINDOW_FIXED, 479, FRAME_WORDS - 400, 40 + 28);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    env.hints.hints_on = 1;
    env.scoreboard.fallback_allowed[LATE_PORT] = 1;
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;

    // The window ONU's delay moves between frames, so every fallback must
    // restate its window starts from the live delay.
    for (int unsigned f = 0; f < frames; f++) begin
      env.wait_position(LATE_PORT, 1000);
      env.regs.write_live_delay(LATE_PORT, WINDOW_ONU, $urandom_range(eqd_max), 1, error);
      check(!error, "delay write refused");
      env.wait_frames(LATE_PORT, 1);
    end
    env.wait_frames(LATE_PORT, 1);

    for (int unsigned p = 0; p < NUM_PORTS; p++) check_lists(p, frames);
    env.regs.read_event_count(LATE_PORT, env.regs.EVENT_FALLBACK, published);
    check(published == env.scoreboard.fallbacks_seen[LATE_PORT], $sformatf(
          "%0d fallback events counted, %0d fallback lists streamed",
          published,
          env.scoreboard.fallbacks_seen[LATE_PORT]
          ));
    check(env.scoreboard.fallbacks_seen[LATE_PORT] != 0,
          "no deadline was missed at the earliest legal deadline and full load");
    check(longest_run >= 2, $sformatf(
          "longest run of missed deadlines %0d, several expected", longest_run));
    $display("fallback lists on port %0d: %0d, longest run %0d", LATE_PORT,
             env.scoreboard.fallbacks_seen[LATE_PORT], longest_run);
  endtask

endclass
