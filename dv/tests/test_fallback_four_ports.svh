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
// buffer being streamed adds a cycle to the stream (section 11.2).
class test_fallback_four_ports extends gdb_test_base;

  localparam int unsigned ONUS = 64;
  localparam int unsigned ALLOCS_PER_ONU = 3;
  localparam int unsigned WINDOW_ONU_FIRST = 100;
  localparam int unsigned WINDOW_ONUS = 16;
  localparam int unsigned WINDOW_ALLOC_FIRST = 400;
  localparam int unsigned WINDOW_PAYLOAD = 20;
  localparam int unsigned RUN_END = FRAME_WORDS - 400;
  localparam int unsigned STREAM_LATENCY = 8;

  bit          missed       [$] = '{1, 0};
  int unsigned stall_cycles;
  int unsigned fallbacks    [NUM_PORTS];
  int unsigned late_lists;
  int unsigned most_entries;
  longint      first_ticks  [$];

  function new();
    super.new("test_fallback_four_ports");
    cutoff   = 20000;
    deadline = FRAME_WORDS - GRANTS_PER_LIST;
  endfunction

  virtual function void build();
    watchdog_cycles = (missed.size() + 10) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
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
      late_lists++;
      fail($sformatf(
           "port %0d %s list of %0d entries ended %0d cycles after the deadline, %0d allowed",
           list.port,
           list.fallback ? "fallback" : "complete",
           entries,
           list.last_tick - deadline_tick,
           entries + STREAM_LATENCY
           ));
    end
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
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
      env.scoreboard.fallback_allowed[p] = 1;
    end
    env.hints.hints_on = 1;
    stall_cycles = deadline - cutoff + 64;
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;

    foreach (missed[f]) begin
      env.wait_position(0, 1000);
      foreach (seen_before[p]) seen_before[p] = env.scoreboard.fallbacks_seen[p];
      first_ticks.delete();
      if (missed[f]) stall_solve(0, stall_cycles);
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
    env.wait_frames(0, 1);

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
    $display("fallback lists per port: %0d %0d %0d %0d, longest last good list %0d entries",
             fallbacks[0], fallbacks[1], fallbacks[2], fallbacks[3], most_entries);
  endtask

endclass
