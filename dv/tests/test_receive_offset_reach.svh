// =============================================================================
// test_receive_offset_reach.svh : delays from 0 to eqd_max without a lead-in
// =============================================================================

// eqd_max covers 20 km of fiber (about 200 us round trip, 62,208 words). The
// nearest and the farthest ONU share the frame, and the first burst of a
// list may begin at receive position 0.
class test_receive_offset_reach extends gdb_test_base;

  localparam int unsigned REACH_20KM = 62208;
  localparam int unsigned NEAR_ONU = 0;
  localparam int unsigned FAR_ONU = 1;
  localparam int unsigned FIBER_ONU = 2;

  int unsigned frames = 6;
  int unsigned lists_from_zero;
  int unsigned granted[3];

  function new();
    super.new("test_receive_offset_reach");
    eqd_max = 65000;
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    gdb_port_setup setup;
    longint        earliest;
    if (list.port != 0 || list.fallback || expected == null) return;
    setup = env.setups[0];
    earliest = FRAME_WORDS;
    foreach (list.grants[i]) begin
      grant_t grant;
      longint begin_at;
      grant = list.grants[i];
      if (grant.kind != GRANT_DYNAMIC) continue;
      if (grant.onu < 3) granted[grant.onu]++;
      if (!grant.first_of_burst) continue;
      begin_at = expected.view.rx_position(grant) - setup.overhead(grant.onu) -
          (grant.mgmt ? setup.active.cfg.mgmt_words : 0);
      check(begin_at >= 0, $sformatf(
            "frame %0d: burst of ONU %0d begins at receive position %0d",
            expected.frame_count,
            grant.onu,
            begin_at
            ));
      if (begin_at < earliest) earliest = begin_at;
    end
    if (earliest == 0) lists_from_zero++;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, 48, 2, 600);
    setup.set_onu(NEAR_ONU, 0, 0);
    setup.set_onu(FAR_ONU, 1, eqd_max);
    setup.set_onu(FIBER_ONU, 2, REACH_20KM);
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(lists_from_zero != 0, "no list has a burst beginning at receive position 0");
    foreach (granted[o]) begin
      check(granted[o] != 0, $sformatf("ONU %0d (delay %0d) never granted", o, setup.live[o].eqd));
    end
  endtask

endclass
