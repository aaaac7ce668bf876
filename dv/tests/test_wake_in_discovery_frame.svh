// =============================================================================
// test_wake_in_discovery_frame.svh : ONU woken with a full buffer in a discovery frame
// =============================================================================

class test_wake_in_discovery_frame extends gdb_test_base;

  localparam int unsigned DOZE_ONU = 9;
  localparam int unsigned NEW_ONU = 10;
  localparam int unsigned MEASURED_DELAY = 123;

  int unsigned frames = 8;
  int unsigned woken_in_quiet_frame;

  function new();
    super.new("test_wake_in_discovery_frame");
  endfunction

  virtual function void build();
    watchdog_cycles = (frames + 12) * FRAME_WORDS;
  endfunction

  // Counts lists that open the quiet window and grant the woken ONU
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    bit quiet;
    bit woken;
    if (list.port != 0) return;
    quiet = 0;
    woken = 0;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_SERIAL) quiet = 1;
      if (list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].onu == DOZE_ONU) woken = 1;
    end
    if (quiet && woken) woken_in_quiet_frame++;
  endfunction

  virtual task body();
    commit_result_t        result;
    bit                    error;
    onu_live_t             live;
    logic           [31:0] data;

    reset_and_wait();
    standard_settings(0);
    env.setups[0].shadow.cfg.discovery_period = 2;
    standard_population(0, 8, 2, 300);
    env.setups[0].set_onu(DOZE_ONU, 2, 70, 1, POWER_DOZE, 3, 5);
    env.setups[0].set_alloc(16, DOZE_ONU, 1, TIER_NON_ASSURED, 50, 0, 0, 2000, 60000);
    env.setups[0].set_alloc(17, DOZE_ONU, 1, TIER_BEST_EFFORT, 20, 0, 0, 2000, 60000);
    env.populations[0].set_load(16, 3000);
    env.populations[0].set_load(17, 3000);
    env.populations[0].backlog[16] = 200000;
    env.populations[0].backlog[17] = 200000;
    env.setups[0].set_onu(NEW_ONU, 1, 0, 0);
    env.setups[0].set_alloc(18, NEW_ONU, 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
    env.receivers[0].ranging_delay[NEW_ONU] = MEASURED_DELAY;
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);

    env.regs.range_onu(0, NEW_ONU, error);
    check(!error, "ranging command refused");

    // The host wakes the ONU shortly before every cutoff
    for (int unsigned f = 0; f < frames; f++) begin
      env.wait_position(0, cutoff - 400);
      env.regs.write_live_power(0, DOZE_ONU, POWER_DOZE, 0, 1, error);
      check(!error, "wake request refused");
      env.wait_frames(0, 1);
    end
    env.wait_frames(0, 1);

    check_lists(0, frames);
    check(woken_in_quiet_frame != 0, "the woken ONU was never granted in a discovery frame");
    env.regs.read_live(0, NEW_ONU, live, error);
    check(!error && live.ranged && live.eqd == MEASURED_DELAY, $sformatf(
          "ONU %0d after ranging: ranged %0d delay %0d", NEW_ONU, live.ranged, live.eqd));
    env.regs.read_ok(env.regs.port_base(0) + env.regs.RANGING_RESULT, data);
    check(data[16:0] == MEASURED_DELAY && data[23:17] == NEW_ONU && data[25:24] == 1, $sformatf(
          "RANGING_RESULT %h", data));
  endtask

endclass
