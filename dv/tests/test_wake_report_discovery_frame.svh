// =============================================================================
// test_wake_report_discovery_frame.svh : own full-buffer wake before a quiet frame
// =============================================================================

// A dozing ONU wakes in the odd frames, and the discovery frames are the
// even ones. No report comes except in a grant. The ONU's buffer fills, its
// report in a wake window wakes it, and the next frame opens the
// serial-number window and the ranging window of a new ONU. The woken ONU
// must be granted in that frame around both quiet windows.
class test_wake_report_discovery_frame extends gdb_test_base;

  localparam int unsigned DOZE_ONU = 9;
  localparam int unsigned NEW_ONU = 10;
  localparam int unsigned DOZE_ALLOC = 16;
  localparam int unsigned MEASURED_DELAY = 140;
  localparam longint FULL_BUFFER = 20_000_000;

  int unsigned woken_frame;
  bit          woken;
  int unsigned quiet_grants_before;
  int unsigned woken_words;
  int unsigned woken_bursts;
  bit          serial_seen;
  bit          ranging_seen;
  int unsigned woken_list_seen;

  function new();
    super.new("test_wake_report_discovery_frame");
    watchdog_cycles = 40 * FRAME_WORDS;
  endfunction

  function bit overlaps(longint first, longint last, longint start, longint size);
    return first < start + size && last >= start;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    port_cfg_t   cfg;
    int unsigned frame;
    if (list.port != 0 || list.fallback || expected == null) return;
    cfg = env.setups[0].active.cfg;
    frame = expected.frame_count;

    foreach (list.grants[i]) begin
      grant_t grant;
      longint payload;
      longint first;
      grant = list.grants[i];
      if (grant.kind != GRANT_DYNAMIC || grant.onu != DOZE_ONU) continue;
      if (!woken || frame < woken_frame) begin
        if (frame % 2 == 0) quiet_grants_before++;
        continue;
      end
      if (frame != woken_frame) continue;

      // The burst, overhead included, stays clear of both quiet windows
      payload = env.setups[0].rx_position(grant);
      first = payload;
      if (grant.first_of_burst) begin
        first -= env.setups[0].overhead(DOZE_ONU) + (grant.mgmt ? cfg.mgmt_words : 0);
        woken_bursts++;
      end
      woken_words += grant.size;
      check(!overlaps(first, payload + grant.size - 1, cfg.serial_start, cfg.serial_size) &&
            !overlaps(first, payload + grant.size - 1, cfg.ranging_start, cfg.ranging_size),
            $sformatf("frame %0d: woken ONU's grant %s meets a quiet window", frame, grant_text(grant
                      )));
    end

    if (woken && frame == woken_frame) begin
      woken_list_seen++;
      foreach (list.grants[i]) begin
        if (list.grants[i].kind == GRANT_SERIAL) serial_seen = 1;
        if (list.grants[i].kind == GRANT_RANGING && list.grants[i].onu == NEW_ONU) ranging_seen = 1;
      end
    end
  endfunction

  virtual task body();
    commit_result_t        result;
    gdb_port_setup         setup;
    onu_live_t             live;
    logic           [31:0] data;
    bit                    error;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.discovery_period = 2;
    standard_population(0, 8, 2, 300);
    setup.set_onu(DOZE_ONU, 2, 70, 1, POWER_DOZE, 1, 1);
    setup.set_alloc(DOZE_ALLOC, DOZE_ONU, 1, TIER_NON_ASSURED, 50, 0, 0, 4000, 60000);
    env.populations[0].set_load(DOZE_ALLOC, 300);
    env.populations[0].backlog[DOZE_ALLOC] = 500;
    setup.set_onu(NEW_ONU, 1, 0, 0);
    setup.set_alloc(17, NEW_ONU, 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
    env.receivers[0].ranging_delay[NEW_ONU] = MEASURED_DELAY;
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);
    env.wait_frames(0, 6);

    // The buffer fills at the start of a wake window, and the report that
    // the window's grant carries wakes the ONU before the cutoff
    while (env.model.superframe(0) % 2 == 0) env.wait_frames(0, 1);
    env.wait_position(0, 10);
    env.populations[0].backlog[DOZE_ALLOC] = FULL_BUFFER;
    for (int unsigned f = 0; f < 6 && !woken; f++) begin
      env.wait_position(0, cutoff - 100);
      if (env.model.port[0].live[DOZE_ONU].awake) begin
        woken = 1;
        woken_frame = env.model.superframe(0) + 1;
        env.regs.range_onu(0, NEW_ONU, error);
        check(!error, "ranging command refused");
      end else begin
        env.wait_frames(0, 1);
      end
    end
    check(woken, "the full buffer never woke the dozing ONU");
    check(woken_frame % 2 == 0, $sformatf("woken for frame %0d, not a discovery frame", woken_frame
          ));

    // Awake by its own report, no host write of its live state was made
    env.wait_frames(0, 1);
    env.wait_position(0, 1000);
    env.regs.read_live(0, DOZE_ONU, live, error);
    check(!error && live.awake && env.model.port[0].live[DOZE_ONU].awake, $sformatf(
          "awake reads %0d in the discovery frame, model %0d",
          live.awake,
          env.model.port[0].live[DOZE_ONU].awake
          ));
    env.wait_frames(0, 3);

    check_lists(0, 8);
    check(quiet_grants_before == 0, $sformatf(
          "dozing ONU granted %0d times in discovery frames before its wake", quiet_grants_before));
    check(woken_list_seen == 1 && serial_seen && ranging_seen, $sformatf(
          "frame %0d: list seen %0d, serial-number window %0d, ranging window %0d",
          woken_frame,
          woken_list_seen,
          serial_seen,
          ranging_seen
          ));
    check(woken_words != 0, $sformatf("frame %0d: woken ONU not granted", woken_frame));
    env.regs.read_live(0, NEW_ONU, live, error);
    check(!error && live.ranged && live.eqd == MEASURED_DELAY, $sformatf(
          "ONU %0d after ranging: ranged %0d delay %0d", NEW_ONU, live.ranged, live.eqd));
    env.regs.read_ok(env.regs.port_base(0) + env.regs.RANGING_RESULT, data);
    check(data == env.model.expected_ranging_result(0), $sformatf("RANGING_RESULT %h", data));
    $display("woken ONU granted %0d words in %0d bursts in discovery frame %0d", woken_words,
             woken_bursts, woken_frame);
  endtask

endclass
