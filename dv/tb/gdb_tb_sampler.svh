// =============================================================================
// gdb_tb_sampler.svh : cover point sampling from the ports and the model
// =============================================================================

// The scoreboard calls ahead_of_step() before the model's step of an edge
// and behind_step() after it, so every change of model state is seen in the
// cycle of the words that caused it.
class gdb_tb_sampler;

  gdb_tb_coverage coverage;
  gdb_ref_model   model;

  // Model state of each port ahead of the step
  bit             in_sync       [NUM_PORTS];
  bit             enable        [NUM_PORTS];
  int unsigned    misses        [NUM_PORTS];
  int unsigned    position      [NUM_PORTS];
  int unsigned    count         [NUM_PORTS];
  bit             pending       [NUM_PORTS];
  longint         pending_cycle [NUM_PORTS];
  logic    [31:0] ranging_result[NUM_PORTS];
  longint         totals        [NUM_PORTS][PORT_EVENTS];
  int unsigned    check_frame   [NUM_PORTS];
  int unsigned    slot_queue;
  longint         activations;
  longint         report_wakes;
  bit             awake_seen    [NUM_PORTS][];

  // Words of the edge that need the state after the step
  bit             event_seen    [NUM_PORTS];
  burst_event_t   event_word    [NUM_PORTS];
  bit             usage_open    [NUM_PORTS];
  longint         estimate      [NUM_PORTS];
  longint         held_total    [NUM_PORTS];
  bit             monitored     [NUM_PORTS];

  function new(gdb_tb_coverage cover_points, gdb_ref_model ref_model);
    coverage = cover_points;
    model    = ref_model;
    foreach (awake_seen[p]) awake_seen[p] = new[ONUS_PER_PORT];
  endfunction

  // ===========================================================================
  // Before the step
  // ===========================================================================

  function void ahead_of_step(bit sync[NUM_PORTS], bit sync_before[NUM_PORTS]);
    foreach (in_sync[p]) begin
      gdb_ref_port state;
      state             = model.port[p];
      in_sync[p]        = state.in_sync;
      enable[p]         = state.tables.cfg.enable;
      misses[p]         = state.misses;
      position[p]       = state.position;
      count[p]          = state.count;
      pending[p]        = state.pending != null;
      pending_cycle[p]  = longint'(state.pending_cycle);
      ranging_result[p] = state.ranging_result;
      check_frame[p]    = state.supervisor.check_frame;
      foreach (totals[p][k]) totals[p][k] = state.event_total[k];
      event_seen[p]     = 0;
      usage_open[p]     = 0;

      // A pulse is judged by where the timer stands when it arrives. The
      // model holds the position of the cycle before, and the pulse is in
      // place when the next cycle after this one is position 0.
      if (sync[p] && !sync_before[p]) begin
        if (!state.tables.cfg.enable) coverage.malformed(MALFORMED_SYNC_DISABLED);
        else if (state.in_sync && state.position == model.frame_words - 2) begin
          coverage.timing(TIMING_PULSE_IN_PLACE);
        end else if (state.in_sync) begin
          coverage.timing(TIMING_MISPLACED_PULSE);
          coverage.malformed(MALFORMED_SYNC_MISPLACED);
        end
      end
      if (sync[p] && sync_before[p] && state.tables.cfg.enable) coverage.timing(TIMING_LONG_PULSE);
    end
    slot_queue  = model.slot_queue.size();
    activations = model.activations;
    report_wakes = model.report_wakes;
  endfunction

  function void report(int unsigned p, report_t word);
    if (word.reserved != 0) coverage.malformed(MALFORMED_REPORT_RESERVED);
    if (word.alloc >= ALLOCS_PER_PORT) coverage.malformed(MALFORMED_REPORT_ALLOC);
  endfunction

  function void hint(hint_t word);
    if (word.reserved_low != 0 || word.reserved_high != 0) coverage.malformed(MALFORMED_HINT_RESERVED);
    else if (word.port >= NUM_PORTS) coverage.malformed(MALFORMED_HINT_PORT);
    else if (word.alloc >= ALLOCS_PER_PORT) coverage.malformed(MALFORMED_HINT_ALLOC);
  endfunction

  function void burst_event(int unsigned p, burst_event_t word);
    gdb_ref_port state;
    state         = model.port[p];
    event_seen[p] = 1;
    event_word[p] = word;
    if (word.kind == EVENT_NONE || word.kind > EVENT_RANGING) begin
      coverage.malformed(MALFORMED_EVENT_KIND);
      return;
    end
    if (word.onu >= model.onus) begin
      coverage.malformed(MALFORMED_EVENT_ONU);
      return;
    end
    case (word.kind)
      EVENT_USAGE: begin
        if (word.alloc >= ALLOCS_PER_PORT) coverage.malformed(MALFORMED_USAGE_ALLOC);
        else if (word.value_a == 0 || word.value_b > word.value_a) begin
          coverage.malformed(MALFORMED_USAGE_WORDS);
        end else if (word.alloc < model.allocs) begin
          usage_open[p] = 1;
          estimate[p]   = state.estimate[word.alloc];
          held_total[p] = state.usage_held_total;
          monitored[p]  = state.copy_monitored[word.alloc];
        end
      end
      EVENT_RANGING: begin
        if (!state.ranging_active || state.ranging_onu != word.onu) begin
          coverage.malformed(MALFORMED_RANGING_IDLE);
        end
      end
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // After the step
  // ===========================================================================

  function void behind_step(longint cycle);
    foreach (in_sync[p]) begin
      gdb_ref_port state;
      state = model.port[p];

      // Frame timing
      if (!in_sync[p] && state.in_sync) coverage.timing(TIMING_ACQUISITION);
      if (state.misses > misses[p] && state.misses >= 1 && state.misses <= 3) begin
        coverage.timing(timing_item_e'(TIMING_FLYWHEEL_1 + state.misses - 1));
      end
      if (in_sync[p] && !state.in_sync) begin
        if (state.tables.cfg.enable) coverage.timing(TIMING_SYNC_LOSS);
        else if (position[p] != 0) coverage.timing(TIMING_DISABLE_MID_FRAME);
      end
      if (count[p] == (1 << SFC_W) - 1 && state.count == 0) coverage.timing(TIMING_COUNT_WRAP);

      // Swaps
      if (pending[p] && state.pending == null) begin
        if (!state.in_sync) coverage.commit_seen(COMMIT_ITEM_SWAP_WITHOUT_SYNC);
        else begin
          coverage.commit_seen(COMMIT_ITEM_SWAP_AT_FRAME_START);
          if (cycle - (pending_cycle[p] + longint'(model.commit_walk_cycles)) < 64) begin
            coverage.commit_seen(COMMIT_ITEM_SWAP_NEXT_TO_SLOT_END);
          end
        end
      end

      // Ranging outcomes
      if (state.ranging_result != ranging_result[p]) begin
        case (state.ranging_result[25:24])
          2'd1: coverage.discovery(DISCOVERY_RANGING_DONE);
          2'd2: coverage.discovery(DISCOVERY_OUT_OF_RANGE);
          2'd3: coverage.discovery(DISCOVERY_TIME_OUT);
          default: ;
        endcase
      end

      if (usage_open[p]) usage_outcome(p);
      if (event_seen[p]) supervisor_outcome(p);
    end
    if (model.slot_queue.size() > slot_queue) coverage.commit_seen(COMMIT_ITEM_WALK_QUEUED);
    if (model.activations != activations) coverage.monitor(MONITOR_ACTIVATION);
    if (model.report_wakes != report_wakes) coverage.power_seen(POWER_AWAKE_BY_REPORT);
  endfunction

  // The model holds an event taken from the cutoff on only while the block
  // certainly holds it, up to the earliest end of the Gather phase's
  // estimate reads, and counts it as held. An event that the model held, or
  // that names an allocation the monitor drops, has no outcome here.
  function void usage_outcome(int unsigned p);
    gdb_ref_port  state;
    burst_event_t word;
    longint       now_estimate;
    state = model.port[p];
    word  = event_word[p];
    if (state.usage_held_total != held_total[p]) begin
      coverage.monitor(MONITOR_HELD_IN_GATHER);
      return;
    end
    if (!monitored[p] || !state.copy_monitored[word.alloc]) return;
    now_estimate = model.port[p].estimate[word.alloc];
    if (now_estimate > estimate[p]) coverage.monitor(MONITOR_RAISE);
    else if (now_estimate < estimate[p]) coverage.monitor(MONITOR_LOWER);
    else if (word.value_a == word.value_b) coverage.monitor(MONITOR_FULL_UNCHANGED);
  endfunction

  function void supervisor_outcome(int unsigned p);
    gdb_ref_port  state;
    burst_event_t word;
    bit           lost;
    bit           late;
    bit           rogue;
    bit           error;
    state = model.port[p];
    word  = event_word[p];
    lost  = state.event_total[EVENT_LOST_BURST] != totals[p][EVENT_LOST_BURST];
    late  = state.event_total[EVENT_LATE_BURST] != totals[p][EVENT_LATE_BURST];
    rogue = state.event_total[EVENT_ROGUE] != totals[p][EVENT_ROGUE];
    error = state.event_total[EVENT_BURST_ERROR] != totals[p][EVENT_BURST_ERROR];
    if (!(word.kind inside {EVENT_START, EVENT_END, EVENT_LOSS, EVENT_IDLE_ENERGY})) return;

    if (lost) begin
      if (state.supervisor.check_frame != check_frame[p]) coverage.supervisor(SUPERVISOR_LOST_BY_CLOSE);
      else if (word.kind == EVENT_LOSS) coverage.supervisor(SUPERVISOR_LOST_BY_LOSS);
      else coverage.supervisor(SUPERVISOR_LOST_BY_SKIP);
    end
    if (late) coverage.supervisor(SUPERVISOR_LATE);
    if (rogue) begin
      case (word.kind)
        EVENT_START: coverage.supervisor(SUPERVISOR_ROGUE_START);
        EVENT_END: coverage.supervisor(SUPERVISOR_ROGUE_END);
        EVENT_IDLE_ENERGY: coverage.supervisor(SUPERVISOR_IDLE_ENERGY);
        default: ;
      endcase
    end
    // The event's own frame decides, which the model has loaded by now
    if (state.supervisor.started && state.supervisor.list != null &&
        (state.supervisor.check_frame & ((1 << TAG_W) - 1)) == word.rx_tag &&
        state.supervisor.in_discovery(word.value_a)) begin
      coverage.supervisor(SUPERVISOR_IN_DISCOVERY);
    end

    // A loss with a stale tag is a stale event, not an unmatched loss
    if (error) begin
      if (word.kind == EVENT_LOSS && state.supervisor.tagged_frame(word.rx_tag, state.count) >= 0) begin
        coverage.malformed(MALFORMED_LOSS_UNMATCHED);
      end else begin
        coverage.malformed(MALFORMED_STALE_TAG);
        coverage.supervisor(SUPERVISOR_STALE);
      end
    end
    if (word.kind == EVENT_START && state.supervisor.started && !late && !rogue && !error) begin
      coverage.supervisor(SUPERVISOR_ON_TIME);
    end
  endfunction

  // ===========================================================================
  // Frames and lists
  // ===========================================================================

  // Awake flags that fell since the port's last frame start
  function void frame_start(int unsigned p);
    foreach (awake_seen[p][o]) begin
      if (o >= model.onus) break;
      if (awake_seen[p][o] && !model.port[p].live[o].awake) coverage.power_seen(POWER_AWAKE_CLEARED);
      awake_seen[p][o] = model.port[p].live[o].awake;
    end
  endfunction

  function void list(gdb_grant_list seen, gdb_ref_list expected);
    int unsigned  p;
    gdb_ref_build item;
    p = seen.port;
    if (expected == null) return;
    if (expected.fallback) begin
      fallback_entries(p, expected);
      if (model.port[p].ranging_queue.size() != 0 || model.port[p].ranging_active) begin
        coverage.discovery(DISCOVERY_KEPT_OVER_FALLBACK);
      end
      return;
    end

    if (expected.view != null) begin
      if (expected.view.serial_open) begin
        coverage.discovery(expected.view.ranging_onu >= 0 ? DISCOVERY_WITH_RANGING :
                                                            DISCOVERY_WITHOUT_RANGING);
      end
      power_states(expected);
    end
    item = model.build[p];
    if (item != null && item.has_solve && item.frame_count == expected.frame_count) begin
      solve_items(item.solver);
    end
  endfunction

  function void power_states(gdb_ref_list expected);
    gdb_ref_view view;
    view = expected.view;
    if (view.tables == null) return;
    foreach (view.tables.onu[o]) begin
      onu_entry_t entry;
      bit         window;
      entry = view.tables.onu[o];
      if (!entry.enable || o >= view.live.size()) continue;
      window = wake_window(entry, SFC_W'(expected.frame_count));
      coverage.power_state(view.live[o].power, window);
      if (view.serial_open && view.onu_eligible[o] &&
          view.live[o].power inside {POWER_DOZE, POWER_SLEEP}) begin
        coverage.power_seen(POWER_WAKE_IN_DISCOVERY_FRAME);
      end
    end
  endfunction

  function void solve_items(gdb_ref_solve solver);
    int unsigned work_entries;
    int unsigned polls_served;
    bit          poll_waiting;
    if (solver.tier_stage[TIER_NON_ASSURED] == gdb_ref_solve::STAGE_WHOLE) coverage.solve_seen(SOLVE_NA_WHOLE);
    if (solver.tier_stage[TIER_NON_ASSURED] == gdb_ref_solve::STAGE_LEVEL) coverage.solve_seen(SOLVE_NA_LEVEL);
    if (solver.tier_stage[TIER_BEST_EFFORT] == gdb_ref_solve::STAGE_WHOLE) coverage.solve_seen(SOLVE_BE_WHOLE);
    if (solver.tier_stage[TIER_BEST_EFFORT] == gdb_ref_solve::STAGE_LEVEL) coverage.solve_seen(SOLVE_BE_LEVEL);
    work_entries = 0;
    polls_served = 0;
    poll_waiting = 0;
    foreach (solver.entry[i]) begin
      gdb_ref_work_t work;
      work = solver.entry[i];
      if (work.work) work_entries++;
      if (work.poll_served) polls_served++;
      if (work.f > 0) coverage.solve_seen(SOLVE_FILL);
      if (work.work && !work.poll_served && work.f == 0 && solver.leftover > 0 &&
          work.c + work.x > work.s && !solver.onu_granted.exists(work.onu) &&
          !solver.onu_fill_charged.exists(work.onu)) begin
        coverage.solve_seen(SOLVE_FILL_SKIPS_ONU);
      end
      if (work.skip && work.clear && i < solver.walk.size() && solver.walk[i].sla.enable) begin
        coverage.solve_seen(SOLVE_ONU_MISMATCH);
      end
      if (work.poll_mark && !work.poll_served && work.dm == 0 && !work.skip &&
          i < solver.walk.size() && solver.walk[i].eligible) begin
        poll_waiting = 1;
      end
    end
    if (poll_waiting && polls_served >= solver.cfg.poll_slots) coverage.solve_seen(SOLVE_POLLS_BEYOND_SLOTS);
    if (solver.left_out) begin
      coverage.solve_seen(work_entries >= GRANTS_PER_LIST ? SOLVE_ENTRIES_EXHAUSTED :
                                                       SOLVE_EXTRA_SLOTS_EXHAUSTED);
    end
  endfunction

  // Window entries of the last good list, as the fallback re-evaluates them
  function void fallback_entries(int unsigned p, gdb_ref_list expected);
    foreach (model.good_entries[p][i]) begin
      list_entry_t entry;
      grant_t      grant;
      longint      start;
      entry = model.good_entries[p][i];
      grant = entry.grant;
      if (entry.placeholder) coverage.fallback_entry(FALLBACK_PLACEHOLDER);
      if (grant.kind != GRANT_WINDOW) continue;
      if ((expected.frame_count & ((1 << entry.period_log2) - 1)) != entry.phase) begin
        coverage.fallback_entry(FALLBACK_DROPPED_BY_PHASE);
      end else if (expected.view != null && !expected.view.onu_eligible[grant.onu]) begin
        coverage.fallback_entry(FALLBACK_DROPPED_BY_ELIGIBILITY);
      end else begin
        start = longint'(entry.rx_position) + longint'(model.port[p].tables.cfg.eqd_max) -
            longint'(model.port[p].live[grant.onu].eqd);
        if (start != longint'(grant.start)) coverage.fallback_entry(FALLBACK_MOVED_BY_DELAY);
      end
    end
  endfunction

endclass
