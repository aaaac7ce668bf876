// =============================================================================
// test_frame_sync_pulses.svh : long and misplaced pulses, port disable
// =============================================================================

// Port 0 runs on pulses three cycles long from its acquisition on, then
// takes two pulses out of place. Port 1 is disabled by a commit while in
// sync and enabled again.
class test_frame_sync_pulses extends gdb_test_base;

  localparam int unsigned LONG_PORT = 0;
  localparam int unsigned DISABLED_PORT = 1;
  localparam logic [15:0] SYNC_EVENTS = 16'h0030;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  int unsigned held_count;
  longint      lists_before;

  function new();
    super.new("test_frame_sync_pulses");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned port, int unsigned onu,
                                    int unsigned value_a);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.rx_tag  = TAG_W'(env.model.superframe(port));
    word.onu     = ONU_W'(onu);
    word.value_a = WORD_W'(value_a);
    return word;
  endfunction

  task check_sync_errors(int unsigned port, int unsigned expected, string label);
    int unsigned count;
    env.regs.read_event_count(port, env.regs.EVENT_SYNC_ERROR, count);
    check(count == expected, $sformatf("%s: port %0d counted %0d sync errors, %0d expected", label,
                                       port, count, expected));
    check(env.model.read_event_count(port, env.regs.EVENT_SYNC_ERROR) == expected, $sformatf(
          "%s: model of port %0d counts other than %0d sync errors", label, port, expected));
    check_port_events(port, SYNC_EVENTS, label);
  endtask

  // One pulse in mid-frame, then one that rises a cycle ahead of the frame
  // start and stays high through it. Neither moves the frame, and the wrap
  // under the second counts as missed. The frame list check pauses over the
  // pulse in mid-frame.
  task pulses_out_of_place();
    int unsigned count;
    bit          in_sync;
    bit          busy;
    env.wait_position(LONG_PORT, 11000);
    env.scoreboard.expect_lists[LONG_PORT] = 0;
    env.framers[LONG_PORT].extra_pulses.push_back(env.position_tick(LONG_PORT, 12000));
    env.wait_position(LONG_PORT, 12100);
    env.scoreboard.expect_lists[LONG_PORT] = 1;
    check_sync_errors(LONG_PORT, 1, "pulse in mid-frame");
    env.framers[LONG_PORT].extra_pulses.push_back(env.framers[LONG_PORT].frame_of(
                                                  env.sys.edges_total) + FRAME_WORDS - 1);
    env.wait_frames(LONG_PORT, 2);
    env.wait_cycles(10);
    env.regs.read_port_status(LONG_PORT, count, in_sync, busy);
    check(in_sync && count == env.model.superframe(LONG_PORT), $sformatf(
          "in sync %0d with count %0d after the early pulse, model count %0d", in_sync, count,
          env.model.superframe(LONG_PORT)));
    check_sync_errors(LONG_PORT, 2, "pulse a cycle early");
  endtask

  // Holds back the pulse of one frame start and sends it a cycle late
  task late_pulse(int unsigned port, longint frame_start);
    env.framers[port].extra_pulses.push_back(frame_start + 1);
    while (env.sys.edges_total < frame_start - 4) @(posedge env.sys.i_clk);
    env.framers[port].sync_on = 0;
    while (env.sys.edges_total < frame_start + 4) @(posedge env.sys.i_clk);
    env.framers[port].sync_on = 1;
    check(!env.model.port[port].tables.cfg.enable, $sformatf(
          "port %0d not disabled at the frame start of tick %0d", port, frame_start));
  endtask

  // The swap waits for the frame start, which comes without a pulse, and the
  // pulse a cycle late meets the swap cycle. The old bank is active in that
  // cycle, so the pulse counts as misplaced, and the timer stops one word
  // into the frame. Pulses are then ignored without a count, the count is
  // held and supervisor events are dropped. Enabled again, the port swaps at
  // the end of the walk slot and takes the first pulse, with the count
  // carried on.
  task disable_and_enable();
    commit_result_t result;
    int unsigned    count;
    bit             in_sync;
    bit             busy;
    longint         swap_start;
    check_sync_errors(DISABLED_PORT, 0, "before the disable");
    env.setups[DISABLED_PORT].shadow.cfg.enable = 1'b0;
    env.regs.write_settings(DISABLED_PORT);
    env.align_commit(DISABLED_PORT);
    swap_start = env.framers[DISABLED_PORT].frame_of(env.sys.edges_total) + FRAME_WORDS;
    fork
      late_pulse(DISABLED_PORT, swap_start);
    join_none
    env.regs.commit(DISABLED_PORT, 1, result);
    check(result.passed, $sformatf("disable commit not passed, code %0d", result.code));
    check_sync_errors(DISABLED_PORT, 2, "disable at a frame start without a pulse");
    env.regs.read_port_status(DISABLED_PORT, held_count, in_sync, busy);
    check(!in_sync, "port in sync after the disable");
    check(held_count == env.model.superframe(DISABLED_PORT), $sformatf(
          "count %0d after the disable, model %0d", held_count, env.model.superframe(
          DISABLED_PORT)));
    check_port_events(DISABLED_PORT, SUPERVISOR_EVENTS, "at the disable");
    lists_before = env.scoreboard.lists_seen[DISABLED_PORT];

    env.receivers[DISABLED_PORT].event_queue.push_back(event_word(EVENT_IDLE_ENERGY, DISABLED_PORT,
                                                                  0, 20000));
    env.receivers[DISABLED_PORT].event_queue.push_back(event_word(EVENT_LOSS, DISABLED_PORT, 1,
                                                                  20100));
    env.wait_frames(DISABLED_PORT, 1);
    env.wait_cycles(10);
    env.regs.read_port_status(DISABLED_PORT, count, in_sync, busy);
    check(!in_sync && count == held_count, $sformatf(
          "disabled port reads in sync %0d and count %0d, count %0d held", in_sync, count,
          held_count));
    check(env.scoreboard.lists_seen[DISABLED_PORT] == lists_before, $sformatf(
          "disabled port published %0d lists", env.scoreboard.lists_seen[DISABLED_PORT] -
          lists_before));
    check_sync_errors(DISABLED_PORT, 0, "disabled");
    check_port_events(DISABLED_PORT, SUPERVISOR_EVENTS, "disabled");

    env.setups[DISABLED_PORT].shadow.cfg.enable = 1'b1;
    env.regs.write_settings(DISABLED_PORT);
    env.commit(DISABLED_PORT, 1, result);
    check(result.passed, $sformatf("enable commit not passed, code %0d", result.code));
    env.wait_frames(DISABLED_PORT, 1);
    env.wait_cycles(10);
    env.regs.read_port_status(DISABLED_PORT, count, in_sync, busy);
    check(in_sync && count == ((held_count + 1) & 16'hFFFF), $sformatf(
          "in sync %0d and count %0d after the enable, count %0d expected", in_sync, count,
          (held_count + 1) & 16'hFFFF));
  endtask

  virtual task body();
    int unsigned count;
    bit          in_sync;
    bit          busy;

    // Long pulses from the acquisition on
    reset_and_wait();
    env.framers[LONG_PORT].pulse_cycles = 3;
    bring_up(LONG_PORT, 6, 2, 150);
    bring_up(DISABLED_PORT, 6, 2, 150);
    arm_lists(LONG_PORT);
    env.regs.read_port_status(LONG_PORT, count, in_sync, busy);
    check(in_sync, "port not in sync on long pulses");
    check_sync_errors(LONG_PORT, 0, "long pulses");

    fork
      pulses_out_of_place();
      disable_and_enable();
    join

    // Lists of the acquisition frame and the one after
    env.wait_frames(DISABLED_PORT, 2);
    check_sync_errors(DISABLED_PORT, 0, "enabled again");
    check(env.scoreboard.lists_seen[DISABLED_PORT] >= lists_before + 2, $sformatf(
          "%0d lists after the enable", env.scoreboard.lists_seen[DISABLED_PORT] - lists_before));
    check_lists(LONG_PORT, 6);
    check_lists(DISABLED_PORT, 4);
  endtask

endclass
