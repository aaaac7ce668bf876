// =============================================================================
// test_fixed_period_windows.svh : fixed windows of period 1 to 128 frames
// =============================================================================

// Window w has a period of 2^w frames and a random phase. Windows are placed
// in adjacent pairs, so a burst that meets a pair is split once around both.
class test_fixed_period_windows extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 100;
  localparam int unsigned FIRST_ALLOC = 400;
  localparam int unsigned PERIODS = 8;
  localparam int unsigned PAYLOAD = 40;

  int unsigned frames = 12;
  int unsigned granted_due;
  int unsigned skipped;

  function new();
    super.new("test_fixed_period_windows");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    gdb_port_setup setup;
    int unsigned   seen  [PERIODS];
    if (list.port != 0 || list.fallback || expected == null) return;
    setup = env.setups[0];
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_WINDOW && list.grants[i].alloc >= FIRST_ALLOC &&
          list.grants[i].alloc < FIRST_ALLOC + PERIODS) begin
        seen[list.grants[i].alloc-FIRST_ALLOC]++;
      end
    end
    for (int unsigned w = 0; w < PERIODS; w++) begin
      window_entry_t window;
      bit            due;
      window = setup.active.window[w];
      due = (expected.frame_count % (1 << window.period_log2)) == window.phase;
      check(seen[w] == due, $sformatf(
            "frame %0d: window %0d (period %0d, phase %0d) granted %0d times, due %0d",
            expected.frame_count,
            w,
            1 << window.period_log2,
            window.phase,
            seen[w],
            due
            ));
      if (due) granted_due++;
      else skipped++;
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int unsigned    overhead;
    int unsigned    start;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, 64, 2, 600);
    setup.set_onu(WINDOW_ONU, 1, 120);
    overhead = profile_overhead(setup.shadow.profile[1]);
    for (int unsigned w = 0; w < PERIODS; w++) begin
      start = 2000 + (w / 2) * 9000 + (w % 2) * (PAYLOAD + overhead);
      setup.set_alloc(FIRST_ALLOC + w, WINDOW_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, PAYLOAD);
      setup.set_window(w, WINDOW_FIXED, FIRST_ALLOC + w, start, PAYLOAD + overhead, w,
                       $urandom_range((1 << w) - 1));
    end
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(granted_due != 0 && skipped != 0, $sformatf(
          "%0d due windows granted, %0d windows not due", granted_due, skipped));
  endtask

endclass
