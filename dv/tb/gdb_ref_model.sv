// =============================================================================
// gdb_ref_model.sv : transaction-level reference model of the scheduler
// =============================================================================

class gdb_ref_model;

  localparam int unsigned SYNC_LOSS_FRAMES = 4;
  localparam int unsigned COUNT_MASK = (1 << SFC_W) - 1;
  localparam int unsigned TAG_MASK = (1 << TAG_W) - 1;

  // Solve timing, used to place the fall of busy and gather_busy
  localparam int unsigned SCAN_CYCLES = WINDOWS_PER_PORT + 1;
  localparam int unsigned WALK_LEAD = 3;
  localparam int unsigned DECISION_LATENCY = 5;
  localparam int unsigned LEVEL_CYCLES = 90;
  localparam int unsigned ROTATION_CYCLES = 2;

  // Usage events held at the end of their hold reach the estimate RAM
  // within this many cycles
  localparam int unsigned USAGE_DRAIN_CYCLES = 32 + 4;

  // A report is written, and its wake applied, in the cycle after it leaves
  // the ingress FIFO
  localparam int unsigned REPORT_WRITE_LATENCY = 1;

  // A sweep spends at most one cycle without a visit for each group of this
  // many allocations
  localparam int unsigned SWEEP_GROUP = 32;
  localparam longint unsigned SLOT_NOT_STARTED = 64'h1000_0000_0000_0000;

  int unsigned     num_ports;
  int unsigned     frame_words;
  int unsigned     allocs;
  int unsigned     onus;

  // A passed commit of an in-sync port swaps at the first frame start this many
  // cycles after its request, because the commit walk ends within that time
  longint unsigned commit_walk_cycles;
  bit              auto_publish;

  // A solve is taken as complete at the estimated end of its write-back.
  // Clear it in a test that forces missed deadlines, so that the write-back
  // and the end of the freeze wait for the publication.
  bit              estimate_writeback;
  bit              verbose;
  bit              trace_solves;

  gdb_ref_ecc      ecc;
  gdb_ref_port     port               [];
  gdb_ref_build    build              [];
  gdb_ref_list     ready              [$ ];
  list_entry_t     good_entries       []   [$];
  bit              good_valid         [];
  bit              list_free          [];
  gdb_ref_tables   good_tables        [];
  longint          last_sync          [];

  longint          now;
  gdb_ref_event_t  waiting            [$ ];
  gdb_ref_event_t  hint_checks        [$ ];

  // Wakes of written reports, set in their write cycle after the host's
  // live-state writes of that cycle
  int              wake_port          [$ ];
  int unsigned     wake_onu           [$ ];
  longint          wake_cycle         [$ ];
  longint          wake_chain         [$ ];

  // Power writes whose order against a report wake the ports leave open,
  // and cutoffs that found such an order still unresolved
  longint          awake_open_writes;
  longint          awake_unresolved;

  // Configuration copy streams, one port at a time
  int              copy_port;
  longint          copy_first;
  int unsigned     copy_queue         [$ ];
  int              copy_last;
  bit              copy_waiting;

  // Activation offers, one at a time over the ports. The offer waits for a
  // cycle in which its port's report stream is ready and carries no word.
  // Release is judged in the cycle before the offer, so the hold of each
  // port in the previous cycle is kept.
  int              offer_last;
  int              offer_port;
  int unsigned     offer_alloc;
  longint          activations;
  longint          report_wakes;
  bit              in_hold            [];
  bit              held_cycle         [];
  bit              held_before        [];
  bit              report_free        [];
  longint          report_free_cycle;

  // Commit walks hold one slot each, queued ports lowest first
  longint          slot_end;
  int unsigned     slot_queue         [$];

  // Last cycle of the write-back of the latest queued solve, and the cycles
  // in which the testbench held the solver's grant records
  longint          solver_free;
  longint          hold_start;
  longint          hold_end;

  // Malformed hints since the last read and since reset, global interrupt
  longint          rebuilds;
  int unsigned     hint_errors;
  longint unsigned hint_errors_total;
  bit              global_irq;
  string           messages           [$ ];
  int unsigned     warnings;

  function new(int unsigned num_ports = NUM_PORTS, int unsigned frame_words = FRAME_WORDS,
               int unsigned allocs = ALLOCS_PER_PORT, int unsigned onus = ONUS_PER_PORT);
    this.num_ports = num_ports;
    this.frame_words = frame_words;
    this.allocs = allocs;
    this.onus = onus;
    commit_walk_cycles = 10000;
    auto_publish = 1;
    estimate_writeback = 1;
    verbose = $test$plusargs("REF_VERBOSE");
    trace_solves = $test$plusargs("REF_TRACE");
    port = new[num_ports];
    build = new[num_ports];
    good_entries = new[num_ports];
    good_valid = new[num_ports];
    list_free = new[num_ports];
    good_tables = new[num_ports];
    last_sync = new[num_ports];
    in_hold = new[num_ports];
    held_cycle = new[num_ports];
    held_before = new[num_ports];
    report_free = new[num_ports];
    foreach (port[p]) port[p] = new(p, allocs, onus);
    ecc = new(num_ports);
    reset();
  endfunction

  function void note(string text);
    messages.push_back(text);
    if (verbose) $display("gdb_ref_model: %s", text);
  endfunction

  function void warn(string text);
    warnings++;
    note({"warning: ", text});
  endfunction

  // ===========================================================================
  // Reset and configuration
  // ===========================================================================

  function void reset();
    foreach (port[p]) begin
      port[p].clear();
      build[p] = null;
      good_entries[p].delete();
      good_valid[p]  = 0;
      good_tables[p] = null;
      list_free[p]   = 0;
      last_sync[p]   = -2;
    end
    ready.delete();
    waiting.delete();
    wake_port.delete();
    wake_onu.delete();
    wake_cycle.delete();
    wake_chain.delete();
    hint_checks.delete();
    copy_port  = -1;
    copy_first = 0;
    copy_queue.delete();
    copy_last = -1;
    copy_waiting = 0;
    offer_last = -1;
    offer_port = -1;
    offer_alloc = 0;
    foreach (in_hold[p]) begin
      in_hold[p] = 0;
      held_cycle[p] = 0;
      held_before[p] = 0;
    end
    foreach (report_free[p]) report_free[p] = 1;
    report_free_cycle = -1;
    slot_end = -1;
    slot_queue.delete();
    solver_free = -1;
    hold_start = -1;
    hold_end = -1;
    hint_errors = 0;
    hint_errors_total = 0;
    global_irq = 0;
    rebuilds = 0;
    ecc.reset();
    now = -1;
  endfunction

  // Tables that are already active and copied, for the start of a test
  function void set_tables(int p, gdb_ref_tables tables);
    port[p].tables  = tables.copy();
    port[p].pending = null;
    port[p].copy_all();
  endfunction

  // A request accepted in this cycle walks from it when the slot is free and
  // nobody is queued. A rejected request comes without tables and only takes
  // the slot. The swap waits for the end of the slot.
  // Phase count L of a bank, the largest period of its enabled windows
  static function int unsigned phase_log2(gdb_ref_tables tables);
    int unsigned most;
    most = 0;
    foreach (tables.window[w]) begin
      if (tables.window[w].enable && tables.window[w].period_log2 > most) begin
        most = tables.window[w].period_log2;
      end
    end
    return most;
  endfunction

  function void commit(int p, gdb_ref_tables tables, longint unsigned cycle);
    port[p].pending = (tables != null) ? tables.copy() : null;
    if (tables != null) ecc.walk_writes(p, phase_log2(tables));
    port[p].pending_cycle = SLOT_NOT_STARTED;
    if (slot_queue.size() == 0 && slot_end < longint'(cycle)) start_walk(p, longint'(cycle));
    else slot_queue.push_back(p);
  endfunction

  function void start_walk(int p, longint cycle);
    slot_end = cycle + longint'(commit_walk_cycles) - 1;
    if (port[p].pending != null) port[p].pending_cycle = cycle;
    note($sformatf("port %0d commit walk from cycle %0d", p, cycle));
  endfunction

  // The freed slot goes to the lowest queued port in the same cycle
  function void next_walk(longint t);
    int lowest;
    if (slot_queue.size() == 0 || t <= slot_end) return;
    lowest = 0;
    foreach (slot_queue[i]) if (slot_queue[i] < slot_queue[lowest]) lowest = i;
    start_walk(slot_queue[lowest], t);
    slot_queue.delete(lowest);
  endfunction

  function void bank_swapped(int p, longint unsigned cycle);
    if (port[p].pending != null) begin
      port[p].pending_cycle = cycle;
      swap(p);
    end
  endfunction

  function void swap(int p);
    port[p].tables  = port[p].pending;
    port[p].pending = null;
    ecc.bank_swap(p, now);
    note($sformatf("port %0d bank swap", p));

    // The swap pulse clears the latency-critical bits, then the copy follows
    foreach (port[p].lc_bit[a]) port[p].lc_bit[a] = 0;
    port[p].copying = 1;
    foreach (copy_queue[i]) if (copy_queue[i] == p) return;
    copy_queue.push_back(p);
    if (copy_port < 0 && !copy_waiting) begin
      copy_waiting = 1;
      copy_first   = now + 4;
    end
  endfunction

  // Waiting copies start in turn from the port after the one copied last
  function void next_copy(longint first);
    copy_port = -1;
    for (int k = 1; k <= num_ports && copy_port < 0; k++) begin
      int candidate;
      candidate = (copy_last + k) % num_ports;
      foreach (copy_queue[i]) begin
        if (copy_queue[i] == candidate) begin
          copy_queue.delete(i);
          copy_port  = candidate;
          copy_first = first;
          break;
        end
      end
    end
  endfunction

  // SLA entry a and window a of the port being copied leave in cycle first + a
  function void copy_step(longint t);
    longint index;
    if (copy_port < 0 && copy_waiting) begin
      copy_waiting = 0;
      next_copy(copy_first);
    end
    if (copy_port < 0 || t < copy_first) return;
    index = t - copy_first;
    if (index < allocs) begin
      port[copy_port].copy_entry(int'(index));
      ecc_copy_word(copy_port, int'(index));
    end
    if (index < WINDOWS_PER_PORT) port[copy_port].copy_window(int'(index));
    if (index < allocs - 1) return;
    end_copy(copy_port);

    // The next port in turn starts three cycles after the last word
    copy_last = copy_port;
    next_copy(t + 3);
  endfunction

  // Cycle of the last SLA word of the port's copy, with the copies before it
  // in turn. Datapath reads that delay a copy are not counted.
  function longint copy_end(int p);
    longint first;
    int     last;
    if (copy_port >= 0) begin
      if (copy_port == p) return copy_first + allocs - 1;
      first = copy_first + allocs + 2;
      last  = copy_port;
    end else begin
      first = copy_first;
      last  = copy_last;
    end
    for (int k = 1; k <= num_ports; k++) begin
      int candidate;
      candidate = (last + k) % num_ports;
      foreach (copy_queue[i]) begin
        if (copy_queue[i] == candidate) begin
          if (candidate == p) return first + allocs - 1;
          first += allocs + 2;
        end
      end
    end
    return now;
  endfunction

  // An SLA entry whose word 0 reads uncorrectable is sent with enable, onu
  // and reporting at 0 (specification, section 6.8)
  function void ecc_copy_word(int p, int unsigned alloc);
    if (ecc.latent_errors() == 0 || !ecc.copy_word_bad(p, alloc)) return;
    port[p].copy_onu[alloc] = 0;
    port[p].copy_reporting[alloc] = 0;
    port[p].copy_monitored[alloc] = 0;
  endfunction

  // A sweep held for the copy runs after the port's last SLA copy word, and
  // the words behind it follow, so all of them take the new ONUs
  function void end_copy(int p);
    port[p].copying = 0;
  endfunction

  function void set_onu_live(int p, int onu, onu_live_t live, longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_LIVE_STATE, p, cycle);
    event_item.onu = onu;
    event_item.live = live;
    post(event_item);
  endfunction

  function void set_onu_live_word(int p, int onu, int word, logic [31:0] data,
                                  longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_LIVE_WORD, p, cycle);
    event_item.onu = onu;
    event_item.word = word;
    event_item.data = 64'(data);
    post(event_item);
  endfunction

  function void ranging_command(int p, int onu, longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_COMMAND, p, cycle);
    event_item.onu = onu;
    post(event_item);
  endfunction

  // ===========================================================================
  // Port events
  // ===========================================================================

  static function gdb_ref_event_t empty_event(gdb_ref_event_kind_e kind, int unsigned p,
                                              longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item.kind  = kind;
    event_item.port  = p;
    event_item.cycle = cycle;
    event_item.count = 0;
    event_item.data  = '0;
    event_item.onu   = 0;
    event_item.word  = 0;
    event_item.live  = '0;
    return event_item;
  endfunction

  function void post(gdb_ref_event_t event_item);
    if (longint'(event_item.cycle) <= now) begin
      warn($sformatf("event of cycle %0d posted after cycle %0d was advanced", event_item.cycle, now
           ));
      dispatch(event_item);
      return;
    end
    waiting.push_back(event_item);
  endfunction

  function void frame_sync(int p, longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_SYNC, p, cycle);
    post(event_item);
  endfunction

  function void report(int p, report_t word, longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_REPORT, p, cycle);
    event_item.data = 64'(word);
    post(event_item);
  endfunction

  function void hint(hint_t word, longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_HINT, word.port, cycle);
    event_item.data = word;
    post(event_item);
  endfunction

  function void burst_event(int p, burst_event_t word, longint unsigned cycle);
    gdb_ref_event_t event_item;
    event_item = empty_event(REF_BURST, p, cycle);
    event_item.data = word;
    post(event_item);
  endfunction

  // ===========================================================================
  // Time
  // ===========================================================================

  function void advance(longint unsigned cycle);
    while (now < longint'(cycle)) begin
      now++;
      step(longint'(now));
    end
  endfunction

  function void step(longint t);
    bit             frame_start[NUM_PORTS];
    bit             cutoff     [NUM_PORTS];
    bit             deadline   [NUM_PORTS];
    gdb_ref_event_t later      [        $];

    ecc.advance(t);
    foreach (port[p]) begin
      if (port[p].link_writes.size() == 0) continue;
      foreach (port[p].link_writes[i]) begin
        ecc.written(gdb_ref_ecc::LINK_FIRST + p, port[p].link_writes[i], 0);
      end
      port[p].link_writes.delete();
    end
    foreach (port[p]) timer_step(p, frame_start[p], cutoff[p], deadline[p]);

    // Ends of the usage hold and of the freeze come before the strobes and
    // words of the cycle
    foreach (port[p]) begin
      if (port[p].usage_hold_end >= 0 && t >= port[p].usage_hold_end) release_usage(p);
      if (port[p].estimate_open_until >= 0 && t > port[p].estimate_open_until) begin
        port[p].estimate_from = -1;
        port[p].estimate_open_until = -1;
        port[p].estimate_before.delete();
      end

      // A port that leaves sync drops its solve without write-back
      if (!port[p].in_sync && build[p] != null && build[p].has_solve &&
          !build[p].deadline_seen && !build[p].written_back && !build[p].abandoned) begin
        drop_solve(p);
      end
      if (estimate_writeback && build[p] != null && build[p].has_solve &&
          !build[p].written_back && !build[p].abandoned && t >= build[p].writeback_end) begin
        end_writeback(p);
      end
    end

    // Words that leave the FIFO in this cycle come before the strobes
    foreach (port[p]) drain(p, t);

    // Hints accepted in the previous cycle are checked against the bits of this one
    foreach (hint_checks[i]) check_hint(hint_checks[i]);
    hint_checks.delete();

    // Strobes of the cycle come before the words accepted in it
    next_walk(t);
    foreach (port[p]) begin
      if (port[p].pending != null && !port[p].in_sync &&
          t >= longint'(port[p].pending_cycle + commit_walk_cycles)) begin
        swap(p);
      end
    end
    foreach (port[p]) if (frame_start[p]) on_frame_start(p, t);
    foreach (port[p]) begin
      if (cutoff[p]) in_hold[p] = 1;
      held_cycle[p] = in_hold[p];
      if (!port[p].in_sync && in_hold[p]) end_hold(p, t);
    end
    foreach (port[p]) if (cutoff[p]) on_cutoff(p, t);
    foreach (port[p]) if (deadline[p]) on_deadline(p, t);
    foreach (port[p]) if (deadline[p]) end_hold(p, t);
    foreach (port[p]) if (deadline[p] || !port[p].in_sync) close_estimates(p, t);
    copy_step(t);

    if (waiting.size() != 0) begin
      foreach (waiting[i]) begin
        if (longint'(waiting[i].cycle) == t) dispatch(waiting[i]);
        else later.push_back(waiting[i]);
      end
      waiting = later;
    end
    if (wake_port.size() != 0) apply_wakes(t, -1);

    offer_activation(t);
    foreach (port[p]) held_before[p] = held_cycle[p];

    foreach (port[p]) begin
      if (port[p].ranging_timeout_due) begin
        port[p].ranging_timeout_due = 0;
        if (port[p].ranging_active && !port[p].ranging_received) begin
          port[p].ranging_active = 0;
          port[p].ranging_result = ranging_word(0, port[p].ranging_onu, 3);
          port[p].pulse_event(EVENT_RANGING_FAILED);
          note($sformatf("port %0d ranging of ONU %0d timed out", p, port[p].ranging_onu));
        end
      end
    end
  endfunction

  function void timer_step(int p, output bit frame_start, output bit cutoff, output bit deadline);
    gdb_ref_port state;
    bit          acquiring;
    state = port[p];
    acquiring = 0;
    frame_start = 0;
    cutoff = 0;
    deadline = 0;
    if (!state.timer_enable) begin
      state.position = 0;
      state.in_sync  = 0;
      state.misses   = 0;
      state.supervisor.stop();
    end else if (!state.in_sync) begin
      if (state.pulse) begin
        state.position = 0;
        state.in_sync = 1;
        state.misses = 0;
        frame_start = 1;
        acquiring = 1;
      end else begin
        state.position = (state.position + 1) % frame_words;
      end
    end else if (state.position == frame_words - 1) begin
      state.position = 0;
      if (state.pulse) begin
        state.misses = 0;
        frame_start  = 1;
      end else if (state.misses < SYNC_LOSS_FRAMES - 1) begin
        state.misses++;
        frame_start = 1;
      end else begin
        state.in_sync = 0;
        state.misses  = 0;
        state.pulse_event(EVENT_SYNC_LOSS);
        state.supervisor.stop();
        note($sformatf("port %0d lost sync", p));
      end
      if (!state.pulse) state.pulse_event(EVENT_SYNC_ERROR);
    end else begin
      if (state.pulse) state.pulse_event(EVENT_SYNC_ERROR);
      state.position++;
    end
    state.pulse = 0;
    if (frame_start) state.count = (state.count + 1) & COUNT_MASK;

    // The frame in which sync is acquired has no governing list
    if (acquiring) begin
      state.acquired = 1;
      state.acquired_frame = state.count;
    end
    if (state.in_sync) begin
      cutoff   = (state.position == state.tables.cfg.cutoff);
      deadline = (state.position == state.tables.cfg.deadline);
    end

    // A swap later in this step reaches the timer in the step after the next,
    // because the new bank is active from the cycle after the swap cycle
    state.timer_enable = state.tables.cfg.enable;
  endfunction

  // ===========================================================================
  // Dispatch, freeze and replay
  // ===========================================================================

  function void dispatch(gdb_ref_event_t event_item);
    gdb_ref_port state;
    state = port[event_item.port];
    event_item.count = state.count;
    case (event_item.kind)
      REF_SYNC: begin
        // A pulse longer than one cycle counts once
        if (last_sync[event_item.port] != longint'(event_item.cycle) - 1) state.pulse = 1;
        last_sync[event_item.port] = event_item.cycle;
      end
      REF_HINT: begin
        event_item.count = state.cutoffs;
        hint_checks.push_back(event_item);
      end
      REF_LIVE_WORD, REF_LIVE_STATE: apply_live(event_item);
      REF_COMMAND: state.ranging_queue.push_back(event_item.onu);
      REF_RANGING: match_ranging(event_item);
      REF_BURST: route_burst(event_item);
      default: hold(event_item);
    endcase
  endfunction

  // Words and sweeps enter the port's FIFO in order
  function void hold(gdb_ref_event_t event_item);
    gdb_ref_port state;
    state = port[event_item.port];

    // Only the later of two pending sweeps runs
    if (event_item.kind == REF_SWEEP) begin
      for (int i = state.held.size() - 1; i >= 0; i--) begin
        if (state.held[i].kind == REF_SWEEP) state.held.delete(i);
      end
    end
    state.held.push_back(event_item);
  endfunction

  function void release_freeze(int p);
    port[p].frozen = 0;
    apply_ranging(p);
  endfunction

  // One word leaves the FIFO per cycle, from the cycle after it was taken,
  // except while the port is frozen, its sweep runs, or its SLA copy runs
  // from the swap pulse to the last SLA word. A sweep starts in the cycle
  // after its frame start at the earliest and runs one cycle more than it
  // links.
  function void drain(int p, longint t);
    gdb_ref_port    state;
    gdb_ref_event_t item;
    state = port[p];
    while (!state.frozen && !state.copying && state.held.size() != 0 && t > state.sweep_end &&
           t > longint'(state.held[0].cycle)) begin
      item = state.held.pop_front();
      if (item.kind == REF_SWEEP) begin
        state.sweep_end  = t + apply_sweep(item);
        state.run_chain  = state.sweep_end + 1;
        state.delta_low  = 0;
        state.delta_high = (allocs + SWEEP_GROUP - 1) / SWEEP_GROUP;
      end else begin
        if (state.run_chain >= 0 && t < state.run_chain + state.delta_high) begin
          state.run_word_chain = state.run_chain;
          state.run_chain++;
        end else begin
          state.run_chain = -1;
        end
        apply(item);
        state.run_word_chain = -1;
        break;
      end
    end
  endfunction

  // The walk waits for the words and the sweep taken before the cutoff, and
  // with them for a copy that holds them
  function void flush(int p, longint t);
    gdb_ref_port state;
    state = port[p];
    if (state.frozen) return;
    if (state.copying && state.held.size() != 0 && longint'(state.held[0].cycle) < t) begin
      state.copy_ingress_all();
      foreach (state.copy_onu[a]) ecc_copy_word(p, a);
    end
    state.run_chain = -1;
    while (state.held.size() != 0 && longint'(state.held[0].cycle) < t) begin
      gdb_ref_event_t item;
      item = state.held.pop_front();
      if (item.kind == REF_SWEEP) void'(apply_sweep(item));
      else apply(item);
    end
  endfunction

  // Usage events taken from the cutoff on wait until the Gather phase has
  // read every estimate. The model releases them at the earliest end of
  // that hold.
  function void release_usage(int p);
    gdb_ref_event_t held[$];
    held = port[p].usage_held;
    port[p].usage_held.delete();
    port[p].usage_hold_end = -1;
    port[p].usage_hold_sure_end = -1;
    foreach (held[i]) apply(held[i]);
  endfunction

  // The block can end the hold as late as the deadline, or the first cycle
  // without sync, and then applies what it held
  function void close_estimates(int p, longint t);
    if (port[p].estimate_from >= 0 && port[p].estimate_open_until < 0) begin
      port[p].estimate_open_until = t + USAGE_DRAIN_CYCLES;
    end
  endfunction

  // A host read of an estimate while the end of the hold is open
  function bit estimate_allowed(int p, int unsigned a, longint value);
    if (value == port[p].estimate[a]) return 1;
    if (port[p].estimate_before.exists(a)) begin
      foreach (port[p].estimate_before[a][i]) if (port[p].estimate_before[a][i] == value) return 1;
    end
    return 0;
  endfunction

  // Last cycle in which the block certainly still holds usage events. The
  // walk starts two cycles after the phase read at the earliest, its first
  // entry leaves three cycles later and one entry follows per cycle. The
  // estimate of an enabled, non-reporting entry of its own ONU must be read,
  // and not before the entry arrives, so the hold lasts at least until the
  // cycle before the last such entry. Without one, only the cutoff cycle is
  // certain.
  function longint sure_hold_end(gdb_ref_solve solver, longint cutoff_cycle);
    longint last;
    last = cutoff_cycle;
    foreach (solver.walk[i]) begin
      if (solver.walk[i].sla.enable && !solver.walk[i].sla.reporting &&
          solver.walk[i].sla.onu == solver.walk[i].onu) begin
        last = cutoff_cycle + 4 + i;
      end
    end
    return last;
  endfunction

  function void apply(gdb_ref_event_t event_item);
    case (event_item.kind)
      REF_REPORT: apply_report(event_item);
      REF_USAGE:  apply_usage(event_item);
      REF_SWEEP:  void'(apply_sweep(event_item));
      REF_ACTIVATION: activate(event_item.port, int'(event_item.data));
      default:    ;
    endcase
  endfunction

  // ===========================================================================
  // Ingress
  // ===========================================================================

  function void apply_report(gdb_ref_event_t event_item);
    gdb_ref_port state;
    report_t     word;
    sla_entry_t  sla;
    int unsigned alloc;
    longint      occupancy;
    int unsigned distance;

    state = port[event_item.port];
    word  = report_t'(event_item.data[REPORT_W-1:0]);
    alloc = word.alloc;
    if (word.reserved != 0 || alloc >= allocs) begin
      state.pulse_event(EVENT_MALFORMED_REPORT);
      return;
    end
    sla = state.tables.sla[alloc];
    if (!sla.enable) return;

    // A bad flight word reads as 0, so the demand is written as R and the
    // flight word as 0. The demand word is not read.
    if (ecc.latent_errors() != 0) begin
      if (ecc.report_flight_bad(event_item.port, alloc, now)) begin
        state.inflight_tag[alloc] = 0;
        state.inflight[alloc] = 0;
      end
      ecc.occupancy_written(event_item.port, alloc);
    end

    // In-flight grant
    occupancy = word.occupancy;
    distance  = (state.inflight_tag[alloc] - word.rx_tag) & TAG_MASK;
    if (distance >= 1 && distance <= 7) begin
      state.demand[alloc] = (occupancy > state.inflight[alloc]) ?
                            occupancy - state.inflight[alloc] : 0;
    end else begin
      state.demand[alloc]   = occupancy;
      state.inflight[alloc] = 0;
    end
    state.stamp[alloc] = event_item.count;
    if (state.demand[alloc] != 0) state.link(alloc, 0);

    // Wake on backlog
    if (state.copy_reporting[alloc] && occupancy > state.tables.cfg.wake_threshold) begin
      wake_port.push_back(event_item.port);
      wake_onu.push_back(state.copy_onu[alloc]);
      wake_cycle.push_back(now + REPORT_WRITE_LATENCY);
      wake_chain.push_back(state.run_word_chain < 0 ? -1 :
                           state.run_word_chain + REPORT_WRITE_LATENCY);
    end
  endfunction

  // Wakes due by the cycle, of one port or of all ports when p is negative
  function void apply_wakes(longint t, int p);
    for (int i = 0; i < wake_port.size(); ) begin
      if (wake_cycle[i] <= t && (p < 0 || wake_port[i] == p)) begin
        wake(wake_port[i], wake_onu[i], wake_cycle[i], wake_chain[i]);
        wake_port.delete(i);
        wake_onu.delete(i);
        wake_cycle.delete(i);
        wake_chain.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // The write cycle of a wake of a run can lie up to the run's shift after
  // the model's, so the next power write of the ONU remembers both
  function void wake(int p, int unsigned onu, longint cycle, longint chain);
    port[p].wake_write[onu] = cycle;
    port[p].wake_chain[onu] = chain;
    if (port[p].live[onu].power == POWER_DOZE || port[p].live[onu].power == POWER_SLEEP) begin
      if (!port[p].live[onu].awake) report_wakes++;
      port[p].live[onu].awake = 1;
      port[p].awake_threshold[onu] = -1;
    end
  endfunction

  // A power write in cycle h that leaves a doze or sleep ONU asleep meets a
  // report wake of a run that the model wrote before h. The block writes
  // that wake in h or later, so that the ONU stays awake, exactly when the
  // run's shift is at least h minus the wake's cycle in the run.
  function void order_power_write(int p, int unsigned onu, longint h, ref onu_live_t live);
    gdb_ref_port state;
    longint      shift;
    state = port[p];
    state.awake_threshold[onu] = -1;
    if (!(live.power == POWER_DOZE || live.power == POWER_SLEEP) || live.awake) return;
    if (state.wake_chain[onu] < 0 || state.wake_write[onu] >= h) return;
    shift = h - state.wake_chain[onu];
    if (shift <= state.delta_low) begin
      live.awake = 1;
    end else if (shift <= state.delta_high) begin
      state.awake_threshold[onu] = int'(shift);
      awake_open_writes++;
      note($sformatf("port %0d ONU %0d power write in cycle %0d meets a wake of cycle %0d to %0d", p,
                     onu, h, state.wake_write[onu], state.wake_chain[onu] + state.delta_high));
    end
  endfunction

  // Last cycle in which the block can still write the wake that an open
  // power write of the ONU met, or -1 when the flag is known
  function longint awake_open_until(int p, int unsigned onu);
    if (port[p].awake_threshold[onu] < 0) return -1;
    return port[p].wake_chain[onu] + port[p].delta_high;
  endfunction

  // A host read of the awake flag after awake_open_until fixes the order.
  // The shift of the run is narrowed, which may fix other ONUs of the port
  // as well. Returns 0 when the flag read is one the order cannot give.
  function bit awake_read(int p, int unsigned onu, bit awake);
    gdb_ref_port state;
    int          threshold;
    state = port[p];
    threshold = state.awake_threshold[onu];
    if (threshold < 0) return awake == state.live[onu].awake;
    if (awake && threshold > state.delta_low) state.delta_low = threshold;
    if (!awake && threshold - 1 < state.delta_high) state.delta_high = threshold - 1;
    if (state.delta_low > state.delta_high) return 0;
    foreach (state.awake_threshold[o]) begin
      if (state.awake_threshold[o] < 0) continue;
      if (state.awake_threshold[o] <= state.delta_low) begin
        state.live[o].awake = 1;
        state.awake_threshold[o] = -1;
      end else if (state.awake_threshold[o] > state.delta_high) begin
        state.awake_threshold[o] = -1;
      end
    end
    return 1;
  endfunction

  // Returns the number of links
  function int unsigned apply_sweep(gdb_ref_event_t event_item);
    gdb_ref_port state;
    int unsigned period;
    int unsigned assured_period;
    int unsigned step_size;
    int unsigned links;
    links = 0;
    state = port[event_item.port];
    period = 1 << state.tables.cfg.poll_log2;
    assured_period = 1 << state.tables.cfg.assured_poll_log2;
    step_size = (period < assured_period) ? period : assured_period;
    for (int unsigned a = event_item.count % step_size; a < allocs; a += step_size) begin
      sla_entry_t sla;
      bit         due;
      sla = state.tables.sla[a];
      due = (a % period) == (event_item.count % period) ||
            (sla.assured_rate != 0 && (a % assured_period) == (event_item.count % assured_period));
      if (due && sla.enable && !state.linked[a]) begin
        state.link(a, 1);
        links++;
      end
    end
    return links;

  endfunction

  function void apply_usage(gdb_ref_event_t event_item);
    gdb_ref_port     state;
    burst_event_t    word;
    longint          granted;
    longint          used;
    longint          target;
    longint          estimate;
    longint unsigned leave;
    bit              full;
    int              shift;

    state = port[event_item.port];
    word  = burst_event_t'(event_item.data);
    if (word.alloc >= allocs) return;
    granted = word.value_a;
    used = word.value_b;
    if (granted == 0 || used > granted) return;

    // One event leaves the FIFO per cycle, the cycle after it was taken at the earliest
    leave = (longint'(event_item.cycle) > now) ? event_item.cycle + 1 : now + 1;
    if (leave <= state.usage_leave) leave = state.usage_leave + 1;
    state.usage_leave = leave;
    if (!state.copy_monitored[word.alloc]) return;

    full = (used == granted);
    target = full ? 32 * granted : 16 * used;
    shift = full ? 1 : 2;
    estimate = state.estimate[word.alloc];
    if (target > estimate) estimate = estimate + ((target - estimate) >> shift);
    else if (target < estimate && !full) estimate = estimate - ((estimate - target) >> shift);
    if (estimate != state.estimate[word.alloc] && state.estimate_from >= 0 &&
        longint'(event_item.cycle) >= state.estimate_from) begin
      // Copied out and back, because Verilator takes the element of an
      // associative array of queues as constant here
      longint history [$];
      if (state.estimate_before.exists(int'(word.alloc))) begin
        history = state.estimate_before[int'(word.alloc)];
      end
      history.push_back(state.estimate[word.alloc]);
      state.estimate_before[int'(word.alloc)] = history;
    end
    state.estimate[word.alloc] = estimate;

    // Written at the end of leave + 3, offered two cycles later. Events held by
    // a freeze are all written before it ends, so their offers compete at once.
    if (estimate / 16 > 0) begin
      if (!state.marked[word.alloc]) begin
        state.mark_ready[word.alloc] = (longint'(event_item.cycle) < now) ? now + 1 : leave + 5;
        state.mark_count++;
      end
      state.marked[word.alloc] = 1;
    end
  endfunction

  // One activation a cycle, ports in turn, lowest marked allocation first,
  // from ports outside their hold. The monitor takes the allocation in the
  // cycle before the offer and judges release there, so an offer can come
  // in the cutoff cycle, and the first after a deadline two cycles after it.
  // The solver's busy plays no part, so a port still frozen after its
  // deadline is offered too. The offer is taken in the first cycle in which
  // its port's report stream is ready and idle, and waits in the FIFO with
  // the held reports when its port is frozen.
  function void offer_activation(longint t);
    if (offer_port < 0) begin
      for (int k = 1; k <= num_ports && offer_port < 0; k++) begin
        int          p;
        gdb_ref_port state;
        p = (offer_last + k) % num_ports;
        state = port[p];
        if (held_before[p] || state.mark_count == 0) continue;
        foreach (state.marked[a]) begin
          if (state.marked[a] && longint'(state.mark_ready[a]) <= t) begin
            state.marked[a] = 0;
            state.mark_count--;
            offer_last  = p;
            offer_port  = p;
            offer_alloc = a;
            break;
          end
        end
      end
    end
    if (offer_port < 0 || (report_free_cycle == t && !report_free[offer_port])) return;

    begin
      gdb_ref_event_t event_item;
      event_item = empty_event(REF_ACTIVATION, offer_port, t);
      event_item.data = 64'(offer_alloc);
      hold(event_item);
    end
    offer_port = -1;
  endfunction

  function void activate(int p, int unsigned a);
    gdb_ref_port state;
    state = port[p];
    activations++;
    if (!state.linked[a] && state.tables.sla[a].enable && !state.copy_reporting[a]) begin
      state.link(a, 0);
      state.activations_linked++;
    end
  endfunction

  // Marks wait through the hold from the cutoff to the deadline, or to the
  // first cycle without sync, and are offered from two cycles after it
  function void end_hold(int p, longint t);
    in_hold[p] = 0;
    foreach (port[p].marked[a]) begin
      if (port[p].marked[a] && port[p].mark_ready[a] < t + 2) port[p].mark_ready[a] = t + 2;
    end
  endfunction

  // A result is matched when it is accepted and written once live-state
  // writes are accepted, so a solve in progress delays it
  function void match_ranging(gdb_ref_event_t event_item);
    gdb_ref_port  state;
    burst_event_t word;
    state = port[event_item.port];
    word  = burst_event_t'(event_item.data);
    if (!state.ranging_active || state.ranging_received || word.onu != state.ranging_onu) begin
      state.pulse_event(EVENT_BURST_ERROR);
      return;
    end
    state.ranging_received = 1;
    state.ranging_delay = word.value_b;
    if (!state.frozen) apply_ranging(event_item.port);
  endfunction

  static function logic [31:0] ranging_word(longint delay, int unsigned onu, int unsigned outcome);
    logic [31:0] word;
    word = '0;
    word[16:0] = (delay > 131071) ? 17'h1FFFF : 17'(delay);
    word[23:17] = 7'(onu);
    word[25:24] = 2'(outcome);
    return word;
  endfunction

  // EQD_LIMIT, the smaller of the active and shadow eqd_max while a commit runs
  function longint eqd_limit(int p);
    longint limit;
    limit = port[p].tables.cfg.eqd_max;
    if (port[p].pending != null && port[p].pending.cfg.eqd_max < limit) begin
      limit = port[p].pending.cfg.eqd_max;
    end
    return limit;
  endfunction

  // The model applies a result in its acceptance cycle, and the block writes
  // it in the cycle after, which still counts as in progress at a cutoff
  function void apply_ranging(int p);
    gdb_ref_port state;
    longint      limit;
    state = port[p];
    if (!state.ranging_active || !state.ranging_received) return;
    limit = eqd_limit(p);
    state.ranging_active = 0;
    state.ranging_received = 0;
    state.ranging_written = now + 1;
    if (state.ranging_delay <= limit) begin
      state.live[state.ranging_onu].eqd = EQD_W'(state.ranging_delay);
      state.live[state.ranging_onu].ranged = 1;
      state.ranging_result = ranging_word(state.ranging_delay, state.ranging_onu, 1);
      state.pulse_event(EVENT_RANGING_DONE);
      note($sformatf("port %0d ONU %0d ranged, eqd %0d", p, state.ranging_onu, state.ranging_delay
           ));
    end else begin
      state.ranging_result = ranging_word(state.ranging_delay, state.ranging_onu, 2);
      state.pulse_event(EVENT_RANGING_FAILED);
      note($sformatf("port %0d ONU %0d ranging out of range", p, state.ranging_onu));
    end
  endfunction

  // The hint belongs to the first cutoff after its acceptance cycle. The
  // check runs ahead of the strobes of its cycle, so cutoff_in_frame is still
  // that of the acceptance cycle. A hint of the next frame's cutoff, or one
  // checked from the swap pulse to the last SLA copy word, is stored without
  // the window check.
  function void check_hint(gdb_ref_event_t event_item);
    hint_t       word;
    gdb_ref_port state;
    bit          window_check;
    word = hint_t'(event_item.data);
    if (word.reserved_high != 0 || word.reserved_low != 0 || word.port >= num_ports ||
        word.alloc >= allocs) begin
      hint_errors = port[0].saturate(hint_errors);
      hint_errors_total++;
      global_irq = 1;
      return;
    end
    state = port[word.port];
    window_check = !state.cutoff_in_frame && !state.copying;
    if (window_check && !state.lc_bit[word.alloc]) begin
      state.pulse_event(EVENT_HINT_DROPPED);
      return;
    end
    if (state.cutoffs != event_item.count) return;
    state.hint_stored[word.alloc] = 1;
    state.hint_store[word.alloc]  = word.words;
  endfunction

  function void apply_live(gdb_ref_event_t event_item);
    gdb_ref_port state;
    onu_live_t   live;
    bit          power_write;
    state = port[event_item.port];
    live = state.live[event_item.onu];
    power_write = 0;
    if (event_item.kind == REF_LIVE_STATE) begin
      live = event_item.live;
      power_write = 1;
    end else if (event_item.word == 0) begin
      if (event_item.data[16:0] > eqd_limit(event_item.port)) begin
        warn($sformatf("port %0d ONU %0d eqd write above eqd_max", event_item.port, event_item.onu
             ));
        return;
      end
      live.eqd = EQD_W'(event_item.data[16:0]);
      live.ranged = event_item.data[24];
    end else begin
      live.power = event_item.data[1:0];
      live.mgmt_req = event_item.data[4];
      live.awake = (live.power == POWER_DOZE || live.power == POWER_SLEEP) && event_item.data[8];
      power_write = 1;
    end
    if (power_write) order_power_write(event_item.port, event_item.onu, event_item.cycle, live);
    state.live[event_item.onu] = live;
    if (power_write && build[event_item.port] != null && !build[event_item.port].resolved) begin
      build[event_item.port].power_written[event_item.onu] = 1;
    end
  endfunction

  // ===========================================================================
  // Burst events and the supervisor
  // ===========================================================================

  // Every word is routed by kind, and malformed words are counted here
  function void route_burst(gdb_ref_event_t event_item);
    gdb_ref_port  state;
    burst_event_t word;
    state = port[event_item.port];
    word  = burst_event_t'(event_item.data);

    // The ONU field of every known kind is checked first, whether the kind
    // uses it or not
    if (word.kind inside {EVENT_START, EVENT_END, EVENT_LOSS, EVENT_IDLE_ENERGY, EVENT_USAGE,
                          EVENT_RANGING} && word.onu >= onus) begin
      state.pulse_event(EVENT_BURST_ERROR);
      return;
    end
    case (word.kind)
      EVENT_USAGE: begin
        if (word.alloc >= allocs || word.value_a == 0 ||
            longint'(word.value_b) > longint'(word.value_a)) begin
          state.pulse_event(EVENT_BURST_ERROR);
          return;
        end
        event_item.kind = REF_USAGE;
        if (state.usage_hold_end >= 0) begin
          state.usage_held.push_back(event_item);
          state.usage_held_total++;
        end else begin
          apply(event_item);
        end
      end
      EVENT_RANGING: match_ranging(event_item);
      EVENT_START, EVENT_END, EVENT_LOSS, EVENT_IDLE_ENERGY: supervise(event_item.port, word);
      default: state.pulse_event(EVENT_BURST_ERROR);
    endcase
  endfunction

  function void supervise(int p, burst_event_t word);
    gdb_ref_port       state;
    gdb_ref_supervisor supervisor;
    longint            frame;
    state = port[p];
    supervisor = state.supervisor;

    // A disable stops the supervisor only when the timer leaves sync, two
    // cycles after the swap, so the events of the swap cycle and the next
    // one are still checked
    if (!state.in_sync || !supervisor.started) return;
    frame = supervisor.tagged_frame(word.rx_tag, state.count);
    if (frame < 0) begin
      state.pulse_event(EVENT_BURST_ERROR);
      return;
    end
    supervise_to(p, int'(frame));
    if (supervisor.list != null) supervisor.take(word, supervisor.tolerance);
    collect(p);
  endfunction

  // Closes the frames before the given one and loads its list
  function void supervise_to(int p, int unsigned frame);
    gdb_ref_supervisor supervisor;
    int                guard;
    supervisor = port[p].supervisor;
    if (!supervisor.started) return;
    guard = 0;
    while (supervisor.check_frame != frame && guard < 4) begin
      int unsigned next;
      supervisor.close();
      next = (supervisor.check_frame + 1) & COUNT_MASK;
      supervisor.load(next, governing_list(p, next), port[p].tables);
      guard++;
    end
    collect(p);
  endfunction

  function void collect(int p);
    gdb_ref_port       state;
    gdb_ref_supervisor supervisor;
    state = port[p];
    supervisor = state.supervisor;
    foreach (supervisor.lost_onus[i]) begin
      int unsigned onu;
      onu = supervisor.lost_onus[i];
      state.lost_count[onu] = state.saturate(state.lost_count[onu]);
      state.lost_total[onu]++;
      state.pulse_event(EVENT_LOST_BURST);
    end
    foreach (supervisor.late_onus[i]) begin
      int unsigned onu;
      onu = supervisor.late_onus[i];
      state.late_count[onu] = state.saturate(state.late_count[onu]);
      state.late_total[onu]++;
      state.pulse_event(EVENT_LATE_BURST);
    end
    foreach (supervisor.rogue_onus[i]) begin
      int onu;
      onu = supervisor.rogue_onus[i];
      if (onu >= 0) begin
        state.rogue_count[onu] = state.saturate(state.rogue_count[onu]);
        state.rogue_total[onu]++;
      end
      state.pulse_event(EVENT_ROGUE);
    end
    repeat (supervisor.errors) state.pulse_event(EVENT_BURST_ERROR);
    supervisor.lost_onus.delete();
    supervisor.late_onus.delete();
    supervisor.rogue_onus.delete();
    supervisor.errors = 0;
  endfunction

  // The list published for a frame, or the one the next cutoff will infer
  function gdb_ref_list governing_list(int p, int unsigned frame);
    gdb_ref_build item;
    if (port[p].acquired && frame == port[p].acquired_frame) return null;
    if (port[p].governing.exists(frame)) return port[p].governing[frame];
    item = build[p];
    if (item != null && !item.resolved && item.deadline_seen && item.frame_count == frame) begin
      if (item.has_solve && item.complete_list.grants.size() == 0) return item.complete_list;
      if (good_valid[p]) return item.fallback_list;
    end
    return null;
  endfunction

  function void govern(int p, gdb_ref_list list);
    int unsigned old[$];
    port[p].governing[list.frame_count] = list;
    foreach (port[p].governing[frame]) begin
      if (((list.frame_count - frame) & COUNT_MASK) > 4 &&
          ((list.frame_count - frame) & COUNT_MASK) < (COUNT_MASK / 2)) begin
        old.push_back(frame);
      end
    end
    foreach (old[i]) port[p].governing.delete(old[i]);
  endfunction

  // ===========================================================================
  // Frame start
  // ===========================================================================

  function void on_frame_start(int p, longint t);
    gdb_ref_event_t event_item;
    gdb_ref_port    state;
    state = port[p];

    // A frame without a cutoff leaves its hints unused
    if (!state.cutoff_in_frame) begin
      foreach (state.hint_stored[a]) state.hint_stored[a] = 0;
    end
    state.cutoff_in_frame = 0;

    // The sweep of a swap frame waits for the port's SLA copy, so it links
    // under the ONUs of the new bank
    if (state.pending != null && t >= longint'(state.pending_cycle + commit_walk_cycles)) swap(p);
    event_item = empty_event(REF_SWEEP, p, t);
    event_item.count = state.count;
    hold(event_item);

    // The first frame with a governing list starts the supervisor
    if (!state.supervisor.started) begin
      gdb_ref_list governing;
      governing = governing_list(p, state.count);
      if (governing != null) begin
        state.supervisor.started = 1;
        state.supervisor.load(state.count, governing, state.tables);
      end
    end

    // Ranging time-out, decided after the results of this cycle
    if (state.ranging_active && !state.ranging_received) begin
      state.ranging_frames++;
      if (state.ranging_frames >= state.ranging_limit + 1) state.ranging_timeout_due = 1;
    end
  endfunction

  // ===========================================================================
  // Cutoff: walk, solve and placement
  // ===========================================================================

  function longint free_capacity(gdb_ref_tables tables, int unsigned frame_count, bit serial_open,
                                 bit ranging_open, output int unsigned window_count,
                                 output int unsigned split_points);
    longint reserved_words;
    longint discovery_words;
    longint largest_overhead;
    longint run_end;
    bit     in_run;

    reserved_words = 0;
    window_count = 0;
    split_points = 0;
    in_run = 0;
    run_end = -1;
    foreach (tables.window[w]) begin
      window_entry_t window;
      window = tables.window[w];
      if (!window.enable) continue;
      window_count++;
      if (!gdb_ref_place::reserved_in(window, frame_count)) continue;
      reserved_words += window.size;
      if (!in_run || longint'(window.start) != run_end) split_points++;
      in_run  = 1;
      run_end = longint'(window.start) + longint'(window.size);
    end

    discovery_words = 0;
    if (serial_open) begin
      discovery_words += tables.cfg.serial_size;
      split_points++;
    end
    if (ranging_open) begin
      discovery_words += tables.cfg.ranging_size;
      split_points++;
    end

    largest_overhead = 0;
    foreach (tables.profile[k]) begin
      if (profile_overhead(tables.profile[k]) > largest_overhead) begin
        largest_overhead = profile_overhead(tables.profile[k]);
      end
    end
    return longint'(frame_words) - reserved_words - discovery_words -
           longint'(split_points) * (largest_overhead + longint'(tables.cfg.mgmt_words) +
                                     longint'(tables.cfg.min_grant) - 1);
  endfunction

  function void credit_lookup(int p, int unsigned alloc, int unsigned frame_count,
                              output longint assured, output longint peak);
    gdb_ref_port state;
    sla_entry_t  sla;
    longint      elapsed;
    state = port[p];
    sla   = state.tables.sla[alloc];
    if (state.credit_used[alloc]) begin
      elapsed = (frame_count - state.credit_stamp[alloc]) & COUNT_MASK;
      assured = state.assured_tokens[alloc] + longint'(sla.assured_rate) * elapsed;
      peak = state.peak_tokens[alloc] + longint'(sla.peak_rate) * elapsed;
      if (assured > sla.assured_depth) assured = sla.assured_depth;
      if (peak > sla.peak_depth) peak = sla.peak_depth;
    end else begin
      assured = sla.assured_depth;
      peak = sla.peak_depth;
    end
    if (sla.enable) begin
      state.credit_used[alloc] = 1;
      state.credit_stamp[alloc] = frame_count;
      state.assured_tokens[alloc] = assured;
      state.peak_tokens[alloc] = peak;
    end else begin
      state.credit_used[alloc] = 0;
    end
  endfunction

  // The solver judges the ONU entry once for the ONU's group of entries
  bit ecc_onu_bad;

  // Readers of the walk entry that can meet a stored error (specification,
  // section 18.6). A bad SLA entry is walked as disabled and writes no credit
  // entry, a bad ONU entry in the solver's copy leaves the ONU ineligible, a
  // bad occupancy or estimate word gives no demand, and a bad credit word is
  // read as unused.
  function void ecc_walk_entry(int p, int unsigned frame_count, longint t, bit first_of_onu,
                               ref gdb_ref_walk_t walk_item);
    if (first_of_onu) ecc_onu_bad = ecc.solver_onu_bad(p, walk_item.onu, t);
    if (ecc_onu_bad) walk_item.eligible = 0;
    if (walk_item.sla.reporting) begin
      if (ecc.occupancy_bad(p, walk_item.alloc, t)) walk_item.demand = 0;
    end else if (walk_item.sla.enable) begin
      if (ecc.estimate_bad(p, walk_item.alloc, t)) walk_item.demand = 0;
    end
    if (ecc.sla_lookup_bad(p, walk_item.alloc, t)) begin
      walk_item.sla.enable = 0;
      walk_item.assured_tokens = 0;
      walk_item.peak_tokens = 0;
      return;
    end
    if (ecc.credit_bad(p, walk_item.alloc, t, 1)) port[p].credit_used[walk_item.alloc] = 0;
    credit_lookup(p, walk_item.alloc, frame_count, walk_item.assured_tokens, walk_item.peak_tokens);
  endfunction

  function bit kept_bad(int p, int unsigned alloc);
    if (ecc.latent_errors() == 0) return 0;
    return ecc.kept_bad(p, alloc, now);
  endfunction

  function void rebuild_lists(int p);
    int unsigned followed[$];
    port[p].rebuild_lists();
    foreach (port[p].alloc_ring[o]) begin
      for (int i = 0; i + 1 < port[p].alloc_ring[o].size(); i++) begin
        followed.push_back(port[p].alloc_ring[o][i]);
      end
    end
    ecc.links_written(p, followed);
    rebuilds++;
    note($sformatf("port %0d lists rebuilt", p));
  endfunction

  // The placer reads the ONU entry of every ONU with a record or an enabled
  // window, and of the ranging ONU, in its own ONU copy
  function void placer_onu_reads(int p, longint t, gdb_ref_build item);
    bit read[];
    read = new[onus];
    item.place.bad_onu = new[onus];
    foreach (item.solver.records[i]) read[item.solver.records[i].onu] = 1;
    foreach (item.tables.window[w]) begin
      if (item.tables.window[w].enable) read[item.tables.window[w].onu] = 1;
    end
    if (item.ranging_taken) read[item.ranging_onu] = 1;
    foreach (read[o]) if (read[o]) item.place.bad_onu[o] = ecc.placer_onu_bad(p, o, t);
  endfunction

  function void on_cutoff(int p, longint t);
    gdb_ref_port   state;
    gdb_ref_build  item;
    gdb_ref_tables tables;
    int unsigned   count;
    int unsigned   frame_count;
    int unsigned   window_count;
    int unsigned   split_points;
    int unsigned   discovery_windows;
    int unsigned   assured_allocs;
    longint        extra;
    longint        copy_wait_end;
    bit            discovery;

    state = port[p];
    if (build[p] != null && !build[p].resolved) infer_publication(p);
    supervise_to(p, state.count);

    // The walk waits for the words and the sweep before the cutoff, which
    // find the ingress part of a copy that holds them done
    copy_wait_end = -1;
    if (!state.frozen && state.copying && state.held.size() != 0 &&
        longint'(state.held[0].cycle) < t) begin
      copy_wait_end = copy_end(p);
    end
    flush(p, t);
    apply_wakes(t + REPORT_WRITE_LATENCY, p);
    foreach (state.awake_threshold[o]) begin
      if (state.awake_threshold[o] >= 0) begin
        awake_unresolved++;
        warn($sformatf("port %0d ONU %0d awake unknown at the cutoff in cycle %0d", p, o, t));
      end
    end
    tables = state.tables;
    count = state.count;
    frame_count = (count + 1) & COUNT_MASK;
    state.cutoff_in_frame = 1;
    state.cutoffs++;

    item = new();
    item.port = p;
    item.frame_count = frame_count;
    item.cutoff_cycle = t;
    item.has_solve = 1;
    item.tables = tables;

    // Hints
    foreach (state.hint_latched[a]) begin
      state.hint_latched[a] = state.hint_stored[a] ? state.hint_store[a] : 0;
      state.hint_stored[a]  = 0;
    end

    // Discovery
    discovery = (tables.cfg.discovery_period != 0) && (state.discovery_count == 0);
    if (tables.cfg.discovery_period == 0) state.discovery_count = 0;
    else if (state.discovery_count + 1 < tables.cfg.discovery_period) state.discovery_count++;
    else state.discovery_count = 0;
    item.serial_open   = discovery;
    item.ranging_taken = discovery && state.ranging_queue.size() > 0 && !state.ranging_active &&
        state.ranging_written < t;
    item.ranging_onu   = item.ranging_taken ? state.ranging_queue[0] : 0;

    // Walk with entitlements
    state.save_walk_state();
    item.solver = new();
    item.solver.cfg = tables.cfg;
    item.solver.frame_tag = frame_count & TAG_MASK;
    item.walk_onus = state.onu_ring;
    foreach (state.onu_ring[i]) begin
      int unsigned onu;
      onu = state.onu_ring[i];
      if (item.rebuild) break;
      for (int j = 0; j < state.alloc_ring[onu].size(); j++) begin
        gdb_ref_walk_t walk_item;
        int unsigned   alloc;
        alloc = state.alloc_ring[onu][j];
        walk_item.alloc = alloc;
        walk_item.onu = onu;
        walk_item.poll = state.poll_mark[alloc];
        walk_item.stale = ((count - state.stamp[alloc]) & COUNT_MASK) > tables.cfg.stale_frames;
        walk_item.sla = tables.sla[alloc];
        if (walk_item.sla.reporting) walk_item.demand = walk_item.stale ? 0 : state.demand[alloc];
        else walk_item.demand = state.estimate[alloc] / 16;
        walk_item.eligible = state.eligible(onu, frame_count);
        if (ecc.latent_errors() == 0) begin
          credit_lookup(p, alloc, frame_count, walk_item.assured_tokens, walk_item.peak_tokens);
        end else begin
          ecc_walk_entry(p, frame_count, t, j == 0, walk_item);
        end
        walk_item.mgmt_req = state.live[onu].mgmt_req;
        walk_item.charge = tables.overhead(onu) +
            (walk_item.mgmt_req ? longint'(tables.cfg.mgmt_words) : 0);

        // A bad link of an entry that is not its ONU's last ends the walk
        // there (specification, section 18.4)
        if (ecc.latent_errors() != 0 && j + 1 < state.alloc_ring[onu].size()) begin
          if (ecc.link_bad(p, alloc, t)) item.rebuild = 1;
        end
        item.solver.walk.push_back(walk_item);
        if (item.rebuild) break;
      end
    end

    // Capacity and slots
    item.solver.free_capacity = free_capacity(tables, frame_count, item.serial_open,
                                              item.ranging_taken, window_count, split_points);
    discovery_windows = int'(item.serial_open) + int'(item.ranging_taken);
    assured_allocs = 0;
    foreach (tables.sla[a]) begin
      if (tables.sla[a].enable && tables.sla[a].assured_rate != 0) assured_allocs++;
    end
    extra = longint'(GRANTS_PER_LIST) - window_count - split_points - discovery_windows -
            assured_allocs - tables.cfg.poll_slots;
    item.solver.extra_slots = (extra > 0) ? int'(extra) : 0;

    // A bad phase entry reads as F0 = 0 and WS = GRANTS_PER_LIST, so F keeps
    // only the discovery terms and X is 0 (specification, section 18.6)
    if (ecc.latent_errors() != 0) begin
      int unsigned phase;
      int unsigned phase_windows;
      int unsigned phase_splits;
      phase = frame_count & ((1 << phase_log2(tables)) - 1);
      if (ecc.phase_bad(p, phase, t)) begin
        longint reserved_part;
        reserved_part = free_capacity(tables, frame_count, 0, 0, phase_windows, phase_splits);
        item.solver.free_capacity -= reserved_part;
        item.solver.extra_slots = 0;
      end
    end
    item.solver.run();

    // Decisions take effect whatever happens to the solve
    foreach (item.solver.entry[i]) begin
      gdb_ref_work_t work;
      work = item.solver.entry[i];
      if (work.unlink) begin
        state.unlink(work.alloc);
        state.demand[work.alloc] = 0;
      end
      if (work.clear) begin
        state.demand[work.alloc]   = 0;
        state.inflight[work.alloc] = 0;
      end
      if (work.stale) state.demand[work.alloc] = 0;
    end
    if (item.rebuild) rebuild_lists(p);

    // Placement
    item.place = new(frame_words);
    item.place.tables = tables;
    item.place.live = new[onus];
    item.place.eligible = new[onus];
    item.place.hint_words = new[allocs];
    foreach (state.live[o]) begin
      item.place.live[o] = state.live[o];
      item.place.eligible[o] = state.eligible(o, frame_count);
    end
    foreach (state.hint_latched[a]) item.place.hint_words[a] = state.hint_latched[a];
    if (ecc.latent_errors() != 0) begin
      item.place.bad_window = new[WINDOWS_PER_PORT];
      foreach (item.place.bad_window[w]) item.place.bad_window[w] = ecc.placer_window_bad(p, w, t);
      placer_onu_reads(p, t, item);
    end
    item.place.frame_count = frame_count;
    item.place.serial_open = item.serial_open;
    item.place.ranging_open = item.ranging_taken;
    item.place.ranging_onu = item.ranging_onu;
    item.place.records = item.solver.records;
    item.place.run();
    if (ecc.latent_errors() != 0) ecc.list_written(p, list_free[p], item.place.entries.size());
    if (item.place.truncated)
      warn($sformatf("port %0d frame %0d placement truncated", p, frame_count));
    if (item.place.overflow) warn($sformatf("port %0d frame %0d list overflow", p, frame_count));

    item.view = complete_view(item);
    item.complete_list = new();
    item.complete_list.port = p;
    item.complete_list.frame_count = frame_count;
    item.complete_list.fallback = 0;
    item.complete_list.view = item.view;
    item.complete_list.settings = tables;
    foreach (item.place.entries[i]) begin
      if (!item.place.entries[i].placeholder) begin
        item.complete_list.grants.push_back(item.place.entries[i].grant);
      end
    end

    // The solver serves the queued ports one after another, and busy falls
    // once the write-back and the rotation are done
    begin
      longint      start;
      int unsigned work_entries;
      bit          at_level;
      start = t + SCAN_CYCLES;
      if (solver_free + 1 > start) start = solver_free + 1;
      if (copy_wait_end + 1 > start) start = copy_wait_end + 1;
      work_entries = 0;
      foreach (item.solver.entry[i]) if (item.solver.entry[i].work) work_entries++;
      at_level = item.solver.tier_stage[TIER_NON_ASSURED] == gdb_ref_solve::STAGE_LEVEL ||
          item.solver.tier_stage[TIER_BEST_EFFORT] == gdb_ref_solve::STAGE_LEVEL;
      item.earliest_start = t + SCAN_CYCLES;
      if (copy_wait_end + 1 > item.earliest_start) item.earliest_start = copy_wait_end + 1;
      item.walk_start = start;
      item.gather_end = start + WALK_LEAD;
      if (item.solver.walk.size() != 0) begin
        item.gather_end += item.solver.walk.size() + DECISION_LATENCY;
      end
      item.writeback_end = item.gather_end + (at_level ? LEVEL_CYCLES : 0) + 3 * work_entries +
          ROTATION_CYCLES;
      item.solve_cycles = item.writeback_end - start;
      item.writeback_end += held_cycles(start, item.writeback_end);
      solver_free = item.writeback_end - 1;
    end

    build[p] = item;
    state.frozen = 1;
    state.usage_hold_sure_end = sure_hold_end(item.solver, t);
    state.usage_hold_end = state.usage_hold_sure_end + 1;
    state.estimate_from = t;
    state.estimate_open_until = -1;
    state.estimate_before.delete();
    if (trace_solves) $display("gdb_ref_model: %s", solve_summary(item));
  endfunction

  function string solve_summary(gdb_ref_build item);
    gdb_ref_solve solver;
    string        text;
    solver = item.solver;
    text = $sformatf(
        {
          "port %0d frame %0d: walk %0d, F %0d, X %0d, G %0d, C %0d, P %0d, K %0d,",
          " Dn %0d/%0d, Db %0d/%0d, stages %0d %0d %0d, Q %0d, b* %0d, L %0d, R0 %0d,",
          " records %0d, entries %0d"
        },
        item.port,
        item.frame_count,
        solver.walk.size(),
        solver.free_capacity,
        solver.extra_slots,
        solver.guaranteed,
        solver.onu_charges,
        solver.pool,
        solver.catch_up,
        solver.demand_na,
        solver.weight_na,
        solver.demand_be,
        solver.weight_be,
        solver.catch_up_whole,
        solver.tier_stage[TIER_NON_ASSURED],
        solver.tier_stage[TIER_BEST_EFFORT],
        solver.level_pool,
        solver.level_bucket,
        solver.level,
        solver.leftover,
        solver.records.size(),
        item.place.entries.size()
    );
    if (verbose) begin
      foreach (solver.entry[i]) begin
        gdb_ref_work_t work;
        work = solver.entry[i];
        text = {
          text,
          $sformatf(
              {
                "\n  alloc %0d onu %0d d %0d a %0d c %0d x %0d w %0d pg %0d",
                " s %0d f %0d gf %0d%s%s"
              },
              work.alloc,
              work.onu,
              work.d,
              work.a,
              work.c,
              work.x,
              work.w,
              work.pg,
              work.s,
              work.f,
              work.gf,
              work.work ? "" : " (no entry)",
              work.left_out ? " left out" : ""
          )
        };
      end
    end
    return text;
  endfunction

  function gdb_ref_view complete_view(gdb_ref_build item);
    gdb_ref_view view;
    view = new(allocs, onus);
    view.port = item.port;
    view.frame_count = item.frame_count;
    view.tables = item.tables;
    view.eqd_max = item.tables.cfg.eqd_max;
    foreach (view.live[o]) begin
      view.live[o] = item.place.live[o];
      view.onu_eligible[o] = item.place.eligible[o];
    end
    foreach (item.tables.window[w]) begin
      window_entry_t window;
      longint        room;
      window = item.tables.window[w];
      if (!window.enable || window.kind != WINDOW_LC) continue;
      room = longint'(window.size) - item.tables.overhead(window.onu);
      if (room < 0) room = 0;
      if (item.place.hint_words[window.alloc] < room) room = item.place.hint_words[window.alloc];
      view.lc_words[window.alloc] = int'(room);
    end
    foreach (item.solver.walk[i]) begin
      gdb_ref_walk_t walk_item;
      walk_item = item.solver.walk[i];
      if (item.solver.entry[i].skip) continue;

      // Backlogged: enabled, ONU eligible, demand and refilled tokens at the rate
      if (walk_item.sla.assured_rate != 0 && walk_item.sla.enable && walk_item.eligible &&
          item.solver.entry[i].d >= walk_item.sla.assured_rate &&
          walk_item.assured_tokens >= walk_item.sla.assured_rate) begin
        view.backlogged[walk_item.alloc]  = 1;
        view.assured_due[walk_item.alloc] = walk_item.sla.assured_rate;
      end
    end
    view.serial_open = item.serial_open;
    view.ranging_onu = item.ranging_taken ? int'(item.ranging_onu) : -1;
    return view;
  endfunction

  // ===========================================================================
  // Deadline and publication
  // ===========================================================================

  function void on_deadline(int p, longint t);
    gdb_ref_build item;
    int unsigned  frame_count;
    frame_count = (port[p].count + 1) & COUNT_MASK;
    item = build[p];
    if (item == null || item.resolved || item.deadline_seen ||
        item.frame_count != frame_count) begin
      // No build of this frame, so the deadline can only publish a fallback
      if (item != null && !item.resolved) infer_publication(p);
      item = new();
      item.port = p;
      item.frame_count = frame_count;
      item.has_solve = 0;
      build[p] = item;
    end
    item.deadline_seen = 1;

    // A late solve publishes the fallback. Otherwise the stream tells, unless
    // the complete list has nothing to stream.
    item.fallback_list = fallback_list(p, frame_count);
    if (solve_late(item, t)) resolve(p, 1);
    else if (auto_publish || !item.has_solve || item.complete_list.grants.size() == 0) begin
      resolve(p, !item.has_solve);
    end
  endfunction

  // Every solve completes its list long before its deadline unless the
  // testbench holds its records, and a solve whose records are held in the
  // deadline cycle cannot complete by then. This takes the records of every
  // solve not yet written back as held, which fails only for a solve that
  // sent its last record before the hold began.
  function bit solve_late(gdb_ref_build item, longint t);
    if (!item.has_solve || item.written_back || item.abandoned) return 0;
    return hold_start <= t && t < hold_end;
  endfunction

  function gdb_ref_list fallback_list(int p, int unsigned frame_count);
    gdb_ref_list list;
    gdb_ref_view view;
    gdb_ref_port state;
    state = port[p];
    list = new();
    list.port = p;
    list.frame_count = frame_count;
    list.fallback = 1;
    list.settings = state.tables;
    view = new(allocs, onus);
    view.port = p;
    view.frame_count = frame_count;
    view.tables = good_valid[p] ? good_tables[p] : state.tables;
    view.eqd_max = state.tables.cfg.eqd_max;
    view.ranging_onu = -1;
    foreach (view.live[o]) begin
      view.live[o] = state.live[o];
      view.onu_eligible[o] = state.eligible(o, frame_count);
    end
    list.view = view;
    if (!good_valid[p]) return list;

    for (int i = 0; i < good_entries[p].size(); i++) begin
      list_entry_t entry;
      grant_t      grant;
      entry = good_entries[p][i];
      grant = entry.grant;
      if (grant.kind != GRANT_WINDOW) continue;
      if (view.tables.window[entry.window].kind == WINDOW_LC) begin
        view.lc_words[grant.alloc] = grant.size;
      end
      if ((frame_count & ((1 << entry.period_log2) - 1)) != entry.phase) continue;
      if (!view.onu_eligible[grant.onu] || grant.size == 0) continue;
      grant.start = START_W'(longint'(entry.rx_position) + longint'(view.eqd_max) -
                             longint'(state.live[grant.onu].eqd));
      grant.frame_tag = TAG_W'(frame_count);
      grant.fallback = 1;
      list.grants.push_back(grant);
    end
    return list;
  endfunction

  // The first grant word of a published list shows whether it is a fallback.
  // A publication already decided at the deadline only has to agree.
  function void list_started(int p, bit fallback, longint unsigned cycle);
    if (build[p] != null && build[p].resolved && build[p].deadline_seen) begin
      if (build[p].published_fallback != fallback) begin
        warn($sformatf("port %0d %s list started where the model published a %s list", p,
                       fallback ? "fallback" : "complete",
                       build[p].published_fallback ? "fallback" : "complete"));
      end
      return;
    end
    if (build[p] == null || build[p].resolved || !build[p].deadline_seen) begin
      warn($sformatf("port %0d list started with no publication pending", p));
      return;
    end
    if (!fallback && !build[p].has_solve) begin
      warn($sformatf("port %0d complete list started without a solve", p));
      return;
    end
    resolve(p, fallback);
  endfunction

  // Called at the next cutoff when the environment did not say
  function void infer_publication(int p);
    gdb_ref_build item;
    item = build[p];
    if (!item.deadline_seen) begin
      if (item.written_back) begin
        note($sformatf("port %0d solve of frame %0d had no deadline", p, item.frame_count));
      end else begin
        warn($sformatf("port %0d solve of frame %0d had no deadline, dropped", p, item.frame_count
             ));
      end
      item.resolved = 1;
      if (!item.written_back && !item.abandoned) drop_solve(p);
      return;
    end
    if (item.has_solve && item.complete_list.grants.size() != 0) begin
      warn($sformatf(
           "port %0d frame %0d list never started, taken as a fallback", p, item.frame_count));
      resolve(p, 1);
    end else begin
      resolve(p, !item.has_solve);
    end
  endfunction

  // Cycles of the record hold that fall in a solve running from start
  function longint held_cycles(longint start, longint finish);
    longint first;
    first = (hold_start > start) ? hold_start : start;
    return (hold_end > first && finish > hold_start) ? hold_end - first : 0;
  endfunction

  // The testbench held the solver's grant records from cycle on, so every
  // solve running then or queued ends its write-back that much later
  function void records_held(longint unsigned cycle, longint unsigned cycles);
    hold_start = longint'(cycle);
    hold_end   = longint'(cycle + cycles);
    foreach (build[p]) begin
      gdb_ref_build item;
      item = build[p];
      if (item == null || !item.has_solve || item.written_back || item.abandoned) continue;
      if (item.walk_start >= hold_start) item.walk_start += hold_end - hold_start;
      item.writeback_end += held_cycles(longint'(item.cutoff_cycle), item.writeback_end);
    end
    if (solver_free >= hold_start) solver_free += hold_end - hold_start;
  endfunction

  // At the estimated end of the write-back the solve is taken as complete,
  // unless its deadline has passed and the stream has not yet told
  function void end_writeback(int p);
    gdb_ref_build item;
    item = build[p];
    if (!auto_publish && item.deadline_seen && !item.resolved) return;
    finish_solve(p);
  endfunction

  // An abandoned solve writes nothing back and reports no rotation. The
  // decisions of its walk stand, since the ingress applied them as they came,
  // but a solve dropped while still queued never walked.
  function void drop_solve(int p);
    gdb_ref_build item;
    longint       free_from;
    item = build[p];
    item.abandoned = 1;
    port[p].usage_hold_sure_end = -1;
    if (now < item.walk_start) free_from = item.walk_start - 1;
    else if (now < item.gather_end) free_from = item.gather_end;
    else free_from = now;
    start_queued(free_from);
    if (now < item.walk_start) begin
      port[p].restore_walk_state();
      release_usage(p);
      note($sformatf("port %0d frame %0d solve dropped before its walk", p, item.frame_count));
    end
    release_freeze(p);
  endfunction

  // The solves queued behind a dropped one start in turn from the cycle after
  // it frees the solver, each at its own earliest start, so one that would
  // have waited for the dropped write-back walks before its own deadline
  function void start_queued(longint free_from);
    gdb_ref_build queued[$];
    longint       start;
    foreach (build[q]) begin
      gdb_ref_build item;
      int           index;
      item = build[q];
      if (item == null || !item.has_solve || item.written_back || item.abandoned ||
          item.walk_start <= free_from) begin
        continue;
      end
      index = queued.size();
      while (index > 0 && queued[index-1].walk_start > item.walk_start) index--;
      queued.insert(index, item);
    end
    start = free_from + 1;
    solver_free = free_from;
    foreach (queued[i]) begin
      gdb_ref_build item;
      longint       gather_cycles;
      item = queued[i];
      if (item.earliest_start > start) start = item.earliest_start;
      gather_cycles = item.gather_end - item.walk_start;
      item.walk_start = start;
      item.gather_end = start + gather_cycles;
      item.writeback_end = start + item.solve_cycles;
      item.writeback_end += held_cycles(start, item.writeback_end);
      if (port[item.port].usage_hold_end >= 0 && build[item.port] == item) begin
        port[item.port].usage_hold_end = item.gather_end;
      end
      start = item.writeback_end;
      solver_free = item.writeback_end - 1;
    end
  endfunction

  function void finish_solve(int p);
    gdb_ref_build item;
    item = build[p];
    item.written_back = 1;
    writeback(p, item);
    note($sformatf("port %0d frame %0d write-back ends in cycle %0d", p, item.frame_count, now));
    release_freeze(p);
  endfunction

  function void resolve(int p, bit fallback);
    gdb_ref_build item;
    gdb_ref_port  state;
    item = build[p];
    state = port[p];
    item.resolved = 1;
    item.published_fallback = fallback;
    if (!fallback) begin
      if (!item.written_back) finish_solve(p);

      // Ranging starts with the publication. Its time-out is the active
      // bank's value now, and a later swap does not change it.
      if (item.ranging_taken && state.ranging_queue.size() > 0) begin
        state.ranging_onu = state.ranging_queue.pop_front();
        state.ranging_active = 1;
        state.ranging_frames = 0;
        state.ranging_limit = state.tables.cfg.ranging_timeout;
        if (state.ranging_limit == 0) state.ranging_limit = 1;
        state.ranging_received = 0;
      end
      state.fill_charged_onus += item.solver.onu_fill_charged.size();
      if (ecc.latent_errors() != 0) ecc_stream(p, item);
      list_free[p] = !list_free[p];
      good_entries[p] = item.place.entries;
      good_valid[p]   = 1;
      good_tables[p]  = item.tables;
      govern(p, item.complete_list);
      if (item.place.truncated || item.place.overflow) state.pulse_event(EVENT_PLACER_FAULT);
      if (item.complete_list.grants.size() != 0) ready.push_back(item.complete_list);
    end else begin
      if (item.written_back) begin
        warn($sformatf("port %0d frame %0d fallback after the write-back ended", p, item.frame_count
             ));
      end else if (item.has_solve && !item.abandoned) begin
        drop_solve(p);
      end
      if (good_valid[p]) govern(p, item.fallback_list);
      state.pulse_event(EVENT_FALLBACK);
      if (item.fallback_list.grants.size() != 0) ready.push_back(item.fallback_list);
      note($sformatf("port %0d frame %0d fallback", p, item.frame_count));
    end
  endfunction

  // The stream leaves out an uncorrectable entry and every entry after it up
  // to the next readable one that opens a burst, and ends the burst of a
  // streamed entry just before it (specification, sections 11.2 and 18.6)
  function void ecc_stream(int p, gdb_ref_build item);
    bit dropping;
    bit previous_streamed;
    dropping = 0;
    previous_streamed = 0;
    item.complete_list.grants.delete();
    foreach (item.place.entries[i]) begin
      list_entry_t entry;
      entry = item.place.entries[i];
      if (ecc.list_entry_bad(p, list_free[p], i, now)) begin
        if (previous_streamed) begin
          item.complete_list.grants[item.complete_list.grants.size()-1].last_of_burst = 1;
        end
        dropping = 1;
        previous_streamed = 0;
        continue;
      end
      if (dropping && !entry.grant.first_of_burst) begin
        previous_streamed = 0;
        continue;
      end
      dropping = 0;
      previous_streamed = !entry.placeholder;
      if (!entry.placeholder) item.complete_list.grants.push_back(entry.grant);
    end
  endfunction

  function void writeback(int p, gdb_ref_build item);
    gdb_ref_port state;
    writeback_t  words [$];
    debit_t      debits[$];
    state = port[p];
    item.solver.writeback(words, debits);

    foreach (words[i]) begin
      int unsigned alloc;
      alloc = words[i].alloc;

      // A bad demand word reads as 0 with its stamp, and both are written
      // as 0. The flight word is not read.
      if (ecc.latent_errors() != 0) begin
        if (ecc.writeback_demand_bad(p, alloc, now)) begin
          state.demand[alloc] = 0;
          state.stamp[alloc]  = 0;
        end
        ecc.occupancy_written(p, alloc);
      end
      state.demand[alloc] = (state.demand[alloc] > words[i].words) ?
                            state.demand[alloc] - words[i].words : 0;
      state.inflight[alloc] = words[i].words;
      state.inflight_tag[alloc] = words[i].tag;
      if (words[i].poll_done) state.poll_mark[alloc] = 0;
    end
    foreach (debits[i]) begin
      int unsigned alloc;
      alloc = debits[i].alloc;
      if (!state.credit_used[alloc]) continue;
      state.assured_tokens[alloc] = (state.assured_tokens[alloc] > debits[i].assured_words) ?
                                    state.assured_tokens[alloc] - debits[i].assured_words : 0;
      state.peak_tokens[alloc] = (state.peak_tokens[alloc] > debits[i].peak_words) ?
                                 state.peak_tokens[alloc] - debits[i].peak_words : 0;
    end

    // Rotation. After a rebuild, or with a bad kept entry, the rotation is
    // taken and not applied (specification, section 18.4).
    if (item.rebuild) begin
    end else if (item.solver.left_out && kept_bad(p, item.solver.left_out_alloc)) begin
      rebuild_lists(p);
    end else if (item.solver.left_out && state.linked[item.solver.left_out_alloc] &&
        state.linked_onu[item.solver.left_out_alloc] == int'(item.solver.left_out_onu)) begin
      state.rotate_to(item.solver.left_out_onu, item.solver.left_out_alloc);
    end else begin
      state.advance_head(item.walk_onus);
    end

    // A wake window ends the awake state
    foreach (state.live[o]) begin
      if (state.wake_window(o, item.frame_count) && !item.power_written.exists(o)) begin
        state.live[o].awake = 0;
        state.awake_threshold[o] = -1;
      end
    end

  endfunction

  // ===========================================================================
  // Expected lists and queries
  // ===========================================================================

  function int lists_pending(int p);
    int total;
    total = 0;
    foreach (ready[i]) if (ready[i].port == p) total++;
    return total;
  endfunction

  function bit next_list(int p, output gdb_ref_list list);
    foreach (ready[i]) begin
      if (ready[i].port == p) begin
        list = ready[i];
        ready.delete(i);
        return 1;
      end
    end
    list = null;
    return 0;
  endfunction

  function int unsigned superframe(int p);
    return port[p].count;
  endfunction

  function bit eligible(int p, int onu, int unsigned frame_count);
    return port[p].eligible(onu, frame_count);
  endfunction

  function longint demand(int p, int alloc);
    return port[p].demand[alloc];
  endfunction

  // ===========================================================================
  // Expected counters and interrupts
  // ===========================================================================

  // EVENT_COUNT[e] as a host read now would return it, the read clearing it
  function int unsigned read_event_count(int p, int e);
    int unsigned count;
    count = port[p].event_count[e];
    port[p].event_count[e] = 0;
    return count;
  endfunction

  function int unsigned expected_event_count(int p, int e);
    return port[p].event_count[e];
  endfunction

  function longint unsigned expected_event_total(int p, int e);
    return port[p].event_total[e];
  endfunction

  function logic [15:0] expected_irq_status(int p);
    return port[p].irq_status;
  endfunction

  // Host write of IRQ_STATUS, ones clear
  function void irq_status_written(int p, logic [15:0] ones);
    port[p].irq_status &= ~ones;
  endfunction

  // Supervisor window word of an ONU as a host read returns it, the read
  // clearing the counters in it
  function logic [31:0] read_supervisor_word(int p, int onu, int word);
    logic [31:0] data;
    data = '0;
    if (word == 0) begin
      data[15:0] = 16'(port[p].lost_count[onu]);
      data[31:16] = 16'(port[p].late_count[onu]);
      port[p].lost_count[onu] = 0;
      port[p].late_count[onu] = 0;
    end else begin
      data[15:0] = 16'(port[p].rogue_count[onu]);
      port[p].rogue_count[onu] = 0;
    end
    return data;
  endfunction

  function void expected_onu_totals(int p, int onu, output longint unsigned lost,
                                    output longint unsigned late, output longint unsigned rogue);
    lost  = port[p].lost_total[onu];
    late  = port[p].late_total[onu];
    rogue = port[p].rogue_total[onu];
  endfunction

  function int unsigned read_malformed_hints();
    int unsigned count;
    count = hint_errors;
    hint_errors = 0;
    return count;
  endfunction

  function longint unsigned expected_malformed_hints_total();
    return hint_errors_total;
  endfunction

  function bit expected_global_irq();
    return global_irq;
  endfunction

  function void global_irq_written(bit one);
    if (one) global_irq = 0;
  endfunction

  function logic [31:0] expected_ranging_result(int p);
    return port[p].ranging_result;
  endfunction

  function string dump_port(int p);
    gdb_ref_port state;
    string       text;
    state = port[p];
    text = $sformatf(
        "port %0d count %0d position %0d sync %0d ring",
        p,
        state.count,
        state.position,
        state.in_sync
    );
    foreach (state.onu_ring[i]) begin
      text = {text, $sformatf(" %0d:", state.onu_ring[i])};
      for (int j = 0; j < state.alloc_ring[state.onu_ring[i]].size(); j++) begin
        text = {text, $sformatf(" %0d", state.alloc_ring[state.onu_ring[i]][j])};
      end
    end
    return text;
  endfunction

endclass
