// =============================================================================
// test_ranging_limit_during_commit.svh : ranging result against a pending limit
// =============================================================================

// A commit that lowers eqd_max from 256 to 110 is requested early in the
// discovery frame of a ranging. The result of 123 words arrives while the
// commit is busy, when EQD_LIMIT is the smaller shadow value, so it is out
// of range. A second ranging after the commit measures 100 words and is
// taken.
class test_ranging_limit_during_commit extends gdb_test_base;

  localparam int unsigned NEW_ONU = 10;
  localparam int unsigned NEW_LIMIT = 110;
  localparam int unsigned FAR_DELAY = 123;
  localparam int unsigned NEAR_DELAY = 100;

  function new();
    super.new("test_ranging_limit_during_commit");
    watchdog_cycles = 24 * FRAME_WORDS;
  endfunction

  function longint outcomes();
    return env.model.expected_event_total(0, EVENT_RANGING_DONE) +
        env.model.expected_event_total(0, EVENT_RANGING_FAILED);
  endfunction

  task check_result(int unsigned delay, int unsigned outcome, string label);
    logic      [31:0] data;
    onu_live_t        live;
    bit               error;
    env.regs.read_ok(env.regs.port_base(0) + env.regs.RANGING_RESULT, data);
    check(data == gdb_ref_model::ranging_word(delay, NEW_ONU, outcome) &&
          data == env.model.expected_ranging_result(0), $sformatf(
          "%s: RANGING_RESULT %h, model %h", label, data, env.model.expected_ranging_result(0)));
    env.regs.read_live(0, NEW_ONU, live, error);
    check(!error && live.ranged == (outcome == 1) && live.eqd == (outcome == 1 ? delay : 0),
          $sformatf("%s: ONU %0d ranged %0d delay %0d", label, NEW_ONU, live.ranged, live.eqd));
  endtask

  virtual task body();
    commit_result_t        result;
    gdb_port_setup         setup;
    logic           [31:0] data;
    longint                outcomes_before;
    bit                    error;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.discovery_period = 2;
    standard_population(0, 8, 2, 300);
    for (int unsigned o = 0; o < 8; o++) setup.live[o].eqd = EQD_W'($urandom_range(NEAR_DELAY));
    setup.set_onu(NEW_ONU, 1, 0, 0);
    setup.set_alloc(16, NEW_ONU, 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
    env.populations[0].set_load(16, 300);
    env.receivers[0].ranging_delay[NEW_ONU] = FAR_DELAY;
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);

    // The command is published at the deadline before the discovery frame
    env.wait_position(0, cutoff + 2000);
    env.regs.range_onu(0, NEW_ONU, error);
    check(!error, "ranging command refused");
    while (!env.model.port[0].ranging_active) env.wait_cycles(1);
    env.wait_frames(0, 1);
    env.wait_position(0, 500);

    // The lower limit is in force from the request until the copy ends
    outcomes_before = outcomes();
    setup.shadow.cfg.eqd_max = NEW_LIMIT;
    env.regs.write_settings(0);
    env.regs.write(env.regs.port_base(0) + env.regs.COMMIT, 32'h1, error);
    check(!error, "commit request refused");
    env.regs.post_commit(0, env.apb.last_edge);
    env.regs.read_ok(env.regs.port_base(0) + env.regs.EQD_LIMIT, data);
    check(data == NEW_LIMIT, $sformatf("EQD_LIMIT %0d while the commit runs", data));
    env.regs.wait_commit(0, result);
    check(result.passed, "commit did not pass");
    if (result.passed) env.regs.commit_passed(0);
    check(outcomes() == outcomes_before + 1 &&
          env.model.expected_event_total(0, EVENT_RANGING_FAILED) == 1, "no out-of-range outcome");
    env.wait_position(0, cutoff - 2000);
    check_result(FAR_DELAY, 2, "result above the pending limit");
    env.regs.read_ok(env.regs.port_base(0) + env.regs.EQD_LIMIT, data);
    check(data == NEW_LIMIT, $sformatf("EQD_LIMIT %0d after the commit", data));

    // Within the new limit
    env.receivers[0].ranging_delay[NEW_ONU] = NEAR_DELAY;
    env.wait_position(0, cutoff + 2000);
    outcomes_before = outcomes();
    env.regs.range_onu(0, NEW_ONU, error);
    check(!error, "second ranging command refused");
    while (outcomes() == outcomes_before) env.wait_cycles(1);
    env.wait_position(0, cutoff - 2000);
    check_result(NEAR_DELAY, 1, "result within the new limit");
    env.wait_frames(0, 2);

    check_lists(0, 8);
    check_port_events(0, 16'hFFF0, "end of test");
  endtask

endclass
