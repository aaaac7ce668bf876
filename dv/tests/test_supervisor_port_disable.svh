// =============================================================================
// test_supervisor_port_disable.svh : supervisor events around a port disable
// =============================================================================

// Five events are taken in the cycles S - 1 to S + 3 around the frame start
// S of frame n, one per cycle, all tagged frame n - 1, which stays open. The
// named ONUs have no burst in any list, so every checked start and end is
// rogue and the loss matches nothing. Frames n - 1 and n carry no other
// burst event.
//
// The first round has no commit, so all five are checked. In the other two
// a commit disables the port at S. The new bank is active from S + 1 and
// the timer leaves sync in S + 2, which stops the supervisor, so the events
// of S - 1 to S + 1 are checked and those of S + 2 and S + 3 are dropped
// without a count. The two disable rounds send the kinds in other cycles,
// so each kind is both checked and dropped once. The specification gives
// no delay between taking an event and checking it, so an event is judged
// in the cycle it is taken, as the reference model does.
class test_supervisor_port_disable extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ONUS = 8;
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned ROUND_EVENTS = 5;
  localparam int unsigned CHECKED_AT_DISABLE = 3;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  // ONUs without bursts, one per kind that names an ONU
  localparam int unsigned START_ONU = 100;
  localparam int unsigned END_ONU = 101;
  localparam int unsigned LOSS_ONU = 102;

  event_kind_e round_kinds   [ROUNDS][ROUND_EVENTS] = '{
      '{EVENT_IDLE_ENERGY, EVENT_START, EVENT_IDLE_ENERGY, EVENT_END, EVENT_LOSS},
      '{EVENT_IDLE_ENERGY, EVENT_START, EVENT_IDLE_ENERGY, EVENT_END, EVENT_LOSS},
      '{EVENT_IDLE_ENERGY, EVENT_LOSS, EVENT_END, EVENT_START, EVENT_IDLE_ENERGY}
  };
  bit          round_disables[ROUNDS]               = '{0, 1, 1};

  // Edges that took the round's events, from the edge of the pulse of frame
  // n, and the model's sync after the step of each edge of the round
  longint      taken_offset  [                   $];
  bit          model_sync    [        ROUND_EVENTS];

  function new();
    super.new("test_supervisor_port_disable");
    watchdog_cycles = 40 * FRAME_WORDS;
  endfunction

  static function int unsigned kind_onu(event_kind_e kind);
    case (kind)
      EVENT_START: return START_ONU;
      EVENT_END:   return END_ONU;
      EVENT_LOSS:  return LOSS_ONU;
      default:     return 0;
    endcase
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned tag);
    burst_event_t word;
    word        = '0;
    word.kind   = kind;
    word.rx_tag = TAG_W'(tag);
    word.onu    = ONU_W'(kind_onu(kind));
    return word;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The receiver offers the queued words from the edge after the action, so
  // actions at the edge before the pulse are taken from the pulse edge on
  function void schedule_round(int unsigned round, longint pulse_tick, int unsigned tag);
    foreach (round_kinds[round][i]) begin
      gdb_burst_action action;
      action      = new();
      action.kind = ACTION_EVENT;
      action.tick = pulse_tick - 1;
      action.word = event_word(round_kinds[round][i], tag);
      env.receivers[PORT].schedule(action);
    end
  endfunction

  // The model steps at the falling edge, so its state after the step of one
  // edge is read at the next rising edge
  task watch_round(longint pulse_tick);
    taken_offset.delete();
    while (env.sys.edges_total < pulse_tick + 2 * ROUND_EVENTS) begin
      longint offset;
      @(posedge env.sys.i_clk);
      offset = env.sys.edges_total - pulse_tick;
      if (env.port_bus[PORT].burst_event_valid === 1'b1 &&
          env.port_bus[PORT].burst_event_ready === 1'b1 && offset >= -longint'(ROUND_EVENTS)) begin
        taken_offset.push_back(offset);
      end
      if (offset >= 1 && offset <= ROUND_EVENTS) model_sync[offset-1] = env.model.port[PORT].in_sync;
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Counters of the port and the words of the three ONUs against the rule
  // of the round and against the model, then the interrupt bits
  task check_round(int unsigned round, string label);
    int unsigned   expected       [16];
    int unsigned   onu_rogue      [ 3];
    int unsigned   onus           [ 3] = '{START_ONU, END_ONU, LOSS_ONU};
    int unsigned   checked;
    int unsigned   count;
    int unsigned   modelled;
    logic   [15:0] status;
    logic   [15:0] expected_status;

    foreach (expected[e]) expected[e] = 0;
    foreach (onu_rogue[k]) onu_rogue[k] = 0;
    checked = round_disables[round] ? CHECKED_AT_DISABLE : ROUND_EVENTS;
    for (int unsigned i = 0; i < checked; i++) begin
      case (round_kinds[round][i])
        EVENT_IDLE_ENERGY: expected[EVENT_ROGUE]++;
        EVENT_START: begin
          expected[EVENT_ROGUE]++;
          onu_rogue[0]++;
        end
        EVENT_END: begin
          expected[EVENT_ROGUE]++;
          onu_rogue[1]++;
        end
        EVENT_LOSS: expected[EVENT_BURST_ERROR]++;
        default: ;
      endcase
    end

    for (int unsigned e = 0; e < 16; e++) begin
      if (!SUPERVISOR_EVENTS[e]) continue;
      env.regs.read_event_count(PORT, e, count);
      modelled = env.model.read_event_count(PORT, e);
      check(count == expected[e], $sformatf(
            "%s: EVENT_COUNT[%0d] reads %0d, %0d expected from the events checked", label, e,
            count, expected[e]));
      check(modelled == expected[e], $sformatf(
            "%s: model counts %0d for EVENT_COUNT[%0d], %0d expected", label, modelled, e,
            expected[e]));
    end

    foreach (onus[k]) begin
      for (int unsigned word = 0; word < 2; word++) begin
        logic [31:0] data;
        logic [31:0] model_data;
        logic [31:0] expected_data;
        expected_data = word == 0 ? 32'h0 : 32'(onu_rogue[k]);
        env.regs.read_ok(env.regs.port_base(PORT) + env.regs.SUPERVISOR_WINDOW +
                         APB_ADDR_W'(8 * onus[k] + 4 * word), data);
        model_data = env.model.read_supervisor_word(PORT, onus[k], word);
        check(data == expected_data && model_data == expected_data, $sformatf(
              "%s: ONU %0d supervisor word %0d reads %h, model %h, %h expected", label, onus[k],
              word, data, model_data, expected_data));
      end
    end

    env.regs.read_irq_status(PORT, status);
    expected_status = env.model.expected_irq_status(PORT);
    check((status & SUPERVISOR_EVENTS) == (expected_status & SUPERVISOR_EVENTS), $sformatf(
          "%s: IRQ_STATUS %h, model %h under mask %h", label, status, expected_status,
          SUPERVISOR_EVENTS));
    env.regs.clear_irq(PORT, SUPERVISOR_EVENTS);
    env.model.irq_status_written(PORT, SUPERVISOR_EVENTS);
  endtask

  // One word an edge from the pulse on, and the model leaving sync two
  // edges after the frame start of a disable
  function void check_stimulus(int unsigned round, string label);
    string taken;
    bit    sync_expected[ROUND_EVENTS];
    bit    sync_matched;
    taken = "";
    foreach (taken_offset[i]) taken = {taken, $sformatf(" %0d", taken_offset[i])};
    check(taken_offset.size() == ROUND_EVENTS && taken_offset[0] == 0 &&
          taken_offset[ROUND_EVENTS-1] == ROUND_EVENTS - 1, $sformatf(
          "%s: words taken at pulse offsets%s, 0 to %0d expected", label, taken, ROUND_EVENTS - 1));
    sync_matched = 1;
    foreach (sync_expected[i]) begin
      sync_expected[i] = !round_disables[round] || i < CHECKED_AT_DISABLE;
      if (model_sync[i] != sync_expected[i]) sync_matched = 0;
    end
    check(sync_matched, $sformatf(
          "%s: model in sync %p over the round, %p expected", label, model_sync, sync_expected));
  endfunction

  // ===========================================================================
  // Rounds
  // ===========================================================================

  task run_round(int unsigned round);
    commit_result_t result;
    longint         pulse_tick;
    int unsigned    tag;
    int unsigned    count;
    bit             in_sync;
    bit             busy;
    bit             disable_port;
    string          label;

    disable_port = round_disables[round];
    label = $sformatf("round %0d", round + 1);
    check(env.model.port[PORT].supervisor.started, $sformatf(
          "%s: supervisor not running before the round", label));

    // The lists of frames n - 1 and n are played without events
    env.wait_position(PORT, cutoff + 5000);
    env.receivers[PORT].events_on = 0;
    if (disable_port) begin
      env.setups[PORT].shadow.cfg.enable = 1'b0;
      env.regs.write_settings(PORT);
    end

    // A request early in frame n - 1 swaps at the frame start of frame n
    env.wait_position(PORT, 500);
    pulse_tick = env.framers[PORT].frame_of(env.sys.edges_total) + FRAME_WORDS;
    tag = env.model.superframe(PORT);
    fork
      if (disable_port) begin
        env.regs.commit(PORT, 1, result);
        check(result.passed, $sformatf("%s: disable commit not passed, code %0d", label,
                                       result.code));
      end
      watch_round(pulse_tick);
      begin
        // Frame n - 2 is closed at this cutoff with every burst matched
        env.wait_position(PORT, cutoff + 100);
        check_port_events(PORT, SUPERVISOR_EVENTS, {label, ": before the round"});
        check(env.receivers[PORT].event_queue.size() == 0, $sformatf(
              "%s: %0d burst events queued before the round", label,
              env.receivers[PORT].event_queue.size()));
        schedule_round(round, pulse_tick, tag);
      end
    join
    if (disable_port) env.scoreboard.expect_lists[PORT] = 0;
    check_stimulus(round, label);

    // Ahead of the cutoff of frame n, which would close frame n - 1
    env.wait_cycles(200);
    env.regs.read_port_status(PORT, count, in_sync, busy);
    check(in_sync != disable_port, $sformatf("%s: port in sync %0d after the round", label,
                                             in_sync));
    check_round(round, label);
    env.receivers[PORT].events_on = 1;

    // Enabled again, the port acquires sync at the next pulse and the frame
    // after it is the first with a governing list
    if (disable_port) begin
      env.setups[PORT].shadow.cfg.enable = 1'b1;
      env.regs.write_settings(PORT);
      env.commit(PORT, 1, result);
      check(result.passed, $sformatf("%s: enable commit not passed, code %0d", label, result.code
            ));
      arm_lists(PORT);
    end
    env.wait_frames(PORT, 2);
    check_port_events(PORT, SUPERVISOR_EVENTS, {label, ": after the round"});
  endtask

  virtual task body();
    reset_and_wait();
    env.receivers[PORT].rogue_pct = 0;
    bring_up(PORT, ONUS, 2, 200);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 1);
    for (int unsigned round = 0; round < ROUNDS; round++) run_round(round);
    check_lists(PORT, 8);
  endtask

endclass
