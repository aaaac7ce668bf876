// =============================================================================
// test_ecc_window_gap.svh : a bad window in the placer's copy is reserved
// =============================================================================

// Port 0 holds six windows of ONU 3 and opens the serial-number window in
// every frame, between windows 0 and 1. A double error in window 1 of the
// placer's copy of the active bank makes the placer reserve the gap from the
// end of window 0 to the start of window 2 around the serial-number window,
// so records are carried past it. The placer's read asks for a repair, and
// the window is granted again in the frames after it. Every list is
// compared with the model, and the invariant checkers see no overlap.
class test_ecc_window_gap extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned WINDOW = 1;

  function new();
    super.new("test_ecc_window_gap");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;
    int unsigned    word;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    standard_settings(PORT);
    env.setups[PORT].shadow.cfg.discovery_period = 1;
    standard_population(PORT, 4, 3, 400);
    spread_windows(PORT, 4, 2, 3, 12, 60);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    arm_lists(PORT);
    env.wait_frames(PORT, 1);
    check(
        env.setups[PORT].active.cfg.serial_start > env.setups[PORT].active.window[0].start &&
            env.setups[PORT].active.cfg.serial_start <
            env.setups[PORT].active.window[WINDOW].start,
        $sformatf(
        "the serial-number window at %0d is not between windows 0 and %0d",
        env.setups[PORT].active.cfg.serial_start,
        WINDOW
        ));

    // Slow slots keep the scrub away from the word until the placer reads it
    env.wait_position(PORT, cutoff - 3000);
    set_interval(1000, "window gap: slow slots");
    word = gdb_ref_ecc::window_word(PORT, env.model.ecc.bank[PORT], WINDOW);
    inject(gdb_ref_ecc::WINDOW_COPY0, word, 1, 4, 36, "window gap: double error");
    check(ecc().scrub_reaches(gdb_ref_ecc::WINDOW_COPY0, word, env.sys.edge_now()
          ) > env.sys.edge_now() + 8000,
          "window gap: the scrub reaches the window before the placer");
    env.wait_frames(PORT, 2);
    check(ecc().lane_state(gdb_ref_ecc::WINDOW_COPY0, word, 1) == gdb_ref_ecc::LANE_CLEAN,
          "window gap: the model did not repair the window");
    check_error_registers("window gap");
    set_interval(FAST_INTERVAL, "window gap: fast slots");
    clear_errors("window gap");

    env.wait_frames(PORT, 2);
    check_lists(PORT, 4);
  endtask

endclass
