// =============================================================================
// test_fallback_four_ports.svh : four full fallback lists streamed at once
// =============================================================================

// The four ports share one frame phase and the latest deadline the commit
// accepts. Every list is close to 256 entries and ends with a run of 64
// windows, so a fallback reads the whole last good list before its final
// window. The solver hook holds the grant records past the deadline, which
// makes all four ports miss it together.
//
// The burst receivers send no events, because a supervisor read of the
// buffer being streamed adds a cycle to the stream. In the missed frame the
// test sends usage events of silent allocations in the hold and writes the
// delay of one window ONU of port 0 while its fallback streams.
class test_fallback_four_ports extends gdb_test_base;

  localparam int unsigned ONUS = 64;
  localparam int unsigned ALLOCS_PER_ONU = 3;
  localparam int unsigned WINDOW_ONU_FIRST = 100;
  localparam int unsigned WINDOW_ONUS = 16;
  localparam int unsigned WINDOW_ALLOC_FIRST = 400;
  localparam int unsigned WINDOW_PAYLOAD = 20;
  localparam int unsigned RUN_END = FRAME_WORDS - 400;
  localparam int unsigned STREAM_LATENCY = 8;
  localparam int unsigned SILENT_ONU_FIRST = 60;
  localparam int unsigned SILENT_ALLOC_FIRST = 300;
  localparam int unsigned SILENT_ALLOCS = 4;

  // Live-state write on port 0 while its fallback streams, after this many
  // streamed entries, to the ONU of window 5
  localparam int unsigned WRITE_AFTER = 20;
  localparam int unsigned WRITTEN_ONU = WINDOW_ONU_FIRST + 5;

  bit          missed       [$] = '{1, 0};
  int unsigned stall_cycles;
  int unsigned fallbacks    [NUM_PORTS];
  int unsigned most_entries;
  longint      first_ticks  [$];
  bit          live_phase;
  longint      stream_edges [$];
  longint      write_edge;
  int unsigned eqd_before;
  int unsigned eqd_after;

  function new();
    super.new("test_fallback_four_ports");
    cutoff   = 20000;
    deadline = FRAME_WORDS - GRANTS_PER_LIST;
  endfunction

  virtual function void build();
    watchdog_cycles = (missed.size() + 8) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].sync_on = 0;
    foreach (env.receivers[p]) env.receivers[p].events_on = 0;
  endfunction

  // A list of e entries has been offered within e + 8 cycles after the
  // deadline, placeholders included, with ready held high
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    longint      deadline_tick;
    int unsigned entries;
    entries = env.model.good_entries[list.port].size();
    deadline_tick = env.framers[list.port].frame_of(list.first_tick - 1) + 1 + deadline;
    if (entries > most_entries) most_entries = entries;
    if (list.last_tick > deadline_tick + entries + STREAM_LATENCY) begin
      fail($sformatf(
           "port %0d %s list of %0d entries ended %0d cycles after the deadline, %0d allowed",
           list.port,
           list.fallback ? "fallback" : "complete",
           entries,
           list.last_tick - deadline_tick,
           entries + STREAM_LATENCY
           ));
    end
    if (list.fallback && list.port == 0 && live_phase) live_write_list(list, expected);
    if (list.fallback) begin
      fallbacks[list.port]++;
      first_ticks.push_back(list.first_tick);
      foreach (list.grants[i]) begin
        check(list.grants[i].kind == GRANT_WINDOW && list.grants[i].fallback, $sformatf(
              "port %0d: fallback entry %0d is not a window entry with its fallback bit",
              list.port,
              i
              ));
      end
    end
  endfunction

  // Entries of the written ONU streamed in the cycle of the write or before
  // take the old delay, those more than eight entries after the last of
  // them take the new one, and those between switch once from old to new
  function void live_write_list(gdb_grant_list list, gdb_ref_list expected);
    int          last_before;
    bit          switched;
    int unsigned old_count;
    int unsigned new_count;
    int unsigned errors;

    live_phase = 0;
    env.scoreboard.own_compare[0] = 0;
    if (expected == null || list.grants.size() != expected.grants.size() ||
        stream_edges.size() != list.grants.size()) begin
      fail($sformatf(
           "live write: %0d entries streamed at %0d edges, model has %0d",
           list.grants.size(),
           stream_edges.size(),
           expected == null ? 0 : expected.grants.size()
           ));
      return;
    end
    last_before = -1;
    foreach (stream_edges[i]) if (stream_edges[i] <= write_edge) last_before = i;

    foreach (list.grants[i]) begin
      grant_t seen;
      grant_t old_word;
      grant_t new_word;
      bit     is_old;
      bit     is_new;
      seen = list.grants[i];
      old_word = expected.grants[i];
      if (old_word.onu != WRITTEN_ONU) begin
        if (seen !== old_word) errors++;
        continue;
      end
      new_word = old_word;
      new_word.start = START_W'(longint'(old_word.start) + eqd_before - eqd_after);
      is_old = seen === old_word;
      is_new = seen === new_word;
      old_count += is_old;
      new_count += is_new;
      if (i <= last_before && !is_old) errors++;
      else if (i > last_before + STREAM_LATENCY && !is_new) errors++;
      else if (!is_old && !is_new) errors++;
      else if (is_old && switched) errors++;
      if (is_new) switched = 1;
    end
    $display("live write at edge %0d after entry %0d: %0d entries of ONU %0d old, %0d new",
             write_edge, last_before, old_count, WRITTEN_ONU, new_count);
    check(errors == 0 && old_count != 0 && new_count != 0, $sformatf(
          "live write: %0d entries break the rule, %0d old and %0d new\nblock list: %s\nmodel list: %s",
          errors,
          old_count,
          new_count,
          list.describe(),
          expected.describe()
          ));
    if (errors == 0) env.scoreboard.lists_matched[0]++;
  endfunction

  // Edges of the entries port 0 streams from its deadline on, with the
  // write placed after the first WRITE_AFTER of them
  task live_write();
    bit error;
    stream_edges.delete();
    eqd_before = env.setups[0].live[WRITTEN_ONU].eqd;
    eqd_after = (eqd_before + 40) % eqd_max;
    env.wait_position(0, deadline);
    while (stream_edges.size() < WRITE_AFTER) begin
      @(posedge env.sys.i_clk);
      if (env.port_bus[0].grant_valid === 1'b1 && env.port_bus[0].grant_ready === 1'b1)
        stream_edges.push_back(env.sys.edge_now());
    end
    fork
      begin
        env.regs.write_live_delay(0, WRITTEN_ONU, eqd_after, 1, error);
        write_edge = env.apb.last_edge;
        check(!error, "live write during the fallback refused");
      end
      begin
        do begin
          @(posedge env.sys.i_clk);
          if (env.port_bus[0].grant_valid === 1'b1 && env.port_bus[0].grant_ready === 1'b1)
            stream_edges.push_back(env.sys.edge_now());
        end while (!(env.port_bus[0].grant_valid === 1'b1 && env.port_bus[0].grant_ready === 1'b1 &&
                     env.port_bus[0].grant_last === 1'b1));
      end
    join
  endtask

  // Usage events of unlinked silent allocations in the hold, so their marks
  // are offered two cycles after the deadline while the ports are frozen
  task silent_usage();
    env.wait_position(0, cutoff + 100);
    foreach (env.receivers[p]) begin
      for (int unsigned k = 0; k < SILENT_ALLOCS; k++) begin
        burst_event_t word;
        word         = '0;
        word.kind    = EVENT_USAGE;
        word.alloc   = ALLOC_W'(SILENT_ALLOC_FIRST + k);
        word.onu     = ONU_W'(SILENT_ONU_FIRST + k);
        word.rx_tag  = TAG_W'(env.model.superframe(p));
        word.value_a = 16'd8;
        word.value_b = 24'd8;
        env.receivers[p].event_queue.push_back(word);
      end
    end
  endtask

  // 64 windows in one run that ends 400 words before the frame end, four on
  // each of 16 ONUs, so S = 1 and X = 256 - 64 - 1 = 191
  function void window_run(int unsigned port);
    gdb_port_setup setup;
    int unsigned   sizes  [WINDOWS_PER_PORT];
    int unsigned   total;
    int unsigned   start;
    setup = env.setups[port];
    for (int unsigned o = WINDOW_ONU_FIRST; o < WINDOW_ONU_FIRST + WINDOW_ONUS; o++) begin
      setup.set_onu(o, o % PROFILES_PER_PORT, (7 * o) % eqd_max);
    end
    total = 0;
    for (int unsigned w = 0; w < WINDOWS_PER_PORT; w++) begin
      int unsigned onu;
      onu = WINDOW_ONU_FIRST + w % WINDOW_ONUS;
      setup.set_alloc(WINDOW_ALLOC_FIRST + w, onu, 1, TIER_NONE, 1, 0, 0, 0, 0, WINDOW_PAYLOAD);
      sizes[w] = WINDOW_PAYLOAD +
          profile_overhead(setup.shadow.profile[setup.shadow.onu[onu].profile]);
      total += sizes[w];
    end
    start = RUN_END - total;
    for (int unsigned w = 0; w < WINDOWS_PER_PORT; w++) begin
      setup.set_window(w, w % 2 == 0 ? WINDOW_FIXED : WINDOW_LC, WINDOW_ALLOC_FIRST + w, start,
                       sizes[w]);
      start += sizes[w];
    end
  endfunction

  virtual task body();
    commit_result_t result;
    int unsigned    counted;
    longint         seen_before[NUM_PORTS];
    bit             error;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      env.setups[p].shadow.cfg.poll_slots = 0;
      standard_population(p, ONUS, ALLOCS_PER_ONU, 2000);
      for (int unsigned a = 0; a < env.setups[p].allocs_used; a++) begin
        env.setups[p].shadow.sla[a].assured_rate = 0;
        env.setups[p].shadow.sla[a].tier = TIER_NON_ASSURED;
      end
      window_run(p);
      for (int unsigned k = 0; k < SILENT_ALLOCS; k++) begin
        env.setups[p].set_alloc(SILENT_ALLOC_FIRST + k, SILENT_ONU_FIRST + k, 0, TIER_NON_ASSURED,
                                8, 0, 0, 2000, 20000);
      end
      env.regs.write_tables(p);
      env.regs.write(env.regs.port_base(p) + env.regs.COMMIT, 32'h1, error);
      check(!error, $sformatf("port %0d: commit request refused", p));
      env.regs.post_commit(p, env.apb.last_edge);
    end

    // The walks run one after another while the next port's tables are
    // written
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      result = '{default: 0};
      env.regs.wait_commit(p, result);
      check(result.done && result.passed, $sformatf(
            "port %0d: commit done %0d passed %0d code %0d entry %0d",
            p,
            result.done,
            result.passed,
            result.code,
            result.entry
            ));
      if (result.passed) env.regs.commit_passed(p);
      env.regs.write_all_live(p);
      env.report_each_frame[p] = 1;
      env.scoreboard.fallback_allowed[p] = 1;
    end

    // The ports run without sync until all four are configured, and then
    // take their first pulse together a few cycles later
    foreach (env.framers[p]) begin
      env.framers[p].phase   = env.sys.edges_total + 100;
      env.framers[p].sync_on = 1;
    end
    env.hints.hints_on = 1;
    stall_cycles = deadline - cutoff + 64;
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;

    foreach (missed[f]) begin
      env.wait_position(0, 1000);
      foreach (seen_before[p]) seen_before[p] = env.scoreboard.fallbacks_seen[p];
      first_ticks.delete();
      if (missed[f]) begin
        live_phase = f == 0;
        env.scoreboard.own_compare[0] = live_phase;
        fork
          silent_usage();
          if (live_phase) live_write();
        join_none
        stall_solve(0, stall_cycles);
      end
      env.wait_frames(0, 1);
      env.wait_position(0, 2 * STREAM_LATENCY);
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        check(env.scoreboard.fallbacks_seen[p] == seen_before[p] + missed[f], $sformatf(
              "frame %0d: port %0d streamed %0d fallback lists, %0d deadlines missed",
              f,
              p,
              env.scoreboard.fallbacks_seen[p] - seen_before[p],
              missed[f]
              ));
      end
      if (missed[f] && first_ticks.size() == NUM_PORTS) begin
        first_ticks.sort();
        check(first_ticks[NUM_PORTS-1] - first_ticks[0] <= STREAM_LATENCY, $sformatf(
              "frame %0d: the four fallbacks started %0d cycles apart",
              f,
              first_ticks[NUM_PORTS-1] - first_ticks[0]
              ));
      end
    end

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, missed.size());
      env.regs.read_event_count(p, env.regs.EVENT_FALLBACK, counted);
      check(counted == fallbacks[p] && counted == env.model.expected_event_total(
            p, env.regs.EVENT_FALLBACK), $sformatf(
            "port %0d: %0d fallback events counted, %0d fallback lists, model %0d",
            p,
            counted,
            fallbacks[p],
            env.model.expected_event_total(
                p, env.regs.EVENT_FALLBACK
            )
            ));
    end
    check(!live_phase, "the fallback list with the live write was never checked");
    $display("fallback lists per port: %0d %0d %0d %0d, longest last good list %0d entries",
             fallbacks[0], fallbacks[1], fallbacks[2], fallbacks[3], most_entries);
    $display("activations linked per port: %0d %0d %0d %0d", env.model.port[0].activations_linked,
             env.model.port[1].activations_linked, env.model.port[2].activations_linked,
             env.model.port[3].activations_linked);
  endtask

endclass
