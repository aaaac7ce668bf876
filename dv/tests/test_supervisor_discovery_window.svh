// =============================================================================
// test_supervisor_discovery_window.svh : events inside open discovery windows
// =============================================================================

// Every frame of port 0 is a discovery frame. Starts, ends, losses and idle
// energy inside the serial-number window, on its first and last words
// included, are dropped without a count, and idle energy one word outside
// either edge is rogue. One ranging of a ranged ONU opens a ranging window,
// and idle energy inside it is dropped too.
class test_supervisor_discovery_window extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ONUS = 8;
  localparam int unsigned RANGED_ONU = 3;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  function new();
    super.new("test_supervisor_discovery_window");
    watchdog_cycles = 14 * FRAME_WORDS;
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned onu, longint value_a);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.rx_tag  = TAG_W'(env.model.superframe(PORT));
    word.onu     = ONU_W'(onu);
    word.value_a = WORD_W'(value_a);
    return word;
  endfunction

  task send(burst_event_t word);
    env.receivers[PORT].event_queue.push_back(word);
  endtask

  // Port counters against the stated numbers and the model
  task check_counts(int unsigned lost, int unsigned late, int unsigned rogue, int unsigned errors,
                    string label);
    int unsigned seen[4];
    int unsigned expected[4];
    int unsigned index[4];
    index    = '{EVENT_LOST_BURST, EVENT_LATE_BURST, EVENT_ROGUE, EVENT_BURST_ERROR};
    expected = '{lost, late, rogue, errors};
    foreach (index[i]) begin
      env.regs.read_event_count(PORT, index[i], seen[i]);
      check(seen[i] == expected[i], $sformatf("%s: EVENT_COUNT[%0d] reads %0d, %0d expected", label,
                                              index[i], seen[i], expected[i]));
      check(env.model.read_event_count(PORT, index[i]) == expected[i], $sformatf(
            "%s: model EVENT_COUNT[%0d] is not %0d", label, index[i], expected[i]));
    end
    check_port_events(PORT, SUPERVISOR_EVENTS, label);
  endtask

  // Rogue starts of one ONU, word 1 of its supervisor entry, cleared by the read
  task check_onu_rogue(int unsigned onu, string label);
    logic [31:0] data;
    logic [31:0] expected;
    env.regs.read_ok(env.regs.port_base(PORT) + env.regs.SUPERVISOR_WINDOW +
                     APB_ADDR_W'(8 * onu + 4), data);
    expected = env.model.read_supervisor_word(PORT, onu, 1);
    check(data == expected && data[15:0] == 0, $sformatf(
          "%s: ONU %0d rogue starts %0d, model %0d, 0 expected", label, onu, data[15:0],
          expected[15:0]));
  endtask

  virtual task body();
    commit_result_t    result;
    gdb_ref_supervisor supervisor;
    longint            start;
    longint            size;
    bit                error;
    bit                found;

    reset_and_wait();
    standard_settings(PORT);
    env.setups[PORT].shadow.cfg.discovery_period = 1;
    standard_population(PORT, ONUS, 2, 200);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    arm_lists(PORT);
    check_port_events(PORT, SUPERVISOR_EVENTS, "after the bring-up");
    env.wait_frames(PORT, 1);
    check_counts(0, 0, 0, 0, "bursts as granted");

    // The ranging command is taken at this frame's cutoff, so the next frame
    // has a ranging window. The ONU measures its own delay, so its bursts
    // stay where they are.
    env.receivers[PORT].ranging_delay[RANGED_ONU] = env.setups[PORT].live[RANGED_ONU].eqd;
    env.wait_position(PORT, 5000);
    env.regs.range_onu(PORT, RANGED_ONU, error);
    check(!error, "ranging command refused");

    // =========================================================================
    // Serial-number window
    // =========================================================================

    env.wait_position(PORT, cutoff + 2000);
    supervisor = env.model.port[PORT].supervisor;
    check(supervisor.list != null && !supervisor.list.fallback && supervisor.list.view.serial_open,
          "the frame has no open serial-number window in the model");
    start = env.setups[PORT].active.cfg.serial_start;
    size  = env.setups[PORT].active.cfg.serial_size;
    send(event_word(EVENT_START, 2, start + 10));
    send(event_word(EVENT_END, 2, start + 20));
    send(event_word(EVENT_LOSS, 4, start + 30));
    send(event_word(EVENT_START, 5, start + size - 1));
    send(event_word(EVENT_IDLE_ENERGY, 0, start));
    send(event_word(EVENT_IDLE_ENERGY, 0, start + size - 1));
    send(event_word(EVENT_IDLE_ENERGY, 0, start - 1));
    send(event_word(EVENT_IDLE_ENERGY, 0, start + size));

    // The next cutoff closes the frame
    env.wait_frames(PORT, 1);
    env.wait_position(PORT, cutoff + 100);
    check_counts(0, 0, 2, 0, "serial-number window");
    check_onu_rogue(2, "serial-number window");
    check_onu_rogue(5, "serial-number window");

    // =========================================================================
    // Ranging window
    // =========================================================================

    supervisor = env.model.port[PORT].supervisor;
    found = supervisor.list != null && supervisor.list.view.ranging_onu == RANGED_ONU &&
        supervisor.check_frame == env.model.superframe(PORT);
    check(found, "the frame has no ranging window in the model");
    if (found) begin
      start = env.setups[PORT].active.cfg.ranging_start;
      size  = env.setups[PORT].active.cfg.ranging_size;
      send(event_word(EVENT_IDLE_ENERGY, 0, start));
      send(event_word(EVENT_IDLE_ENERGY, 0, start + size / 4));
      send(event_word(EVENT_IDLE_ENERGY, 0, start + size - 1));
    end
    env.wait_frames(PORT, 1);
    env.wait_position(PORT, cutoff + 100);
    check_counts(0, 0, 0, 0, "ranging window");
    check_lists(PORT, 4);
  endtask

endclass
