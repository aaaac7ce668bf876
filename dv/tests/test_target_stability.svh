// =============================================================================
// test_target_stability.svh : fixed and LC grants never missed or moved
// =============================================================================

class test_target_stability extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 60;
  localparam int unsigned PORTS_USED = 2;

  int unsigned frames                                      = 12;
  int          first_start [PORTS_USED][WINDOWS_PER_PORT];
  longint      windows_due;
  longint      missed;
  longint      moved;
  longint      unexpected;

  function new();
    super.new("test_target_stability");
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (longint'(frames) + 12) * FRAME_WORDS;
    env.scoreboard.keep_lists = 4;
    foreach (first_start[p, w]) first_start[p][w] = -1;
  endfunction

  // Each window of the frame is checked against the tables alone: a fixed
  // window in phase and a latency-critical window the model grants must be
  // in the list, at the start that its receive position and the unchanged
  // delay give.
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    gdb_port_setup setup;
    int unsigned   frame;

    if (list.port >= PORTS_USED || expected == null || list.fallback) return;
    setup = env.setups[list.port];
    frame = expected.frame_count;
    foreach (setup.active.window[w]) begin
      window_entry_t window;
      bit            due;
      int            found;
      int unsigned   overhead;
      int unsigned   start;
      window = setup.active.window[w];
      if (!window.enable) continue;
      if (window.kind == WINDOW_FIXED) begin
        due = (frame & ((1 << window.period_log2) - 1)) == window.phase;
      end else begin
        due = 0;
        foreach (expected.grants[i]) begin
          if (expected.grants[i].kind == GRANT_WINDOW && expected.grants[i].alloc == window.alloc)
            due = 1;
        end
      end
      found = -1;
      foreach (list.grants[i]) begin
        if (list.grants[i].kind == GRANT_WINDOW && list.grants[i].alloc == window.alloc) found = i;
      end
      overhead = setup.overhead(setup.active.sla[window.alloc].onu);
      start = window.start + overhead + setup.active.cfg.eqd_max -
          setup.live[setup.active.sla[window.alloc].onu].eqd;
      if (due) windows_due++;
      if (due && found < 0) begin
        missed++;
        fail($sformatf(
             "port %0d frame %0d: window %0d of allocation %0d missed",
             list.port,
             frame,
             w,
             window.alloc
             ));
      end else if (!due && found >= 0 && window.kind == WINDOW_FIXED) begin
        unexpected++;
        fail($sformatf(
             "port %0d frame %0d: fixed window %0d granted out of phase", list.port, frame, w));
      end else if (found >= 0) begin
        if (first_start[list.port][w] < 0) first_start[list.port][w] = list.grants[found].start;
        if (list.grants[found].start != start ||
            list.grants[found].start != first_start[list.port][w]) begin
          moved++;
          fail($sformatf(
               "port %0d frame %0d: window %0d start %0d, placed at %0d before, %0d due",
               list.port,
               frame,
               w,
               list.grants[found].start,
               first_start[list.port][w],
               start
               ));
        end
      end
    end
  endfunction

  virtual task body();
    commit_result_t result;
    string          target;

    reset_and_wait();
    for (int unsigned p = 0; p < PORTS_USED; p++) begin
      standard_settings(p);
      env.setups[p].shadow.cfg.discovery_period = 5;
      env.populations[p].silent_pct = 20;
      standard_population(p, 24, 3, 1500);
      env.setups[p].set_onu(WINDOW_ONU, 1, 80);
      spread_windows(p, 10, 6, WINDOW_ONU, 100, 40, 3);
      env.configure_port(p, result);
    end
    env.hints.hints_on = 1;
    env.hints.hint_pct = 70;
    env.wait_frames(PORTS_USED - 1, 2);
    for (int unsigned p = 0; p < PORTS_USED; p++) env.scoreboard.expect_lists[p] = 1;

    // Traffic changes every frame, the configuration never does
    for (int unsigned f = 0; f < frames; f++) begin
      env.wait_frames(0, 1);
      for (int unsigned p = 0; p < PORTS_USED; p++) begin
        for (int unsigned a = 0; a < 72; a++) begin
          if ($urandom_range(9) == 0) env.populations[p].set_load(a, $urandom_range(3000));
        end
      end
    end

    for (int unsigned p = 0; p < PORTS_USED; p++) check_lists(p, frames - 1);
    check(windows_due != 0, "no window was due");
    target = frames >= 10000 ? "stability" : "test";
    report_figure($sformatf("fixed and LC grants missed or moved over %0d frames", frames),
                  missed + moved + unexpected, "grants", "0", missed + moved + unexpected == 0,
                  target);
  endtask

endclass
