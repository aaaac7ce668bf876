// =============================================================================
// test_supervision_populations.svh : burst supervision on four mixed ports
// =============================================================================

// Every port carries reporting, silent, sleeping and rogue ONUs. In the
// fault frames bursts are lost or start late, rogue ONUs show energy near
// the frame end, and one rogue ONU sends a start and an end of its own
// followed by an end from another ONU. The counters, the per-ONU windows
// and the interrupt causes are read and cleared twice, each time after the
// faults stop, and compared with the model and with what was sent.
class test_supervision_populations extends gdb_test_base;

  localparam int unsigned ONUS = 24;
  localparam int unsigned ROGUE_POSITION = FRAME_WORDS - 200;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  bit          faults_on;
  int          rogue_onu        [NUM_PORTS];
  int unsigned rogue_starts     [NUM_PORTS];
  int unsigned rogue_ends       [NUM_PORTS];
  longint      lost_before      [NUM_PORTS];
  longint      late_before      [NUM_PORTS];
  longint      energy_before    [NUM_PORTS];

  function new();
    super.new("test_supervision_populations");
    watchdog_cycles = 30 * FRAME_WORDS;
  endfunction

  // ONU u starts and ends a burst of its own after the last granted burst,
  // then ONU u + 1 ends a burst that is not open
  function void inject(gdb_burst_receiver receiver, int unsigned port, gdb_grant_list list);
    longint          governed_start;
    grant_t          blank;
    gdb_burst_action action;
    governed_start = env.framers[port].frame_of(list.first_tick - 1) + FRAME_WORDS + 1;
    blank = '0;
    blank.frame_tag = TAG_W'(list.frame_tag());
    for (int unsigned k = 0; k < 3; k++) begin
      blank.onu   = ONU_W'(k < 2 ? rogue_onu[port] : (rogue_onu[port] + 1) % ONUS);
      action      = new();
      action.kind = ACTION_EVENT;
      action.tick = governed_start + ROGUE_POSITION + 8 * k + receiver.event_latency;
      action.word = receiver.event_word(k == 0 ? EVENT_START : EVENT_END, blank,
                                        ROGUE_POSITION + 8 * k);
      receiver.schedule(action);
    end
    rogue_starts[port]++;
    rogue_ends[port]++;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    int unsigned port;
    port = list.port;
    if (!faults_on || list.fallback || rogue_onu[port] < 0) return;
    foreach (list.grants[i]) begin
      if (env.setups[port].rx_position(list.grants[i]) + list.grants[i].size >= ROGUE_POSITION -
          64) begin
        fail($sformatf("port %0d: a grant reaches the rogue burst position", port));
        return;
      end
    end
    inject(env.receivers[port], port, list);
  endfunction

  task set_faults(bit on);
    faults_on = on;
    foreach (env.receivers[p]) begin
      env.receivers[p].loss_pct   = on ? 8 : 0;
      env.receivers[p].late_pct   = on ? 15 : 0;
      env.receivers[p].late_words = 20;
      env.receivers[p].rogue_pct  = on ? 50 : 0;
    end
  endtask

  // Counters, windows and interrupts of every port against the model and
  // against the faults sent since the last read
  task read_and_clear(string label);
    logic   [31:0] status;
    longint        lost_total;
    longint        late_total;
    lost_total = 0;
    late_total = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int unsigned lost;
      int unsigned late;
      int unsigned rogue;
      longint      sent_lost;
      longint      sent_late;
      longint      sent_rogue;
      lost = env.model.expected_event_count(p, EVENT_LOST_BURST);
      late = env.model.expected_event_count(p, EVENT_LATE_BURST);
      rogue = env.model.expected_event_count(p, EVENT_ROGUE);
      sent_lost = env.receivers[p].bursts_lost - lost_before[p];
      sent_late = env.receivers[p].bursts_late - late_before[p];
      sent_rogue = env.receivers[p].idle_energy_sent - energy_before[p] + rogue_starts[p] +
          rogue_ends[p];
      check(lost == sent_lost && late == sent_late && rogue == sent_rogue, $sformatf(
            "%s: port %0d model counts lost %0d late %0d rogue %0d, sent %0d %0d %0d",
            label,
            p,
            lost,
            late,
            rogue,
            sent_lost,
            sent_late,
            sent_rogue
            ));
      check(lost + late != 0 && rogue != 0, $sformatf(
            "%s: port %0d had no lost or late burst, or no rogue event", label, p));
      lost_total += lost;
      late_total += late;
      lost_before[p] = env.receivers[p].bursts_lost;
      late_before[p] = env.receivers[p].bursts_late;
      energy_before[p] = env.receivers[p].idle_energy_sent;
      rogue_starts[p] = 0;
      rogue_ends[p] = 0;

      for (int unsigned onu = 0; onu < ONUS; onu++) begin
        for (int unsigned word = 0; word < 2; word++) begin
          logic [31:0] data;
          logic [31:0] expected;
          env.regs.read_ok(env.regs.port_base(p) + env.regs.SUPERVISOR_WINDOW +
                               APB_ADDR_W'(8 * onu + 4 * word), data);
          expected = env.model.read_supervisor_word(p, onu, word);
          check(data == expected, $sformatf(
                "%s: port %0d ONU %0d supervisor word %0d reads %h, model %h",
                label,
                p,
                onu,
                word,
                data,
                expected
                ));
        end
      end
    end

    check(lost_total != 0 && late_total != 0, $sformatf(
          "%s: %0d lost and %0d late bursts on the four ports", label, lost_total, late_total));

    env.regs.read_ok(env.regs.STATUS, status);
    check(status[19:16] == 4'hF && env.apb_bus.irq === 1'b1, $sformatf(
          "%s: STATUS %h and o_irq %b with unmasked supervisor events on every port",
          label,
          status,
          env.apb_bus.irq
          ));
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_port_events(p, SUPERVISOR_EVENTS, $sformatf("%s, port %0d", label, p));
    end
    env.wait_cycles(4);
    env.regs.read_ok(env.regs.STATUS, status);
    check(status[19:16] == 0 && env.apb_bus.irq === 1'b0, $sformatf(
          "%s: STATUS %h and o_irq %b after the clear", label, status, env.apb_bus.irq));
  endtask

  virtual task body();
    commit_result_t result;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.populations[p].silent_pct   = 20;
      env.populations[p].sleeping_pct = 20;
      env.populations[p].rogue_pct    = 20;
      standard_settings(p);
      standard_population(p, ONUS, 2, 300);
      rogue_onu[p] = -1;
      for (int unsigned o = 0; o < ONUS && rogue_onu[p] < 0; o++) begin
        if (env.populations[p].behaviour[o] == ONU_ROGUE) rogue_onu[p] = o;
      end
      if (rogue_onu[p] < 0) begin
        env.populations[p].behaviour[0] = ONU_ROGUE;
        rogue_onu[p] = 0;
      end
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
      env.regs.write_ok(env.regs.port_base(p) + env.regs.IRQ_MASK, {16'h0, SUPERVISOR_EVENTS});
    end
    set_faults(0);
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(NUM_PORTS - 1, 2);

    // Start from clear counters
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_port_events(p, SUPERVISOR_EVENTS, $sformatf("before the faults, port %0d", p));
      for (int unsigned onu = 0; onu < ONUS; onu++) begin
        for (int unsigned word = 0; word < 2; word++) begin
          logic [31:0] data;
          env.regs.read_ok(env.regs.port_base(p) + env.regs.SUPERVISOR_WINDOW +
                               APB_ADDR_W'(8 * onu + 4 * word), data);
          check(data == env.model.read_supervisor_word(p, onu, word), $sformatf(
                "port %0d ONU %0d supervisor word %0d before the faults", p, onu, word));
        end
      end
      lost_before[p] = env.receivers[p].bursts_lost;
      late_before[p] = env.receivers[p].bursts_late;
      energy_before[p] = env.receivers[p].idle_energy_sent;
    end

    // Faults, then three frames for the last affected frame to close
    set_faults(1);
    env.wait_frames(0, 4);
    set_faults(0);
    env.wait_frames(NUM_PORTS - 1, 3);
    read_and_clear("first read");

    set_faults(1);
    env.wait_frames(0, 3);
    set_faults(0);
    env.wait_frames(NUM_PORTS - 1, 3);
    read_and_clear("second read");

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, 12);
      check_port_events(p, 16'hF8F0 & ~SUPERVISOR_EVENTS, $sformatf("other events, port %0d", p));
    end
  endtask

endclass
