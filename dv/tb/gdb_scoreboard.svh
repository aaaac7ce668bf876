// =============================================================================
// gdb_scoreboard.svh : port monitor, reference model feed and list compare
// =============================================================================

// A test that wants to see every list extends this class and registers
virtual class gdb_list_observer;
  pure virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);

  // A frame that started with no list streamed, where the model's list of
  // the deadline before it is empty. tick is that frame start.
  virtual function void observe_empty(int unsigned port, longint tick, gdb_ref_list expected);
  endfunction
endclass

class gdb_scoreboard;

  virtual gdb_sys_if sys;
  virtual gdb_port_if ports[NUM_PORTS];
  virtual gdb_hint_if hint;
  gdb_ref_model model;
  gdb_check_invariants invariants;
  gdb_tally tally;
  gdb_burst_receiver receivers[NUM_PORTS];
  gdb_framer framers[NUM_PORTS];
  gdb_list_observer observers[$];
  gdb_host_event host_events[$];
  gdb_tb_coverage coverage;
  gdb_tb_sampler sampler;

  // Knobs
  bit compare_on = 1;
  bit invariants_on = 1;
  bit own_compare[NUM_PORTS];  // the test checks this port's lists itself
  bit expect_lists[NUM_PORTS];  // a missing list in a frame fails
  bit fallback_allowed[NUM_PORTS];
  int unsigned keep_lists = 64;  // history kept per port
  bit verbose = 0;

  // Results
  longint lists_seen[NUM_PORTS];
  longint lists_matched[NUM_PORTS];
  longint fallbacks_seen[NUM_PORTS];
  longint lists_missing[NUM_PORTS];
  longint lists_empty[NUM_PORTS];
  longint reports_taken[NUM_PORTS];
  longint events_taken[NUM_PORTS];
  longint hints_taken;
  longint invariant_errors;
  longint awake_unresolved;
  gdb_grant_list history[NUM_PORTS][$];
  gdb_ref_list expected_history[NUM_PORTS][$];
  longint sync_ticks[NUM_PORTS][$];

  // Per-edge state
  gdb_grant_list building[NUM_PORTS];
  bit sync_before[NUM_PORTS];
  bit started_in_frame[NUM_PORTS];
  bit armed[NUM_PORTS];
  bit in_reset = 1;
  longint cycles_out_of_reset;
  int unsigned last_tag[NUM_PORTS];
  int unsigned fallback_run[NUM_PORTS];

  // Sampled at the rising edge, used at the falling edge
  bit sample_rst_n;
  longint sample_cycle;
  longint sample_tick;
  bit sample_sync[NUM_PORTS];
  bit sample_report[NUM_PORTS];
  bit sample_report_free[NUM_PORTS];
  report_t sample_report_word[NUM_PORTS];
  bit sample_event[NUM_PORTS];
  burst_event_t sample_event_word[NUM_PORTS];
  bit sample_grant[NUM_PORTS];
  grant_t sample_grant_word[NUM_PORTS];
  bit sample_last[NUM_PORTS];
  bit sample_fallback[NUM_PORTS];
  bit sample_hint;
  hint_t sample_hint_word;
  bit sample_stall[NUM_PORTS][3];
  bit sample_hint_stall;

  function new(virtual gdb_sys_if sys_bus, virtual gdb_hint_if hint_bus, gdb_ref_model ref_model,
               gdb_check_invariants invariant_checker, gdb_tally result);
    sys        = sys_bus;
    hint       = hint_bus;
    model      = ref_model;
    invariants = invariant_checker;
    tally      = result;
    coverage   = new();
    sampler    = new(coverage, model);
  endfunction

  function void post(gdb_host_event host_event);
    host_events.push_back(host_event);
  endfunction

  task run();
    forever begin
      @(posedge sys.i_clk);
      sample_ports();
      @(negedge sys.i_clk);
      process();
    end
  endtask

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function void sample_ports();
    sample_rst_n = sys.rst_n;
    sample_cycle = sys.edge_now();
    sample_tick  = sys.edges_total;
    foreach (ports[p]) begin
      sample_sync[p] = ports[p].frame_sync === 1'b1;
      sample_report[p] = ports[p].report_valid === 1'b1 && ports[p].report_ready === 1'b1;
      sample_report_free[p] = ports[p].report_valid !== 1'b1 && ports[p].report_ready === 1'b1;
      sample_report_word[p] = ports[p].report_data;
      sample_event[p] = ports[p].burst_event_valid === 1'b1 && ports[p].burst_event_ready === 1'b1;
      sample_event_word[p] = ports[p].burst_event_data;
      sample_grant[p] = ports[p].grant_valid === 1'b1 && ports[p].grant_ready === 1'b1;
      sample_grant_word[p] = ports[p].grant_data;
      sample_last[p] = ports[p].grant_last === 1'b1;
      sample_fallback[p] = ports[p].grant_fallback === 1'b1;
    end
    foreach (ports[p]) begin
      sample_stall[p][STREAM_REPORT] = ports[p].report_valid === 1'b1 &&
          ports[p].report_ready !== 1'b1;
      sample_stall[p][STREAM_EVENT] = ports[p].burst_event_valid === 1'b1 &&
          ports[p].burst_event_ready !== 1'b1;
      sample_stall[p][STREAM_GRANT] = ports[p].grant_valid === 1'b1 &&
          ports[p].grant_ready !== 1'b1;
    end
    sample_hint_stall = hint.valid === 1'b1 && hint.ready !== 1'b1;
    sample_hint       = hint.valid === 1'b1 && hint.ready === 1'b1;
    sample_hint_word  = hint.data;
  endfunction

  // ===========================================================================
  // Per-edge processing
  // ===========================================================================

  function void process();
    if (!sample_rst_n) begin
      if (!in_reset) enter_reset();
      foreach (sync_before[p]) sync_before[p] = sample_sync[p];
      cycles_out_of_reset = 0;
      return;
    end
    in_reset = 0;
    cycles_out_of_reset++;
    sampler.ahead_of_step(sample_sync, sync_before);

    // Host effects completed at or before this edge
    while (host_events.size() != 0 && host_events[0].cycle <= sample_cycle) begin
      apply_host_event(host_events.pop_front());
    end

    foreach (ports[p]) begin
      if (sample_sync[p] && !sync_before[p]) begin
        frame_sync_seen(p);
      end
      sync_before[p] = sample_sync[p];

      if (sample_report[p]) begin
        model.report(p, sample_report_word[p], sample_cycle);
        reports_taken[p]++;
        coverage.report(p, frame_phase(p), (last_tag[p] - sample_report_word[p].rx_tag) & 15,
                        model.port[p].frozen);
        sampler.report(p, sample_report_word[p]);
      end
      for (int s = STREAM_REPORT; s <= STREAM_GRANT; s++) begin
        if (sample_stall[p][s]) coverage.stall(stream_e'(s), cycles_out_of_reset <= INIT_SWEEP_CYCLES);
      end
      // Only a usage word at the head finds the usage FIFO full. The sweep
      // holds every ready low with the FIFO empty.
      if (sample_stall[p][STREAM_EVENT] && cycles_out_of_reset > INIT_SWEEP_CYCLES &&
          sample_event_word[p].kind == EVENT_USAGE) begin
        coverage.monitor(MONITOR_FIFO_FULL);
      end
      if (sample_event[p]) begin
        sampler.burst_event(p, sample_event_word[p]);
        model.burst_event(p, sample_event_word[p], sample_cycle);
        events_taken[p]++;
      end
      if (sample_grant[p]) begin
        grant_word_seen(p);
      end
    end

    if (sample_hint) begin
      model.hint(sample_hint_word, sample_cycle);
      hints_taken++;
      hint_coverage(sample_hint_word);
      sampler.hint(sample_hint_word);
    end
    if (sample_hint_stall) coverage.stall(STREAM_HINT, cycles_out_of_reset <= INIT_SWEEP_CYCLES);

    // Activations are taken only in cycles with no report word
    foreach (ports[p]) model.report_free[p] = sample_report_free[p];
    model.report_free_cycle = sample_cycle;
    model.advance(sample_cycle);
    sampler.behind_step(sample_cycle);

    // A cutoff must not find the order of a power write and a report wake
    // still open, because the solve reads the awake flag
    if (model.awake_unresolved != awake_unresolved) begin
      awake_unresolved = model.awake_unresolved;
      tally.fail("a cutoff found the awake flag of an ONU unknown to the model");
    end
  endfunction

  function void enter_reset();
    in_reset = 1;
    model.reset();
    invariants.reset();
    host_events.delete();
    foreach (building[p]) begin
      building[p] = null;
      fallback_run[p] = 0;
      armed[p] = 0;
      started_in_frame[p] = 0;
      receivers[p].clear();
      framers[p].clear_reports();
    end
  endfunction

  function void apply_host_event(gdb_host_event host_event);
    case (host_event.kind)
      HOST_LIVE: begin
        model.set_onu_live_word(host_event.port, host_event.onu, host_event.word, host_event.data,
                                host_event.cycle);
        invariants.reconfigured(host_event.port);
      end
      HOST_COMMIT: begin
        model.commit(host_event.port, host_event.tables, host_event.cycle);
        if (host_event.tables != null) invariants.reconfigured(host_event.port);
      end
      HOST_RANGING: begin
        model.ranging_command(host_event.port, host_event.onu, host_event.cycle);
      end
      default: ;
    endcase
  endfunction

  // A port that expects lists must start one in every frame once armed
  function void frame_sync_seen(int unsigned p);
    gdb_ref_list empty;
    model.frame_sync(p, sample_cycle);
    sampler.frame_start(p);
    sync_ticks[p].push_back(sample_tick);
    if (sync_ticks[p].size() > 8) void'(sync_ticks[p].pop_front());
    if (expect_lists[p] && armed[p] && !started_in_frame[p] && building[p] == null) begin
      empty = empty_list_expected(p);
      if (empty != null) begin
        lists_empty[p]++;
        if (verbose) begin
          $display("[%0d] port %0d frame %0d: the model's list is empty and none was streamed",
                   sample_cycle, p, empty.frame_count);
        end
        foreach (observers[i]) observers[i].observe_empty(p, sample_tick, empty);
      end else begin
        lists_missing[p]++;
        tally.fail($sformatf(
                   "port %0d: no list published in the frame before cycle %0d", p, sample_cycle));
      end
    end
    armed[p] = expect_lists[p];
    started_in_frame[p] = 0;
  endfunction

  // A list with no entry to stream gives no transfer, so a frame without a
  // list passes when the model's list of that deadline is empty. The empty
  // list is returned, or null.
  function gdb_ref_list empty_list_expected(int unsigned p);
    gdb_ref_build item;
    gdb_ref_list  list;
    item = model.build[p];
    if (item == null || !item.deadline_seen) return null;
    if (!item.resolved && !item.has_solve) return null;
    list = (item.resolved && item.published_fallback) ? item.fallback_list : item.complete_list;
    if (list == null || list.grants.size() != 0) return null;
    return list;
  endfunction

  // Where the port's frame stands at this edge
  function int unsigned frame_phase(int unsigned p);
    longint    position;
    port_cfg_t cfg;
    position = framers[p].position_at(sample_tick);
    cfg = receivers[p].setup.active.cfg;
    if (position < cfg.cutoff) return PHASE_BEFORE_CUTOFF;
    if (position <= cfg.deadline) return PHASE_SOLVING;
    return PHASE_AFTER_DEADLINE;
  endfunction

  function void hint_coverage(hint_t word);
    longint position;
    longint cutoff;
    if (word.port >= NUM_PORTS) return;
    position = framers[word.port].position_at(sample_tick);
    cutoff   = receivers[word.port].setup.active.cfg.cutoff;
    if (position >= cutoff - 4 && position < cutoff) coverage.hint_near_cutoff(0);
    if (position >= cutoff && position < cutoff + 4) coverage.hint_near_cutoff(1);
  endfunction

  // ===========================================================================
  // Grant lists
  // ===========================================================================

  function void grant_word_seen(int unsigned p);
    if (building[p] == null) begin
      building[p]             = new();
      building[p].port        = p;
      building[p].first_cycle = sample_cycle;
      building[p].first_tick  = sample_tick;
      building[p].fallback    = sample_fallback[p];
      started_in_frame[p]     = 1;
      if (!model.auto_publish) model.list_started(p, sample_fallback[p], sample_cycle);
    end
    if (sample_fallback[p] != building[p].fallback) building[p].fallback_mixed = 1;
    building[p].grants.push_back(sample_grant_word[p]);
    coverage.grant(sample_grant_word[p]);
    if (sample_last[p]) begin
      building[p].last_cycle = sample_cycle;
      building[p].last_tick  = sample_tick;
      list_done(building[p]);
      building[p] = null;
    end
  endfunction

  function void list_done(gdb_grant_list list);
    gdb_ref_list expected;
    int unsigned p;

    p = list.port;
    lists_seen[p]++;
    if (list.fallback) fallbacks_seen[p]++;
    last_tag[p] = list.frame_tag();
    fallback_run[p] = list.fallback ? fallback_run[p] + 1 : 0;
    if (list.fallback) coverage.fallback_run(fallback_run[p]);
    history[p].push_back(list);
    if (history[p].size() > keep_lists) void'(history[p].pop_front());
    if (verbose) $display("[%0d] list %s", sample_cycle, list.describe());

    tally.check(
        !list.fallback_mixed, $sformatf(
        "port %0d: o_grant_fallback changed inside the list at cycle %0d", p, list.first_cycle));
    if (list.fallback && !fallback_allowed[p]) begin
      tally.fail($sformatf(
                 "port %0d: fallback list at cycle %0d where none was expected", p, list.first_cycle
                 ));
    end

    expected = null;
    if (compare_on) begin
      if (!model.next_list(p, expected)) begin
        expected = null;
        tally.fail($sformatf(
                   "port %0d: list at cycle %0d with no expected list\n%s",
                   p,
                   list.first_cycle,
                   list.describe()
                   ));
      end else begin
        if (!own_compare[p]) compare_list(list, expected);
        expected_history[p].push_back(expected);
        if (expected_history[p].size() > keep_lists) void'(expected_history[p].pop_front());
      end
    end

    if (invariants_on && !own_compare[p] && expected != null) begin
      int unsigned messages_before;
      int          found;
      messages_before = invariants.messages.size();
      found = invariants.check_list(list.grants, expected.view);
      invariant_errors += found;
      if (found == 0) begin
        tally.pass();
      end else begin
        for (int unsigned i = messages_before; i < invariants.messages.size(); i++) begin
          tally.fail($sformatf("port %0d: invariant: %s", p, invariants.messages[i]));
        end
      end
    end

    sampler.list(list, expected);
    receivers[p].play(list);
    foreach (observers[i]) observers[i].observe_list(list, expected);
  endfunction

  // Entry by entry, every field of the grant word
  function void compare_list(gdb_grant_list list, gdb_ref_list expected);
    int unsigned p;
    int unsigned count;
    int          first_bad;

    p = list.port;
    first_bad = -1;
    count = list.grants.size() < expected.grants.size() ? list.grants.size() :
        expected.grants.size();
    for (int unsigned i = 0; i < count; i++) begin
      if (list.grants[i] !== expected.grants[i]) begin
        first_bad = i;
        break;
      end
    end

    if (first_bad < 0 && list.grants.size() == expected.grants.size() &&
        list.fallback == expected.fallback) begin
      lists_matched[p]++;
      tally.pass();
      return;
    end

    if (first_bad >= 0) begin
      tally.fail($sformatf(
                 {
                   "port %0d frame %0d: entry %0d differs\n  block %s\n  model %s\n",
                   "block list: %s\nmodel list: %s"
                 },
                 p,
                 expected.frame_count,
                 first_bad,
                 grant_text(
                     list.grants[first_bad]
                 ),
                 grant_text(
                     expected.grants[first_bad]
                 ),
                 list.describe(),
                 expected.describe()
                 ));
    end else if (list.grants.size() != expected.grants.size()) begin
      tally.fail($sformatf(
                 "port %0d frame %0d: %0d entries, model has %0d\nblock list: %s\nmodel list: %s",
                 p,
                 expected.frame_count,
                 list.grants.size(),
                 expected.grants.size(),
                 list.describe(),
                 expected.describe()
                 ));
    end else begin
      tally.fail($sformatf(
                 "port %0d frame %0d: fallback mark %0d, model %0d",
                 p,
                 expected.frame_count,
                 list.fallback,
                 expected.fallback
                 ));
    end
  endfunction

endclass
