// =============================================================================
// gdb_ref_port.sv : state of one port in the reference model
// =============================================================================

class gdb_ref_port;

  int unsigned                         index;
  int unsigned                         allocs;
  int unsigned                         onus;

  // Tables and ONU live state
  gdb_ref_tables                       tables;
  gdb_ref_tables                       pending;
  longint unsigned                     pending_cycle;
  onu_live_t                           live                [];

  // Frame timer
  bit                                  in_sync;
  int unsigned                         position;
  int unsigned                         count;
  int unsigned                         misses;
  bit                                  pulse;
  bit                                  timer_enable;
  bit                                  cutoff_in_frame;

  // Occupancy
  longint                              demand              [];
  int unsigned                         stamp               [];
  int unsigned                         inflight            [];
  int unsigned                         inflight_tag        [];

  // Active lists in walk order, head first
  bit                                  linked              [];
  int                                  linked_onu          [];
  bit                                  poll_mark           [];
  int                                  onu_ring            [$          ];

  // Allocations whose link word a link or unlink wrote, for the error model
  int unsigned                         link_writes         [$          ];
  int                                  alloc_ring          []            [$];

  // Credit
  bit                                  credit_used         [];
  int unsigned                         credit_stamp        [];
  longint                              assured_tokens      [];
  longint                              peak_tokens         [];

  // Estimate in sixteenths of a word, activation marks and the cycle from
  // which each can be offered
  longint                              estimate            [];
  bit                                  marked              [];
  longint unsigned                     mark_ready          [];
  longint unsigned                     usage_leave;
  int unsigned                         mark_count;
  longint unsigned                     activations_linked;

  // ONUs without a grant of their own that the leftover fill charged, over
  // the complete lists published
  longint unsigned                     fill_charged_onus;

  // Bits copied into the ingress and the monitor after a bank swap
  int unsigned                         copy_onu            [];
  bit                                  copy_reporting      [];
  bit                                  copy_monitored      [];
  bit                                  lc_bit              [];

  // The port's SLA copy runs from its swap to its last word. The FIFO and
  // the sweep wait for it, and hints checked in it skip the window check.
  bit                                  copying;

  // Hints for the next cutoff, and those latched at the last one
  bit                                  hint_stored         [];
  int unsigned                         hint_store          [];
  int unsigned                         hint_latched        [];
  int unsigned                         cutoffs;

  // Discovery
  int unsigned                         discovery_count;
  int unsigned                         ranging_queue       [$          ];
  bit                                  ranging_active;
  int unsigned                         ranging_onu;
  int unsigned                         ranging_frames;
  int unsigned                         ranging_limit;
  bit                                  ranging_received;
  bit                                  ranging_waiting;
  int unsigned                         ranging_delay;
  bit                                  ranging_timeout_due;
  longint                              ranging_written;

  // Freeze of the ingress, the words and sweeps in the FIFO, the last cycle
  // of a running sweep, and the usage events held while the Gather phase
  // reads the estimates
  bit                                  frozen;
  gdb_ref_event_t                      held                [$          ];
  longint                              sweep_end;
  longint                              usage_hold_end;

  // Words behind a sweep leave up to delta_high cycles after the model's
  // cycle, by the sweep's cycles without a visit. A word that did not wait
  // behind the one before it ends the run. run_chain is the model's leave
  // cycle of the next word of the run with no such wait, and -1 outside a
  // run. An ONU whose power write met a report wake of the run has awake 1
  // exactly when the shift is at least its awake_threshold, and -1 when its
  // flag is known.
  longint                              run_chain;
  longint                              run_word_chain;
  int                                  delta_low;
  int                                  delta_high;
  longint                              wake_chain          [];
  longint                              wake_write          [];
  int                                  awake_threshold     [];
  gdb_ref_event_t                      usage_held          [$          ];

  // The hold of usage events ends in a window from the cycle after
  // usage_hold_sure_end to the deadline. The model ends it at the start of
  // the window, and until estimate_open_until a host read of an estimate
  // may also give one of the values it had before the events taken from
  // estimate_from on.
  longint                              usage_hold_sure_end;
  longint                              usage_held_total;
  longint                              estimate_from;
  longint                              estimate_open_until;
  longint                              estimate_before     [int][$];

  // Lists that govern frames, by superframe count, and the frame in which
  // sync was last acquired
  gdb_ref_list                         governing[int];
  bit                                  acquired;
  int unsigned                         acquired_frame;
  gdb_ref_supervisor                   supervisor;

  // Expected port events since the last read, since reset, and interrupt status
  int unsigned                         event_count         [PORT_EVENTS];
  longint unsigned                     event_total         [PORT_EVENTS];
  logic              [PORT_EVENTS-1:0] irq_status;

  // Supervisor counters per ONU since the last read, and since reset
  int unsigned                         lost_count          [];
  int unsigned                         late_count          [];
  int unsigned                         rogue_count         [];
  longint unsigned                     lost_total          [];
  longint unsigned                     late_total          [];
  longint unsigned                     rogue_total         [];

  // Ranging result register
  logic              [           31:0] ranging_result;

  // Lists, occupancy and credit before the walk of a queued solve
  bit                                  saved_linked        [];
  int                                  saved_linked_onu    [];
  bit                                  saved_poll_mark     [];
  int                                  saved_onu_ring      [$          ];
  int                                  saved_alloc_ring    []            [$];
  longint                              saved_demand        [];
  int unsigned                         saved_inflight      [];
  bit                                  saved_credit_used   [];
  int unsigned                         saved_credit_stamp  [];
  longint                              saved_assured_tokens[];
  longint                              saved_peak_tokens   [];

  function new(int unsigned index, int unsigned allocs, int unsigned onus);
    this.index = index;
    this.allocs = allocs;
    this.onus = onus;
    live = new[onus];
    wake_chain = new[onus];
    wake_write = new[onus];
    awake_threshold = new[onus];
    demand = new[allocs];
    stamp = new[allocs];
    inflight = new[allocs];
    inflight_tag = new[allocs];
    linked = new[allocs];
    linked_onu = new[allocs];
    poll_mark = new[allocs];
    alloc_ring = new[onus];
    credit_used = new[allocs];
    credit_stamp = new[allocs];
    assured_tokens = new[allocs];
    peak_tokens = new[allocs];
    estimate = new[allocs];
    marked = new[allocs];
    mark_ready = new[allocs];
    copy_onu = new[allocs];
    copy_reporting = new[allocs];
    copy_monitored = new[allocs];
    lc_bit = new[allocs];
    hint_stored = new[allocs];
    hint_store = new[allocs];
    hint_latched = new[allocs];
    lost_count = new[onus];
    late_count = new[onus];
    rogue_count = new[onus];
    lost_total = new[onus];
    late_total = new[onus];
    rogue_total = new[onus];
    supervisor = new();
    clear();
  endfunction

  function void clear();
    tables = new(allocs, onus);
    pending = null;
    pending_cycle = 0;
    in_sync = 0;
    position = 0;
    count = 0;
    misses = 0;
    pulse = 0;
    timer_enable = 0;
    cutoff_in_frame = 0;
    activations_linked = 0;
    fill_charged_onus = 0;
    foreach (live[o]) begin
      live[o] = '0;
      wake_chain[o] = -1;
      wake_write[o] = -1;
      awake_threshold[o] = -1;
    end
    run_chain = -1;
    run_word_chain = -1;
    delta_low = 0;
    delta_high = 0;
    foreach (demand[a]) begin
      demand[a] = 0;
      stamp[a] = 0;
      inflight[a] = 0;
      inflight_tag[a] = 0;
      linked[a] = 0;
      linked_onu[a] = 0;
      poll_mark[a] = 0;
      credit_used[a] = 0;
      credit_stamp[a] = 0;
      assured_tokens[a] = 0;
      peak_tokens[a] = 0;
      estimate[a] = 0;
      marked[a] = 0;
      mark_ready[a] = 0;
      copy_onu[a] = 0;
      copy_reporting[a] = 0;
      copy_monitored[a] = 0;
      lc_bit[a] = 0;
      hint_stored[a] = 0;
      hint_store[a] = 0;
      hint_latched[a] = 0;
    end
    onu_ring.delete();
    link_writes.delete();
    foreach (alloc_ring[o]) alloc_ring[o].delete();
    usage_leave = 0;
    mark_count = 0;
    cutoffs = 0;
    discovery_count = 0;
    ranging_queue.delete();
    ranging_active = 0;
    ranging_onu = 0;
    ranging_frames = 0;
    ranging_limit = 0;
    ranging_received = 0;
    ranging_waiting = 0;
    ranging_delay = 0;
    ranging_timeout_due = 0;
    ranging_written = -1;
    frozen = 0;
    copying = 0;
    held.delete();
    sweep_end = -1;
    usage_hold_end = -1;
    usage_held.delete();
    usage_hold_sure_end = -1;
    usage_held_total = 0;
    estimate_from = -1;
    estimate_open_until = -1;
    estimate_before.delete();
    governing.delete();
    acquired = 0;
    acquired_frame = 0;
    supervisor = new();
    foreach (event_count[e]) begin
      event_count[e] = 0;
      event_total[e] = 0;
    end
    irq_status = '0;
    foreach (lost_count[o]) begin
      lost_count[o]  = 0;
      late_count[o]  = 0;
      rogue_count[o] = 0;
      lost_total[o]  = 0;
      late_total[o]  = 0;
      rogue_total[o] = 0;
    end
    ranging_result = '0;
  endfunction

  // ===========================================================================
  // Events and counters
  // ===========================================================================

  static function int unsigned saturate(int unsigned count);
    return (count < COUNTER_MAX) ? count + 1 : COUNTER_MAX;
  endfunction

  function void pulse_event(int unsigned event_index);
    event_count[event_index] = saturate(event_count[event_index]);
    event_total[event_index]++;
    irq_status[event_index] = 1;
  endfunction

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  function void copy_entry(int unsigned alloc);
    copy_onu[alloc] = tables.sla[alloc].onu;
    copy_reporting[alloc] = tables.sla[alloc].reporting;
    copy_monitored[alloc] = tables.sla[alloc].enable && !tables.sla[alloc].reporting;
  endfunction

  function void copy_window(int unsigned index);
    if (index < tables.window.size() && tables.window[index].enable &&
        tables.window[index].kind == WINDOW_LC) begin
      lc_bit[tables.window[index].alloc] = 1;
    end
  endfunction

  function bit sweep_pending();
    foreach (held[i]) if (held[i].kind == REF_SWEEP) return 1;
    return 0;
  endfunction

  // The ingress part of the copy, for a walk that waits for the copy's end
  function void copy_ingress_all();
    foreach (copy_onu[a]) begin
      copy_onu[a] = tables.sla[a].onu;
      copy_reporting[a] = tables.sla[a].reporting;
    end
  endfunction

  function void copy_all();
    foreach (lc_bit[a]) lc_bit[a] = 0;
    foreach (copy_onu[a]) copy_entry(a);
    foreach (tables.window[w]) copy_window(w);
  endfunction

  // ===========================================================================
  // Active lists
  // ===========================================================================

  // Both levels insert at the tail
  function void link(int unsigned alloc, bit mark);
    int unsigned onu;
    if (linked[alloc]) return;
    onu = copy_onu[alloc];
    linked[alloc] = 1;
    linked_onu[alloc] = onu;
    poll_mark[alloc] = mark;
    if (alloc_ring[onu].size() == 0) onu_ring.push_back(onu);
    else link_writes.push_back(alloc_ring[onu][alloc_ring[onu].size()-1]);
    alloc_ring[onu].push_back(alloc);
  endfunction

  function void unlink(int unsigned alloc);
    int unsigned onu;
    if (!linked[alloc]) return;
    onu = linked_onu[alloc];
    for (int i = 0; i < alloc_ring[onu].size(); i++) begin
      if (alloc_ring[onu][i] == alloc) begin
        if (i > 0) link_writes.push_back(alloc_ring[onu][i-1]);
        alloc_ring[onu].delete(i);
        break;
      end
    end
    linked[alloc] = 0;
    poll_mark[alloc] = 0;
    if (alloc_ring[onu].size() == 0) begin
      foreach (onu_ring[i]) begin
        if (onu_ring[i] == onu) begin
          onu_ring.delete(i);
          break;
        end
      end
    end
  endfunction

  // A solve dropped while queued never walks, so its decisions and credit
  // reads are taken back
  function void save_walk_state();
    saved_linked         = linked;
    saved_linked_onu     = linked_onu;
    saved_poll_mark      = poll_mark;
    saved_onu_ring       = onu_ring;
    saved_alloc_ring     = alloc_ring;
    saved_demand         = demand;
    saved_inflight       = inflight;
    saved_credit_used    = credit_used;
    saved_credit_stamp   = credit_stamp;
    saved_assured_tokens = assured_tokens;
    saved_peak_tokens    = peak_tokens;
  endfunction

  function void restore_walk_state();
    linked         = saved_linked;
    linked_onu     = saved_linked_onu;
    poll_mark      = saved_poll_mark;
    onu_ring       = saved_onu_ring;
    alloc_ring     = saved_alloc_ring;
    demand         = saved_demand;
    inflight       = saved_inflight;
    credit_used    = saved_credit_used;
    credit_stamp   = saved_credit_stamp;
    assured_tokens = saved_assured_tokens;
    peak_tokens    = saved_peak_tokens;
  endfunction

  // A rebuild empties the ring and every ONU list and links every linked
  // allocation again in ascending order under the ONU of the ingress copy,
  // so the walk runs from the ONU of the lowest one
  function void rebuild_lists();
    onu_ring.delete();
    foreach (alloc_ring[o]) alloc_ring[o].delete();
    foreach (linked[a]) begin
      int unsigned onu;
      if (!linked[a]) continue;
      onu = copy_onu[a];
      linked_onu[a] = onu;
      if (alloc_ring[onu].size() == 0) onu_ring.push_back(onu);
      alloc_ring[onu].push_back(a);
    end
  endfunction

  // The circular order never changes, only the head moves. A list that
  // begins at another allocation writes the old tail's link with the old
  // head.
  function void rotate_to(int unsigned onu, int unsigned alloc);
    int guard;
    if (alloc_ring[onu].size() > 0 && alloc_ring[onu][0] != alloc) begin
      link_writes.push_back(alloc_ring[onu][alloc_ring[onu].size()-1]);
    end
    guard = 0;
    while (onu_ring.size() > 0 && onu_ring[0] != onu && guard < onus) begin
      onu_ring.push_back(onu_ring.pop_front());
      guard++;
    end
    guard = 0;
    while (alloc_ring[onu].size() > 0 && alloc_ring[onu][0] != alloc && guard < allocs) begin
      alloc_ring[onu].push_back(alloc_ring[onu].pop_front());
      guard++;
    end
  endfunction

  // The next walk starts at the first ONU after the old head, in the old walk
  // order, that the walk's unlinks left in the ring, else at the old head
  function void advance_head(int walk_onus[$]);
    int unsigned next;
    bit          found;
    int          guard;
    if (walk_onus.size() == 0 || onu_ring.size() == 0) return;
    found = 0;
    for (int k = 1; k < walk_onus.size() && !found; k++) begin
      if (alloc_ring[walk_onus[k]].size() > 0) begin
        next  = walk_onus[k];
        found = 1;
      end
    end
    if (!found && alloc_ring[walk_onus[0]].size() > 0) begin
      next  = walk_onus[0];
      found = 1;
    end
    if (!found) return;
    guard = 0;
    while (onu_ring[0] != int'(next) && guard < onus) begin
      onu_ring.push_back(onu_ring.pop_front());
      guard++;
    end
  endfunction

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  function bit eligible(int unsigned onu, int unsigned frame_count);
    onu_entry_t entry;
    onu_live_t  state;
    bit         wake;
    entry = tables.onu[onu];
    state = live[onu];
    if (!entry.enable || !state.ranged || state.power == POWER_OFF) return 0;
    wake = (entry.wake_log2 <= 16) &&
           ((frame_count & ((1 << entry.wake_log2) - 1)) == entry.wake_phase);
    return state.power == POWER_ACTIVE || state.awake || wake;
  endfunction

  function bit wake_window(int unsigned onu, int unsigned frame_count);
    onu_entry_t entry;
    entry = tables.onu[onu];
    return (frame_count & ((1 << entry.wake_log2) - 1)) == entry.wake_phase;
  endfunction

endclass
