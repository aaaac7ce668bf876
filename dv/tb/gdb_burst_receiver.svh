// =============================================================================
// gdb_burst_receiver.svh : upstream burst playback and event source
// =============================================================================

typedef enum int {
  ACTION_EVENT,
  ACTION_GRANT_END
} burst_action_e;

class gdb_burst_action;
  longint        tick;
  burst_action_e kind;
  burst_event_t  word;
  grant_t        grant;
  bit            lost;
endclass

class gdb_burst_receiver;

  int unsigned port;
  virtual gdb_port_if bus;
  virtual gdb_sys_if sys;
  gdb_framer framer;
  gdb_port_setup setup;
  gdb_onu_population population;

  // Knobs
  bit events_on = 1;
  int unsigned event_latency = 4;
  int unsigned loss_pct = 0;
  int unsigned late_words = 0;  // a late burst arrives this many words behind
  int unsigned late_pct = 0;
  int unsigned rogue_pct = 50;  // chance per frame that a rogue ONU shows energy
  int unsigned event_gap_pct = 0;
  bit usage_all = 0;  // usage events for reporting allocations too
  bit ranging_answer = 1;
  int unsigned ranging_delay[ONUS_PER_PORT];  // delay a ranging measures
  bit ranging_mute[ONUS_PER_PORT];  // the ONU never answers in its ranging window

  gdb_burst_action actions[$];
  burst_event_t event_queue[$];
  longint events_sent;
  longint bursts_lost;
  longint bursts_late;
  longint idle_energy_sent;
  int unsigned lost_per_onu[ONUS_PER_PORT];
  int unsigned late_per_onu[ONUS_PER_PORT];

  function new(int unsigned port_index, virtual gdb_port_if port_bus, virtual gdb_sys_if sys_bus,
               gdb_framer port_framer, gdb_port_setup port_setup);
    port       = port_index;
    bus        = port_bus;
    sys        = sys_bus;
    framer     = port_framer;
    setup      = port_setup;
    population = port_framer.population;
  endfunction

  function void clear();
    actions.delete();
    event_queue.delete();
  endfunction

  function void clear_counts();
    bursts_lost = 0;
    bursts_late = 0;
    idle_energy_sent = 0;
    foreach (lost_per_onu[o]) begin
      lost_per_onu[o] = 0;
      late_per_onu[o] = 0;
    end
  endfunction

  // ===========================================================================
  // Scheduling of one list
  // ===========================================================================

  function void schedule(gdb_burst_action action);
    int index;
    index = actions.size();
    while (index > 0 && actions[index-1].tick > action.tick) index--;
    actions.insert(index, action);
  endfunction

  function burst_event_t event_word(event_kind_e kind, grant_t grant, int unsigned value_a,
                                    int unsigned value_b = 0);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.rx_tag  = grant.frame_tag;
    word.onu     = grant.onu;
    word.alloc   = grant.alloc;
    word.value_a = WORD_W'(value_a);
    word.value_b = 24'(value_b);
    return word;
  endfunction

  // Plays the list in the frame it governs, the frame after the one it was
  // published in.
  function void play(gdb_grant_list list);
    longint governed_start;
    longint burst_first;
    bit     lost;
    bit     late;

    // Position 0 is sampled one edge after the frame sync
    governed_start = framer.frame_of(list.first_tick - 1) + framer.frame_words + 1;
    lost = 0;
    late = 0;
    burst_first = 0;

    foreach (list.grants[i]) begin
      grant_t          grant;
      longint          position;
      longint          grant_end;
      gdb_burst_action action;

      grant = list.grants[i];
      if (grant.kind == GRANT_SERIAL) continue;

      // The ranged ONU answers in its window with its true delay
      if (grant.kind == GRANT_RANGING) begin
        if (events_on && ranging_answer && !ranging_mute[grant.onu]) begin
          action      = new();
          action.kind = ACTION_EVENT;
          action.tick = governed_start + grant.start - setup.active.cfg.eqd_max + grant.size / 2;
          action.word = event_word(EVENT_RANGING, grant, 0, ranging_delay[grant.onu]);
          schedule(action);
        end
        continue;
      end

      // The report rides in the last words of the grant, and the management
      // words sit between the overhead and the first grant of the burst.
      position  = setup.rx_position(grant);
      grant_end = position + grant.size;

      // Burst start
      if (grant.first_of_burst) begin
        // Only bursts whose first grant is long are made late, so the late
        // start still lies clear of the next burst and stays attributable.
        lost = $urandom_range(99) < loss_pct;
        late = !lost && grant.size >= 4 * late_words && $urandom_range(99) < late_pct;
        burst_first = position - profile_overhead(setup.active.profile[grant.profile]) +
            setup.active.profile[grant.profile].guard -
            (grant.mgmt ? setup.active.cfg.mgmt_words : 0) + (late ? late_words : 0);
        if (lost) begin
          bursts_lost++;
          lost_per_onu[grant.onu]++;
        end
        if (late) begin
          bursts_late++;
          late_per_onu[grant.onu]++;
        end
        if (events_on) begin
          action = new();
          action.kind = ACTION_EVENT;
          action.tick = governed_start + (burst_first < 0 ? 0 : burst_first) + event_latency;
          action.word = lost ? event_word(EVENT_LOSS, grant, 16'(burst_first)) :
              event_word(EVENT_START, grant, 16'(burst_first));
          schedule(action);
        end
      end

      // Grant payload, report and usage
      action       = new();
      action.kind  = ACTION_GRANT_END;
      action.tick  = governed_start + grant_end + event_latency;
      action.grant = grant;
      action.lost  = lost;
      schedule(action);

      // Burst end, on time even after a late start, so it never lands in the
      // next burst
      if (grant.last_of_burst && events_on && !lost) begin
        action      = new();
        action.kind = ACTION_EVENT;
        action.tick = governed_start + grant_end - 1 + event_latency;
        action.word = event_word(EVENT_END, grant, 16'(grant_end - 1));
        schedule(action);
      end
    end

    // Energy from rogue ONUs near the frame end, early enough that its event
    // is taken before any event of the next frame closes this one
    if (events_on) begin
      for (int unsigned o = 0; o < setup.onus_used; o++) begin
        if (population.behaviour[o] == ONU_ROGUE && $urandom_range(99) < rogue_pct) begin
          gdb_burst_action action;
          grant_t          blank;
          longint          position;
          blank           = '0;
          blank.onu       = ONU_W'(o);
          blank.frame_tag = TAG_W'(list.frame_tag());
          position        = FRAME_WORDS - 64 - $urandom_range(31);
          action          = new();
          action.kind     = ACTION_EVENT;
          action.tick     = governed_start + position + event_latency;
          action.word     = event_word(EVENT_IDLE_ENERGY, blank, 16'(position));
          schedule(action);
          idle_energy_sent++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Playback
  // ===========================================================================

  function void take_action(gdb_burst_action action);
    grant_t      grant;
    bit          silent;
    int unsigned used;

    if (action.kind == ACTION_EVENT) begin
      event_queue.push_back(action.word);
      if (action.word.kind == EVENT_RANGING && action.word.value_b <= setup.active.cfg.eqd_max) begin
        setup.live[action.word.onu].eqd    = EQD_W'(action.word.value_b);
        setup.live[action.word.onu].ranged = 1'b1;
      end
      return;
    end

    grant = action.grant;
    if (action.lost || grant.kind == GRANT_SERIAL || grant.kind == GRANT_RANGING) return;
    silent = !setup.reporting(grant.alloc) || population.behaviour[grant.onu] == ONU_SILENT;
    used   = population.transmit(grant.alloc, grant.size, silent);

    if (grant.report && !silent) begin
      framer.queue_report(grant.alloc, population.occupancy(grant.alloc), grant.frame_tag,
                          framer.tick() + framer.report_latency);
    end
    if (events_on && (silent || usage_all) && grant.kind == GRANT_DYNAMIC) begin
      event_queue.push_back(event_word(EVENT_USAGE, grant, grant.size, used));
    end
  endfunction

  task run();
    forever begin
      @(posedge bus.i_clk);

      while (actions.size() != 0 && actions[0].tick <= framer.tick()) begin
        take_action(actions.pop_front());
      end

      if (bus.burst_event_valid && bus.burst_event_ready && sys.rst_n) begin
        void'(event_queue.pop_front());
        events_sent++;
        bus.burst_event_valid <= 1'b0;
      end
      if (!bus.burst_event_valid || (bus.burst_event_ready && sys.rst_n)) begin
        if (event_queue.size() != 0 && $urandom_range(99) >= event_gap_pct) begin
          bus.burst_event_valid <= 1'b1;
          bus.burst_event_data  <= event_queue[0];
        end else begin
          bus.burst_event_valid <= 1'b0;
        end
      end
    end
  endtask

endclass
