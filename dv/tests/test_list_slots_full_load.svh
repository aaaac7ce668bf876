// =============================================================================
// test_list_slots_full_load.svh : list entries with 64 windows at full load
// =============================================================================

// Every window of the table is in use, every frame is a discovery frame and
// the port is overloaded, so windows, split points, discovery grants and
// records together come close to the list size.
class test_list_slots_full_load extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 127;
  localparam int unsigned ASSURED_ONUS = 88;

  int unsigned frames = 8;
  int unsigned discovery_period = 1;
  int unsigned most_entries;

  function new();
    super.new("test_list_slots_full_load");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0) return;
    if (list.grants.size() > most_entries) most_entries = list.grants.size();
    check(list.grants.size() <= GRANTS_PER_LIST, $sformatf(
          "list of %0d entries streamed", list.grants.size()));
  endfunction

  virtual task body();
    commit_result_t result;
    int unsigned    faults;

    reset_and_wait();
    standard_settings(0);
    void'($value$plusargs("DISCOVERY_PERIOD=%d", discovery_period));
    env.setups[0].shadow.cfg.discovery_period = 8'(discovery_period);
    standard_population(0, 120, ALLOCS_PER_PORT / ONUS_PER_PORT - 1, 2000);
    env.setups[0].set_onu(WINDOW_ONU, 1, 90);

    // Slot rule: 64 windows, 66 split points, 2 discovery grants, 32 polls
    // and 88 assured allocations fill the list to 252 entries
    for (int unsigned o = ASSURED_ONUS; o < 120; o++)
      env.setups[0].shadow.sla[o*3].assured_rate = 0;
    spread_windows(0, WINDOWS_PER_PORT / 2, WINDOWS_PER_PORT / 2, WINDOW_ONU, 400, 40);
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    env.hints.hints_on = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    env.regs.read_event_count(0, env.regs.EVENT_PLACER_FAULT, faults);
    check(faults == 0, $sformatf("%0d placer faults counted", faults));
    $display("most list entries streamed: %0d of %0d", most_entries, GRANTS_PER_LIST);
  endtask

endclass
