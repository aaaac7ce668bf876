// =============================================================================
// test_ecc_ranging_onu.svh : ranging of an ONU that is bad in the placer's copy
// =============================================================================

// Discovery frames come every second frame. The entry of an unranged ONU is
// made uncorrectable in ONU copy 1 of the active bank, and a ranging command
// names it. The placer writes the ranging entry as a placeholder, which is
// not streamed, so the ONU never answers and the ranging times out. The
// placer's read asks for a repair, and a second command then ranges the ONU.
class test_ecc_ranging_onu extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned PERIOD = 2;
  localparam int unsigned TIMEOUT_FRAMES = 2;
  localparam int unsigned NEW_ONU = 10;
  localparam int unsigned NEW_ALLOC = 30;
  localparam int unsigned MEASURED_DELAY = 90;
  localparam logic [15:0] RANGING_EVENTS = 16'h00C0;

  function new();
    super.new("test_ecc_ranging_onu");
    watchdog_cycles = 30 * FRAME_WORDS;
  endfunction

  function longint outcomes();
    return env.model.expected_event_total(PORT, EVENT_RANGING_DONE) +
        env.model.expected_event_total(PORT, EVENT_RANGING_FAILED);
  endfunction

  // Waits for the model's next ranging outcome, then checks the result
  // register, the live state and the two ranging events. With bad_entry set
  // the ONU's entry is made uncorrectable in ONU copy 1 just before the
  // cutoff of the discovery frame that takes the command, with slow slots,
  // so that no scrub reaches it before the placer reads it.
  task range_once(string label, bit bad_entry, bit expect_done);
    longint      earlier;
    bit          error;
    bit          judged;
    int unsigned word;

    earlier = outcomes();
    env.wait_position(PORT, cutoff + 2000);
    env.regs.range_onu(PORT, NEW_ONU, error);
    check(!error, $sformatf("%s: ranging command refused", label));
    if (bad_entry) begin
      env.wait_position(PORT, cutoff - 3000);
      while (env.model.port[PORT].discovery_count != 0) begin
        env.wait_frames(PORT, 1);
        env.wait_position(PORT, cutoff - 3000);
      end
      set_interval(1000, {label, ": slow slots"});
      word = gdb_ref_ecc::onu_word(PORT, env.model.ecc.bank[PORT], NEW_ONU);
      inject(gdb_ref_ecc::ONU_COPY1, word, NEW_ONU % 4, 6, 13, {label, ": double error"});
      check(ecc().scrub_reaches(gdb_ref_ecc::ONU_COPY1, word, env.sys.edge_now()
            ) > env.sys.edge_now() + 8000, $sformatf(
            "%s: the scrub reaches the entry before the placer", label));
    end
    for (
        int unsigned f = 0; f < 2 * PERIOD + TIMEOUT_FRAMES + 2 && outcomes() == earlier; f++
    ) begin
      env.wait_frames(PORT, 1);
    end
    check(outcomes() > earlier, $sformatf("%s: no ranging outcome in the model", label));
    check((env.model.expected_event_total(PORT, EVENT_RANGING_DONE) > 0) == expect_done, $sformatf(
          "%s: the model's outcome is not the one the test expects", label));
    env.wait_cycles(100);
    check_ranging_result(PORT, label, judged);
    check(judged, $sformatf("%s: the ranging result moved while it was read", label));
    check_port_events(PORT, RANGING_EVENTS, label);
    if (bad_entry) begin
      check(ecc().lane_state(gdb_ref_ecc::ONU_COPY1, word, NEW_ONU % 4) == gdb_ref_ecc::LANE_CLEAN,
            $sformatf("%s: the model did not repair the entry", label));
      check_error_registers({label, ", after the outcome"});
      clear_errors(label);
    end
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    bit             present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    setup = env.setups[PORT];
    standard_settings(PORT);
    setup.shadow.cfg.discovery_period = PERIOD;
    setup.shadow.cfg.ranging_timeout  = TIMEOUT_FRAMES;
    standard_population(PORT, 6, 2, 300);
    setup.set_onu(NEW_ONU, 1, 0, 0);
    setup.set_alloc(NEW_ALLOC, NEW_ONU, 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
    env.populations[PORT].set_load(NEW_ALLOC, 300);
    env.receivers[PORT].ranging_delay[NEW_ONU] = MEASURED_DELAY;
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    arm_lists(PORT);

    range_once("ranging ONU with a bad entry", 1, 0);
    range_once("ranging ONU after the repair", 0, 1);
    check_lists(PORT, 6);
  endtask

endclass
