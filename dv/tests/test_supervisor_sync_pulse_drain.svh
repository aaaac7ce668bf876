// =============================================================================
// test_supervisor_sync_pulse_drain.svh : supervisor events queued at a sync loss
// =============================================================================

// The framer stops its pulses, so the port carries three frames on its
// timer and leaves sync at the fourth missed wrap, in cycle L. The receiver
// sends nothing for the last carried frame, whose list has about 120
// bursts. Sixteen events tagged for that frame are taken in the cycles
// L - 16 to L - 1. The first is the on-time start of the last burst, which
// skips every burst before it, so the others wait in the supervisor FIFO
// while it is matched. The rest are rogue starts and ends, idle energy and
// losses that match nothing.
//
// Every one of them was accepted while the port was in sync, so all are
// checked and counted (section 15.4), however long they wait. A pulse comes
// a few cycles after L, inside that wait, and the port acquires sync again
// while the events still drain. The round is run with the pulse 2 and 40
// cycles after the loss, and the port counters, the interrupt bits and the
// supervisor window of every ONU are compared with the model.
class test_supervisor_sync_pulse_drain extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ONUS = 120;
  localparam int unsigned QUEUED = 16;
  localparam int unsigned MISSED_WRAPS = 4;
  localparam int unsigned ROGUE_ONU = 125;
  localparam int unsigned LOOSE_ONU = 126;
  localparam int unsigned LOSS_ONU = 121;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  int unsigned pulse_delays[2] = '{2, 40};
  longint      taken_offset[$];

  function new();
    super.new("test_supervisor_sync_pulse_drain");
    watchdog_cycles = 40 * FRAME_WORDS;
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned onu, int unsigned position,
                                    int unsigned tag);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.rx_tag  = TAG_W'(tag);
    word.onu     = ONU_W'(onu);
    word.value_a = WORD_W'(position);
    return word;
  endfunction

  // The start of the frame's last burst, its end, and then rogue events
  // and unmatched losses in turn
  function void schedule_events(longint first_tick, int unsigned tag);
    gdb_ref_supervisor supervisor;
    int unsigned       last;
    supervisor = env.model.port[PORT].supervisor;
    last = supervisor.burst_onu.size() - 1;
    for (int unsigned i = 0; i < QUEUED; i++) begin
      gdb_burst_action action;
      action      = new();
      action.kind = ACTION_EVENT;
      action.tick = first_tick - 1;
      case (i < 2 ? i : 2 + (i - 2) % 5)
        0: action.word = event_word(EVENT_START, supervisor.burst_onu[last],
                                    int'(supervisor.burst_start[last]), tag);
        1: action.word = event_word(EVENT_END, supervisor.burst_onu[last], FRAME_WORDS - 10, tag);
        2: action.word = event_word(EVENT_IDLE_ENERGY, 0, 100 + i, tag);
        3: action.word = event_word(EVENT_START, ROGUE_ONU, 200 + i, tag);
        4: action.word = event_word(EVENT_END, ROGUE_ONU, 300 + i, tag);
        5: action.word = event_word(EVENT_LOSS, LOSS_ONU, 400 + i, tag);
        default: action.word = event_word(EVENT_END, LOOSE_ONU, 500 + i, tag);
      endcase
      env.receivers[PORT].schedule(action);
    end
  endfunction

  task watch_events(longint first_tick, longint until_tick);
    taken_offset.delete();
    while (env.sys.edges_total < until_tick) begin
      @(posedge env.sys.i_clk);
      if (env.port_bus[PORT].burst_event_valid === 1'b1 &&
          env.port_bus[PORT].burst_event_ready === 1'b1) begin
        taken_offset.push_back(env.sys.edges_total - first_tick);
      end
    end
  endtask

  // Counters and interrupt bits of the port, and both words of every ONU,
  // with one line of the counts read and modelled
  task check_counters(string label);
    string         summary;
    int unsigned   differ;
    logic   [15:0] status;
    logic   [15:0] expected_status;
    summary = "";
    for (int unsigned e = 0; e < 16; e++) begin
      int unsigned count;
      int unsigned expected;
      if (!SUPERVISOR_EVENTS[e]) continue;
      env.regs.read_event_count(PORT, e, count);
      expected = env.model.read_event_count(PORT, e);
      check(count == expected, $sformatf("%s: port %0d EVENT_COUNT[%0d] reads %0d, model %0d",
                                         label, PORT, e, count, expected));
      summary = {summary, $sformatf(" %0d: %0d/%0d", e, count, expected)};
    end
    env.regs.read_irq_status(PORT, status);
    expected_status = env.model.expected_irq_status(PORT);
    check((status & SUPERVISOR_EVENTS) == (expected_status & SUPERVISOR_EVENTS), $sformatf(
          "%s: IRQ_STATUS %h, model %h under mask %h", label, status, expected_status,
          SUPERVISOR_EVENTS));
    env.regs.clear_irq(PORT, SUPERVISOR_EVENTS);
    env.model.irq_status_written(PORT, SUPERVISOR_EVENTS);

    differ = 0;
    for (int unsigned onu = 0; onu < ONUS_PER_PORT; onu++) begin
      for (int unsigned word = 0; word < 2; word++) begin
        logic [31:0] data;
        logic [31:0] model_data;
        env.regs.read_ok(env.regs.port_base(PORT) + env.regs.SUPERVISOR_WINDOW +
                         APB_ADDR_W'(8 * onu + 4 * word), data);
        model_data = env.model.read_supervisor_word(PORT, onu, word);
        check(data == model_data, $sformatf("%s: ONU %0d supervisor word %0d reads %h, model %h",
                                            label, onu, word, data, model_data));
        if (data != model_data) differ++;
      end
    end
    $display("%s: event counts block/model%s, %0d supervisor window words differ", label,
             summary, differ);
  endtask

  task run_round(int unsigned round);
    longint loss_pulse;
    longint loss_tick;
    longint first_tick;
    string  label;
    int     bursts;
    string  taken;

    label = $sformatf("pulse %0d cycles after the loss", pulse_delays[round]);
    env.wait_position(PORT, 500);
    env.framers[PORT].sync_on = 0;
    env.scoreboard.expect_lists[PORT] = 0;
    loss_pulse = env.framers[PORT].frame_of(env.sys.edges_total) + MISSED_WRAPS * FRAME_WORDS;
    loss_tick = loss_pulse + 1;
    first_tick = loss_tick - QUEUED;

    // The list of the last carried frame is played without events
    while (env.sys.edges_total < loss_pulse - 2 * FRAME_WORDS + 1 + cutoff + 5000) begin
      @(posedge env.sys.i_clk);
    end
    env.receivers[PORT].events_on = 0;

    // Its cutoff closed the frame before it, whose outcomes are all counted
    while (env.sys.edges_total < loss_pulse - FRAME_WORDS + 1 + cutoff + 100) begin
      @(posedge env.sys.i_clk);
    end
    check_counters({label, ": before the round"});
    bursts = env.model.port[PORT].supervisor.burst_onu.size();
    check(env.model.port[PORT].supervisor.started && bursts > QUEUED, $sformatf(
          "%s: %0d bursts in the last carried frame", label, bursts));
    if (bursts == 0) return;
    schedule_events(first_tick, env.model.superframe(PORT));
    env.framers[PORT].phase = loss_pulse + pulse_delays[round];
    env.framers[PORT].sync_on = 1;
    watch_events(first_tick, loss_tick + 200);

    taken = "";
    foreach (taken_offset[i]) taken = {taken, $sformatf(" %0d", taken_offset[i])};
    check(taken_offset.size() == QUEUED && taken_offset[0] == 0 &&
          taken_offset[QUEUED-1] == QUEUED - 1, $sformatf(
          "%s: events taken at offsets%s, 0 to %0d expected", label, taken, QUEUED - 1));
    $display("%s: %0d bursts, events taken at offsets%s from cycle L - %0d", label, bursts, taken,
             QUEUED);

    // Well after the drain, and before the first governed frame
    env.wait_cycles(2000);
    check(env.model.port[PORT].in_sync, $sformatf("%s: the model is not back in sync", label));
    check_counters({label, ": after the drain"});

    env.receivers[PORT].events_on = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 2);
    check_counters({label, ": after the acquisition"});
  endtask

  virtual task body();
    reset_and_wait();
    env.receivers[PORT].rogue_pct = 0;
    // Backlogs far above a frame's share, so every ONU keeps a burst through
    // the carried frames, which bring no new traffic
    bring_up(PORT, ONUS, 2, 2000);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 1);
    foreach (pulse_delays[round]) run_round(round);
    check_lists(PORT, 8);
  endtask

endclass
