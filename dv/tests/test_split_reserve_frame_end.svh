// =============================================================================
// test_split_reserve_frame_end.svh : splits near the frame end stay inside it
// =============================================================================

// Windows and both discovery windows are packed into the last 2,000 words of
// the frame at full load, so bursts are split around them just before the
// frame end. No grant may reach past the last receive position.
class test_split_reserve_frame_end extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 127;
  localparam int unsigned FIRST_ALLOC = 480;
  localparam int unsigned WINDOWS = 4;
  localparam int unsigned PAYLOAD = 24;

  int unsigned frames = 8;
  int unsigned near_end;

  function new();
    super.new("test_split_reserve_frame_end");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0 || expected == null) return;
    foreach (list.grants[i]) begin
      longint finish;
      if (list.grants[i].kind != GRANT_DYNAMIC) continue;
      finish = expected.view.rx_position(list.grants[i]) + list.grants[i].size;
      check(finish <= FRAME_WORDS, $sformatf(
            "frame %0d: grant of allocation %0d ends at receive position %0d",
            expected.frame_count,
            list.grants[i].alloc,
            finish
            ));
      if (finish > FRAME_WORDS - 2000) near_end++;
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int unsigned    overhead;
    int unsigned    faults;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.discovery_period = 1;
    setup.shadow.cfg.serial_offset    = FRAME_WORDS - 1500;
    setup.shadow.cfg.serial_size      = 300;
    setup.shadow.cfg.ranging_offset   = FRAME_WORDS - 900;
    setup.shadow.cfg.ranging_size     = 300;
    standard_population(0, 120, ALLOCS_PER_PORT / ONUS_PER_PORT, 2000);
    setup.set_onu(WINDOW_ONU, 1, 90);
    overhead = profile_overhead(setup.shadow.profile[1]);
    for (int unsigned w = 0; w < WINDOWS; w++) begin
      setup.set_alloc(FIRST_ALLOC + w, WINDOW_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, PAYLOAD);
      setup.set_window(w, WINDOW_FIXED, FIRST_ALLOC + w, FRAME_WORDS - 1900 + w * 450,
                       PAYLOAD + overhead);
    end
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    env.regs.read_event_count(0, env.regs.EVENT_PLACER_FAULT, faults);
    check(faults == 0, $sformatf("%0d placer faults counted", faults));
    check(near_end != 0, "no grant was placed in the last 2,000 words of a frame");
  endtask

endclass
