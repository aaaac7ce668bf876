// =============================================================================
// gdb_test_base.svh : common part of every top-level test
// =============================================================================

virtual class gdb_test_base extends gdb_list_observer;

  string       name;
  gdb_tally    tally;
  gdb_env      env;
  longint      watchdog_cycles = 4_000_000;

  // ONUs per port of the block, set by the harness before attach()
  int unsigned dut_onus        = ONUS_PER_PORT;

  // Standard port settings
  int unsigned cutoff          = 20000;
  int unsigned deadline        = 36000;
  int unsigned eqd_max         = 256;

  function new(string test_name);
    name  = test_name;
    tally = new();
  endfunction

  function void attach(virtual gdb_sys_if sys, virtual gdb_apb_if apb, virtual gdb_hint_if hint,
                       virtual gdb_port_if ports[NUM_PORTS]);
    env = new(tally, sys, apb, hint, ports, dut_onus);
    env.scoreboard.observers.push_back(this);
  endfunction

  // Settings that must be in place before the models start
  virtual function void build();
  endfunction

  pure virtual task body();

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
  endfunction

  task execute();
    if ($test$plusargs("VERBOSE")) env.scoreboard.verbose = 1;
    build();
    env.start();
    body();
    port_assertions();
  endtask

  // Handshake assertions of the interfaces count into the tally
  function void port_assertions();
    int unsigned total;
    total = env.apb_bus.failures + env.hint_bus.failures;
    foreach (env.port_bus[p]) total += env.port_bus[p].failures;
    check(total == 0, $sformatf("%0d port assertion failures", total));
  endfunction

  function void fail(string text);
    tally.fail(text);
  endfunction

  function void check(bit condition, string text);
    tally.check(condition, text);
  endfunction

  function int unsigned failed();
    return tally.failed;
  endfunction

  function void print_summary();
    $display("%s: %0d passed, %0d failed", name, tally.passed, tally.failed);
  endfunction

  // One line per measured figure, naming the make target that measures it
  function void report_figure(string figure, real value, string unit, string target, bit met,
                              string make_target);
    $display("measured: %s = %0.2f %s (target %s, %s) via make %s", figure, value, unit, target,
             met ? "met" : "missed", make_target);
  endfunction

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  task reset_and_wait();
    env.reset_plain();
    env.regs.wait_ready();
  endtask

  // Standard settings and a population on one port, committed, with one
  // report from every active allocation
  task bring_up(int unsigned port, int unsigned onus, int unsigned allocs_per_onu,
                int unsigned load);
    commit_result_t result;
    standard_settings(port);
    standard_population(port, onus, allocs_per_onu, load);
    env.configure_port(port, result);
    env.seed_reports(port);
  endtask

  // Lists are due from the second frame after the port acquired sync
  task arm_lists(int unsigned port);
    env.wait_frames(port, 2);
    env.scoreboard.expect_lists[port] = 1;
  endtask

  task run_frames(int unsigned port, int unsigned frames);
    env.wait_frames(port, frames);
  endtask

  // Stalls the solve of the port's next cutoff through the testbench hook
  // on the solver's record ready (sys.record_hold in tb_top)
  task stall_solve(int unsigned port, int unsigned cycles);
    env.wait_position(port, env.setups[port].active.cfg.cutoff);
    env.sys.record_hold = 1'b1;
    env.model.records_held(env.sys.edge_now(), cycles);
    env.wait_cycles(cycles);
    env.sys.record_hold = 1'b0;
  endtask

  // Ranging result register and the live state of the last ranged ONU
  // against the model. An outcome that falls inside the reads leaves the
  // model ahead of what was read, so judged is then 0 and nothing is checked.
  task check_ranging_result(int unsigned port, string label, output bit judged);
    logic      [31:0] data;
    logic      [31:0] expected_data;
    onu_live_t        live;
    onu_live_t        expected;
    longint           outcomes;
    int unsigned      onu;
    bit               error;

    outcomes = env.model.expected_event_total(port, EVENT_RANGING_DONE) +
        env.model.expected_event_total(port, EVENT_RANGING_FAILED);
    onu = env.model.port[port].ranging_onu;
    expected = env.model.port[port].live[onu];
    expected_data = env.model.expected_ranging_result(port);
    env.regs.read_ok(env.regs.port_base(port) + env.regs.RANGING_RESULT, data);
    env.regs.read_live(port, onu, live, error);
    judged = outcomes == env.model.expected_event_total(port, EVENT_RANGING_DONE) +
        env.model.expected_event_total(port, EVENT_RANGING_FAILED);
    if (!judged) return;

    check(data == expected_data, $sformatf(
          "%s: port %0d RANGING_RESULT %h, model %h", label, port, data, expected_data));
    check(!error && live.ranged == expected.ranged && live.eqd == expected.eqd, $sformatf(
          "%s: port %0d ONU %0d ranged %0d delay %0d, model %0d and %0d",
          label,
          port,
          onu,
          live.ranged,
          live.eqd,
          expected.ranged,
          expected.eqd
          ));
  endtask

  // Every armed port published and matched a list in the frames run
  function void check_lists(int unsigned port, longint least);
    check(env.scoreboard.lists_seen[port] >= least, $sformatf(
          "port %0d: %0d lists seen, at least %0d expected",
          port,
          env.scoreboard.lists_seen[port],
          least
          ));
    check(env.scoreboard.lists_matched[port] == env.scoreboard.lists_seen[port], $sformatf(
          "port %0d: %0d of %0d lists matched the model",
          port,
          env.scoreboard.lists_matched[port],
          env.scoreboard.lists_seen[port]
          ));
  endfunction

  // Event counters and interrupt bits of a port against the model. Both
  // counters are read-to-clear, and the compared bits are cleared after.
  task check_port_events(int unsigned port, logic [15:0] events, string label);
    int unsigned   count;
    int unsigned   expected;
    logic   [15:0] status;
    logic   [15:0] expected_status;
    for (int unsigned e = 0; e < 16; e++) begin
      if (!events[e]) continue;
      env.regs.read_event_count(port, e, count);
      expected = env.model.read_event_count(port, e);
      check(count == expected, $sformatf(
            "%s: port %0d EVENT_COUNT[%0d] reads %0d, model %0d", label, port, e, count, expected));
    end
    env.regs.read_irq_status(port, status);
    expected_status = env.model.expected_irq_status(port);
    check((status & events) == (expected_status & events), $sformatf(
          "%s: port %0d IRQ_STATUS %h, model %h under mask %h",
          label,
          port,
          status,
          expected_status,
          events
          ));
    env.regs.clear_irq(port, events);
    env.model.irq_status_written(port, events);
  endtask

  // ===========================================================================
  // Configuration helpers
  // ===========================================================================

  function void standard_settings(int unsigned port);
    port_cfg_t cfg;
    cfg                         = '0;
    cfg.enable                  = 1'b1;
    cfg.cutoff                  = WORD_W'(cutoff);
    cfg.deadline                = WORD_W'(deadline);
    cfg.eqd_max                 = EQD_W'(eqd_max);
    cfg.min_grant               = 8;
    cfg.report_words            = 1;
    cfg.mgmt_words              = 4;
    cfg.poll_log2               = 3;
    cfg.assured_poll_log2       = 1;
    cfg.probe_words             = 8;
    cfg.poll_slots              = 32;
    cfg.stale_frames            = 16;
    cfg.discovery_period        = 0;
    cfg.serial_offset           = 4000;
    cfg.serial_size             = 400;
    cfg.ranging_offset          = 8000;
    cfg.ranging_size            = 400;
    cfg.wake_threshold          = 4096;
    cfg.burst_tolerance         = 8;
    cfg.ranging_timeout         = 8;
    env.setups[port].shadow.cfg = cfg;

    env.setups[port].set_profile(0, 8, 16, 4);
    env.setups[port].set_profile(1, 4, 8, 4);
    env.setups[port].set_profile(2, 12, 24, 8);
    env.setups[port].set_profile(3, 6, 10, 4);
  endfunction

  // A population of ONUs with allocs_per_onu allocations each. Within an
  // ONU the first allocation is assured, the second non-assured and the rest
  // best effort. load is the most words that arrive per allocation and frame.
  function void standard_population(int unsigned port, int unsigned onus,
                                    int unsigned allocs_per_onu, int unsigned load,
                                    int unsigned first_onu = 0, int unsigned first_alloc = 0);
    gdb_port_setup     setup;
    gdb_onu_population population;

    setup = env.setups[port];
    population = env.populations[port];
    population.draw_behaviours(first_onu + onus);

    for (int unsigned o = first_onu; o < first_onu + onus; o++) begin
      setup.set_onu(o, $urandom_range(PROFILES_PER_PORT - 1), $urandom_range(eqd_max), 1,
                    population.behaviour[o] == ONU_SLEEPING ? POWER_DOZE : POWER_ACTIVE,
                    population.behaviour[o] == ONU_SLEEPING ? 2 : 0,
                    population.behaviour[o] == ONU_SLEEPING ? $urandom_range(3) : 0);
      for (int unsigned k = 0; k < allocs_per_onu; k++) begin
        int unsigned alloc;
        bit          reporting;
        alloc = first_alloc + (o - first_onu) * allocs_per_onu + k;
        reporting = population.behaviour[o] != ONU_SILENT;
        case (k)
          0:
          setup.set_alloc(alloc, o, reporting, TIER_NON_ASSURED, $urandom_range(255, 1), 16, 256,
                          256, 4096);
          1:
          setup.set_alloc(alloc, o, reporting, TIER_NON_ASSURED, $urandom_range(255, 1), 0, 0, 512,
                          8192);
          default:
          setup.set_alloc(alloc, o, reporting, TIER_BEST_EFFORT, $urandom_range(255, 1), 0, 0, 1024,
                          16384);
        endcase
        population.set_load(alloc, load);
      end
    end
  endfunction

  // Fixed and latency-critical windows spread evenly over the frame, in
  // ascending start order, each owned by its own allocation of one ONU.
  // Fixed windows get a random period up to 2^period_most frames.
  function void spread_windows(int unsigned port, int unsigned fixed_count, int unsigned lc_count,
                               int unsigned onu, int unsigned first_alloc,
                               int unsigned payload_words, int unsigned period_most = 0,
                               int unsigned offset = 1000);
    gdb_port_setup setup;
    int unsigned   overhead;
    int unsigned   spacing;
    int unsigned   count;
    int unsigned   lc_left;

    setup = env.setups[port];
    overhead = profile_overhead(setup.shadow.profile[setup.shadow.onu[onu].profile]);
    count = fixed_count + lc_count;
    if (count == 0) return;
    spacing = (FRAME_WORDS - offset - 400) / count;
    lc_left = lc_count;
    for (int unsigned w = 0; w < count; w++) begin
      window_kind_e kind;
      int unsigned  alloc;
      int unsigned  period;
      alloc = first_alloc + w;
      kind  = (lc_left != 0 && (w % 2 == 1 || count - w <= lc_left)) ? WINDOW_LC : WINDOW_FIXED;
      if (kind == WINDOW_LC) lc_left--;
      period = kind == WINDOW_FIXED ? $urandom_range(period_most) : 0;
      setup.set_alloc(alloc, onu, 1, TIER_NONE, 1, 0, 0, 0, 0, payload_words);
      setup.set_window(w, kind, alloc, offset + w * spacing, payload_words + overhead, period,
                       period != 0 ? $urandom_range((1 << period) - 1) : 0);
    end
  endfunction

endclass
