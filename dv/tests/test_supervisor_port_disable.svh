// =============================================================================
// test_supervisor_port_disable.svh : supervisor events around a port disable
// =============================================================================

// Five events are taken in five cycles in a row, one per cycle, all tagged
// for a frame that stays open. The named ONUs have no burst in any list, so
// every checked start and end is rogue and the loss matches nothing. The
// frames of the round carry no other burst event.
//
// The first round is taken in the cycles S - 1 to S + 3 around the frame
// start S of frame n, tagged frame n - 1, with no commit, so all five are
// checked. In the next two a commit disables the port at S. The new bank is
// active from S + 1 and the timer leaves sync in S + 2, which stops the
// supervisor, so the events of S - 1 to S + 1 are checked and those of
// S + 2 and S + 3 are dropped without a count. These two rounds send the
// kinds in other cycles, so each kind is both checked and dropped once. In
// the last round the framer stops its pulses and the port leaves sync at
// the fourth missed wrap L, so of the events taken in L - 3 to L + 1 the
// first three are checked.
//
// The cycle in which an event is taken decides whether it is checked,
// however long it then waits in the supervisor's FIFO.
class test_supervisor_port_disable extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ONUS = 8;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned ROUND_EVENTS = 5;
  localparam int unsigned CHECKED_AT_STOP = 3;
  localparam int unsigned MISSED_WRAPS = 4;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  // ONUs without bursts, one per kind that names an ONU
  localparam int unsigned START_ONU = 100;
  localparam int unsigned END_ONU = 101;
  localparam int unsigned LOSS_ONU = 102;

  typedef enum int {
    ROUND_FRAME_START,
    ROUND_DISABLE,
    ROUND_SYNC_LOSS
  } round_mode_e;

  event_kind_e round_kinds[ROUNDS][ROUND_EVENTS] = '{
      '{EVENT_IDLE_ENERGY, EVENT_START, EVENT_IDLE_ENERGY, EVENT_END, EVENT_LOSS},
      '{EVENT_IDLE_ENERGY, EVENT_START, EVENT_IDLE_ENERGY, EVENT_END, EVENT_LOSS},
      '{EVENT_IDLE_ENERGY, EVENT_LOSS, EVENT_END, EVENT_START, EVENT_IDLE_ENERGY},
      '{EVENT_IDLE_ENERGY, EVENT_START, EVENT_IDLE_ENERGY, EVENT_END, EVENT_LOSS}
  };
  round_mode_e round_modes[ROUNDS] = '{
      ROUND_FRAME_START, ROUND_DISABLE, ROUND_DISABLE, ROUND_SYNC_LOSS
  };

  // Edges that took the round's events, from the edge that takes the first,
  // and the model's sync after the step of each edge of the round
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
  // actions at the edge before the first are taken from the first edge on
  function void schedule_round(int unsigned round, longint first_tick, int unsigned tag);
    foreach (round_kinds[round][i]) begin
      gdb_burst_action action;
      action      = new();
      action.kind = ACTION_EVENT;
      action.tick = first_tick - 1;
      action.word = event_word(round_kinds[round][i], tag);
      env.receivers[PORT].schedule(action);
    end
  endfunction

  // The model steps at the falling edge, so its state after the step of one
  // edge is read at the next rising edge
  task watch_round(longint first_tick);
    taken_offset.delete();
    while (env.sys.edges_total < first_tick + 2 * ROUND_EVENTS) begin
      longint offset;
      @(posedge env.sys.i_clk);
      offset = env.sys.edges_total - first_tick;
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
    checked = round_modes[round] == ROUND_FRAME_START ? ROUND_EVENTS : CHECKED_AT_STOP;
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

  // One word an edge, and the model leaving sync after the third
  function void check_stimulus(int unsigned round, string label);
    string taken;
    bit    sync_expected[ROUND_EVENTS];
    bit    sync_matched;
    taken = "";
    foreach (taken_offset[i]) taken = {taken, $sformatf(" %0d", taken_offset[i])};
    check(taken_offset.size() == ROUND_EVENTS && taken_offset[0] == 0 &&
          taken_offset[ROUND_EVENTS-1] == ROUND_EVENTS - 1, $sformatf(
          "%s: words taken at offsets%s, 0 to %0d expected", label, taken, ROUND_EVENTS - 1));
    sync_matched = 1;
    foreach (sync_expected[i]) begin
      sync_expected[i] = round_modes[round] == ROUND_FRAME_START || i < CHECKED_AT_STOP;
      if (model_sync[i] != sync_expected[i]) sync_matched = 0;
    end
    check(sync_matched, $sformatf(
          "%s: model in sync %p over the round, %p expected", label, model_sync, sync_expected));
  endfunction

  // ===========================================================================
  // Rounds
  // ===========================================================================

  // Frame n - 2 is closed at the cutoff of frame n - 1 with every burst
  // matched, and nothing closes frame n - 1 before the round
  task clear_before_round(int unsigned round, longint first_tick, int unsigned tag, string label);
    check_port_events(PORT, SUPERVISOR_EVENTS, {label, ": before the round"});
    check(env.receivers[PORT].event_queue.size() == 0, $sformatf(
          "%s: %0d burst events queued before the round", label,
          env.receivers[PORT].event_queue.size()));
    schedule_round(round, first_tick, tag);
  endtask

  // A request early in frame n - 1 swaps at the frame start of frame n. The
  // lists of frames n - 1 and n are played without events.
  task frame_start_round(int unsigned round, string label);
    commit_result_t result;
    longint         first_tick;
    int unsigned    tag;
    bit             disable_port;

    disable_port = round_modes[round] == ROUND_DISABLE;
    env.wait_position(PORT, cutoff + 5000);
    env.receivers[PORT].events_on = 0;
    if (disable_port) begin
      env.setups[PORT].shadow.cfg.enable = 1'b0;
      env.regs.write_settings(PORT);
    end
    env.wait_position(PORT, 500);
    first_tick = env.framers[PORT].frame_of(env.sys.edges_total) + FRAME_WORDS;
    tag = env.model.superframe(PORT);
    fork
      if (disable_port) begin
        env.regs.commit(PORT, 1, result);
        check(result.passed, $sformatf("%s: disable commit not passed, code %0d", label,
                                       result.code));
      end
      watch_round(first_tick);
      begin
        env.wait_position(PORT, cutoff + 100);
        clear_before_round(round, first_tick, tag, label);
      end
    join
    if (disable_port) env.scoreboard.expect_lists[PORT] = 0;
  endtask

  // The pulses stop early in frame n - 4, so frames n - 3 to n - 1 run on
  // the timer alone and the port leaves sync at the wrap where frame n would
  // start. Frames n - 2 and n - 1 are played without events.
  task sync_loss_round(int unsigned round, string label);
    longint loss_pulse;
    longint first_tick;
    env.wait_position(PORT, 500);
    env.framers[PORT].sync_on = 0;
    env.scoreboard.expect_lists[PORT] = 0;
    loss_pulse = env.framers[PORT].frame_of(env.sys.edges_total) + MISSED_WRAPS * FRAME_WORDS;
    first_tick = loss_pulse + 1 - CHECKED_AT_STOP;
    while (env.sys.edges_total < loss_pulse - 2 * FRAME_WORDS + 1 + cutoff + 5000) begin
      @(posedge env.sys.i_clk);
    end
    env.receivers[PORT].events_on = 0;
    while (env.sys.edges_total < loss_pulse - FRAME_WORDS + 1 + cutoff + 100) begin
      @(posedge env.sys.i_clk);
    end
    fork
      watch_round(first_tick);
      clear_before_round(round, first_tick, env.model.superframe(PORT), label);
    join
  endtask

  task run_round(int unsigned round);
    commit_result_t result;
    int unsigned    count;
    bit             in_sync;
    bit             busy;
    string          label;

    label = $sformatf("round %0d", round + 1);
    check(env.model.port[PORT].supervisor.started, $sformatf(
          "%s: supervisor not running before the round", label));
    if (round_modes[round] == ROUND_SYNC_LOSS) sync_loss_round(round, label);
    else frame_start_round(round, label);
    check_stimulus(round, label);

    // Ahead of any cutoff that would close the frame of the events
    env.wait_cycles(200);
    env.regs.read_port_status(PORT, count, in_sync, busy);
    check(in_sync == (round_modes[round] == ROUND_FRAME_START), $sformatf(
          "%s: port in sync %0d after the round", label, in_sync));
    check_round(round, label);
    env.receivers[PORT].events_on = 1;

    // The port acquires sync again at the next pulse, and the frame after it
    // is the first with a governing list
    case (round_modes[round])
      ROUND_DISABLE: begin
        env.setups[PORT].shadow.cfg.enable = 1'b1;
        env.regs.write_settings(PORT);
        env.commit(PORT, 1, result);
        check(result.passed, $sformatf("%s: enable commit not passed, code %0d", label,
                                       result.code));
        arm_lists(PORT);
      end
      ROUND_SYNC_LOSS: begin
        env.framers[PORT].sync_on = 1;
        arm_lists(PORT);
      end
      default: ;
    endcase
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
