// =============================================================================
// test_target_stability.svh : fixed and LC grants never missed or moved
// =============================================================================

class test_target_stability extends gdb_test_base;

  localparam int unsigned POST_COPY_CYCLES = 600;
  localparam int unsigned DRAWS_MOST = 20;

  // Eligibility that the tables and the written live state fix alone
  typedef enum int {
    ONU_ALWAYS,
    ONU_NEVER,
    ONU_IF_AWAKE
  } standing_e;

  int unsigned         frames                                   = 12;
  gdb_rand_port_config configs          [NUM_PORTS];
  int                  first_start      [NUM_PORTS][WINDOWS_PER_PORT];
  int unsigned         running;
  int unsigned         frames_done;

  // Words of the last hint taken for each LC allocation, by the tick of the
  // frame start whose cutoff the hint belongs to
  int unsigned         hint_words       [NUM_PORTS][longint][int unsigned];

  // Tallies
  longint              fixed_due        [NUM_PORTS];
  longint              lc_due           [NUM_PORTS];
  longint              missed;
  longint              moved;
  longint              resized;
  longint              unexpected;
  longint              empty_judged     [NUM_PORTS];

  function new();
    super.new("test_target_stability");
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (longint'(frames) + 40) * FRAME_WORDS;
    env.scoreboard.keep_lists = 4;
    foreach (first_start[p, w]) first_start[p][w] = -1;
    foreach (env.framers[p]) begin
      env.framers[p].phase = $urandom_range(1) ? 64 + $urandom_range(FRAME_WORDS - 1) : 64;
    end
  endfunction

  // ===========================================================================
  // Checks of every list
  // ===========================================================================

  function standing_e standing(gdb_port_setup setup, int unsigned onu, int unsigned frame);
    onu_entry_t entry;
    onu_live_t  live;
    entry = setup.active.onu[onu];
    live  = setup.live[onu];
    if (!entry.enable || !live.ranged || live.power == POWER_OFF) return ONU_NEVER;
    if (live.power == POWER_ACTIVE) return ONU_ALWAYS;
    if ((frame & ((1 << entry.wake_log2) - 1)) == entry.wake_phase) return ONU_ALWAYS;
    return ONU_IF_AWAKE;
  endfunction

  // Tick of the frame start whose cutoff a hint taken at the given tick
  // belongs to (specification, section 7.10)
  function longint cutoff_frame(int unsigned port, longint tick);
    longint position;
    position = env.framers[port].position_at(tick);
    if (position < env.setups[port].active.cfg.cutoff) return tick - position;
    return tick - position + env.framers[port].frame_words;
  endfunction

  // The same for a list, whose first word follows its deadline within a
  // frame
  function longint list_frame(gdb_grant_list list);
    longint position;
    position = env.framers[list.port].position_at(list.first_tick);
    if (position >= env.setups[list.port].active.cfg.deadline) return list.first_tick - position;
    return list.first_tick - position - env.framers[list.port].frame_words;
  endfunction

  // Hints are sampled at the edge as the scoreboard samples them
  task watch_hints();
    hint_t word;
    forever begin
      @(posedge env.sys.i_clk);
      if (env.sys.rst_n === 1'b1 && env.hint_bus.valid === 1'b1 && env.hint_bus.ready === 1'b1)
      begin
        word = hint_t'(env.hint_bus.data);
        if (word.port < NUM_PORTS) begin
          hint_words[word.port][cutoff_frame(word.port, env.sys.edges_total)][word.alloc] =
              word.words;
        end
      end
    end
  endtask

  function int unsigned hinted(int unsigned port, longint frame_tick, int unsigned alloc);
    if (!hint_words[port].exists(frame_tick)) return 0;
    if (!hint_words[port][frame_tick].exists(alloc)) return 0;
    return hint_words[port][frame_tick][alloc];
  endfunction

  function void forget_hints(int unsigned port, longint frame_tick);
    longint oldest;
    while (hint_words[port].first(oldest) && oldest <= frame_tick) hint_words[port].delete(oldest);
  endfunction

  function int find_window(grant_t grants[$], int unsigned alloc);
    find_window = -1;
    foreach (grants[i]) begin
      if (grants[i].kind == GRANT_WINDOW && grants[i].alloc == alloc) find_window = i;
    end
  endfunction

  // Every enabled window of the bank is judged in every list. A window is
  // due when it is reserved in the frame, its ONU is eligible and its size
  // is not 0. The tables decide eligibility except for a dozing or sleeping
  // ONU outside its wake window, whose awake flag the model holds. The size
  // of a latency-critical window follows the last hint taken for its cutoff.
  // A due window must be granted at its size, at the start that its receive
  // position and the unchanged delay give, at the model's start and where
  // it was first granted.
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (expected == null || list.fallback || !env.scoreboard.expect_lists[list.port]) return;
    judge_windows(list.port, list_frame(list), list.grants, expected);
  endfunction

  // A frame whose complete list the model expects empty streams nothing, and
  // its windows are judged as those of a list with no entry
  virtual function void observe_empty(int unsigned port, longint tick, gdb_ref_list expected);
    grant_t none[$];
    if (expected.fallback) return;
    empty_judged[port]++;
    judge_windows(port, tick - env.framers[port].frame_words, none, expected);
  endfunction

  function void judge_windows(int unsigned port, longint frame_tick, grant_t grants[$],
                              gdb_ref_list expected);
    gdb_port_setup setup;
    int unsigned   frame;

    setup = env.setups[port];
    frame = expected.frame_count;
    foreach (setup.active.window[w]) begin
      window_entry_t window;
      standing_e     onu_standing;
      bit            reserved;
      bit            allowed;
      bit            due;
      int            found;
      int            modelled;
      int unsigned   onu;
      int unsigned   overhead;
      int unsigned   size;
      int unsigned   start;

      window = setup.active.window[w];
      if (!window.enable) continue;
      onu          = window.onu;
      onu_standing = standing(setup, onu, frame);
      reserved     = (frame & ((1 << window.period_log2) - 1)) == window.phase;
      allowed      = reserved && (onu_standing == ONU_ALWAYS || (onu_standing == ONU_IF_AWAKE &&
                                                                expected.view.onu_eligible[onu]));
      found        = find_window(grants, window.alloc);
      modelled     = find_window(expected.grants, window.alloc);
      overhead     = setup.overhead(onu);
      size         = window.size - overhead;
      if (window.kind == WINDOW_LC && hinted(port, frame_tick, window.alloc) < size)
        size = hinted(port, frame_tick, window.alloc);
      due          = allowed && size != 0;
      start        = window.start + overhead + setup.active.cfg.eqd_max - setup.live[onu].eqd;

      if (due && window.kind == WINDOW_FIXED) fixed_due[port]++;
      if (due && window.kind == WINDOW_LC) lc_due[port]++;

      // Model against the tables and the hints
      if (due && onu_standing == ONU_ALWAYS) begin
        check(modelled >= 0, $sformatf(
              "port %0d frame %0d: window %0d of allocation %0d is due and the model omits it",
              port,
              frame,
              w,
              window.alloc
              ));
      end
      if (modelled >= 0 && !due) begin
        fail($sformatf(
             {"port %0d frame %0d: the model grants window %0d, which is not due ",
              "(reserved %0d, ONU %0d, size %0d)"},
             port,
             frame,
             w,
             reserved,
             onu,
             size
             ));
      end

      // Block against the tables, the model and the first grant
      if (due && found < 0) begin
        missed++;
        fail($sformatf(
             "port %0d frame %0d: window %0d of allocation %0d missed", port, frame, w, window.alloc
             ));
      end else if (!due && found >= 0) begin
        unexpected++;
        fail($sformatf(
             {"port %0d frame %0d: window %0d of allocation %0d granted, not due ",
              "(reserved %0d, ONU %0d)"},
             port,
             frame,
             w,
             window.alloc,
             reserved,
             onu
             ));
      end else if (found >= 0) begin
        grant_t grant;
        grant = grants[found];
        if (first_start[port][w] < 0) first_start[port][w] = grant.start;
        if (grant.start != start || grant.start != first_start[port][w] ||
            (modelled >= 0 && grant.start != expected.grants[modelled].start)) begin
          moved++;
          fail($sformatf(
               "port %0d frame %0d: window %0d start %0d, first granted at %0d, model %0d, %0d due",
               port,
               frame,
               w,
               grant.start,
               first_start[port][w],
               modelled >= 0 ? int'(expected.grants[modelled].start) : -1,
               start
               ));
        end
        if (grant.size != size || (modelled >= 0 && grant.size != expected.grants[modelled].size))
        begin
          resized++;
          fail($sformatf(
               "port %0d frame %0d: window %0d granted %0d words, %0d due, model %0d",
               port,
               frame,
               w,
               grant.size,
               size,
               modelled >= 0 ? int'(expected.grants[modelled].size) : -1
               ));
        end
        if (grant.onu != onu) begin
          moved++;
          fail($sformatf(
               "port %0d frame %0d: window %0d granted to ONU %0d, not %0d",
               port,
               frame,
               w,
               grant.onu,
               onu
               ));
        end
      end
    end
    forget_hints(port, frame_tick);
  endfunction

  // Every frame from the arming on either streams a list that matches the
  // model, or streams nothing where the model's list is empty (specification,
  // section 11.2). A frame that streams nothing against a list with entries
  // fails in the scoreboard as it ends.
  function void check_frames(int unsigned port);
    longint streamed;
    longint matched;
    longint empty;
    longint missing;
    streamed = env.scoreboard.lists_seen[port];
    matched  = env.scoreboard.lists_matched[port];
    empty    = env.scoreboard.lists_empty[port];
    missing  = env.scoreboard.lists_missing[port];
    $display("%s", $sformatf(
             {"port %0d: %0d lists streamed and %0d matched, %0d frames with an empty list ",
              "and nothing streamed (%0d complete, judged window by window), %0d frames ",
              "missing their list, in a run of %0d frames"},
             port,
             streamed,
             matched,
             empty,
             empty_judged[port],
             missing,
             frames
             ));
    check(streamed + empty >= frames - 1, $sformatf(
          "port %0d: %0d lists streamed and %0d empty, at least %0d frames expected",
          port,
          streamed,
          empty,
          frames - 1
          ));
    check(matched == streamed, $sformatf(
          "port %0d: %0d of %0d lists matched the model", port, matched, streamed));
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function int unsigned windows_of(gdb_rand_port_config bank, alloc_role_e role);
    windows_of = 0;
    foreach (bank.tables.window[w]) begin
      if (bank.tables.window[w].enable && bank.role[bank.tables.window[w].alloc] == role)
        windows_of++;
    end
  endfunction

  // A legal bank with fixed, circuit-emulation and latency-critical windows
  // left after its repair, and a share of silent, rogue, dozing and
  // sleeping ONUs
  function gdb_rand_port_config draw(int unsigned port);
    for (int unsigned attempt = 0; attempt < DRAWS_MOST; attempt++) begin
      gdb_rand_port_config bank;
      bank                 = new(port);
      bank.fixed_least     = 1;
      bank.circuit_least   = 1;
      bank.lc_least        = 1;
      bank.discovery_least = 1;
      bank.silent_least    = 5;
      bank.rogue_least     = 2;
      bank.doze_least      = 5;
      bank.sleep_least     = 5;
      if (!bank.randomize()) begin
        fail($sformatf("port %0d: configuration not randomized", port));
        return null;
      end
      if (bank.expected_code == 0 && windows_of(bank, ROLE_FIXED) != 0 &&
          windows_of(bank, ROLE_CIRCUIT) != 0 && windows_of(bank, ROLE_LC) != 0)
        return bank;
    end
    fail($sformatf("port %0d: no legal bank with every kind of window in %0d draws", port,
                   DRAWS_MOST));
    return null;
  endfunction

  function string population_text(gdb_rand_port_config bank);
    int unsigned silent;
    int unsigned rogue;
    int unsigned asleep;
    int unsigned off;
    int unsigned unranged;
    silent   = 0;
    rogue    = 0;
    asleep   = 0;
    off      = 0;
    unranged = 0;
    for (int unsigned o = 0; o < bank.onus; o++) begin
      if (bank.behaviour[o] == ONU_SILENT) silent++;
      if (bank.behaviour[o] == ONU_ROGUE) rogue++;
      if (bank.live[o].power inside {POWER_DOZE, POWER_SLEEP}) asleep++;
      if (bank.live[o].power == POWER_OFF) off++;
      if (!bank.live[o].ranged) unranged++;
    end
    return $sformatf(
        {"%0d fixed, %0d circuit and %0d LC windows kept, %0d silent, %0d rogue, ",
         "%0d dozing or sleeping, %0d off and %0d unranged ONUs"},
        windows_of(bank, ROLE_FIXED),
        windows_of(bank, ROLE_CIRCUIT),
        windows_of(bank, ROLE_LC),
        silent,
        rogue,
        asleep,
        off,
        unranged
    );
  endfunction

  // Tables, commit, then the live state of every ONU of the bank
  task configure_port(int unsigned port);
    gdb_rand_port_config bank;
    gdb_port_setup       setup;
    commit_result_t      result;
    bit                  error;

    bank = draw(port);
    if (bank == null) return;
    setup = env.setups[port];
    bank.apply(setup, env.populations[port]);
    env.regs.write_tables(port);
    env.align_commit(port);
    env.regs.commit(port, 1, result);
    if (result.refused || !result.done || !result.passed) begin
      fail($sformatf(
           "%s: commit refused %0d, done %0d, passed %0d, code %0d entry %0d",
           bank.describe(),
           result.refused,
           result.done,
           result.passed,
           result.code,
           result.entry
           ));
      return;
    end

    // The live writes wait for the words that the copy held, as in the
    // random test
    env.wait_cycles(POST_COPY_CYCLES);
    for (int unsigned o = 0; o < bank.onus; o++) begin
      setup.live[o] = bank.live[o];
      env.regs.write_live(port, o, setup.live[o], error);
      if (error) fail($sformatf("port %0d: live state write of ONU %0d refused", port, o));
    end
    env.report_each_frame[port] = $urandom_range(3) != 0;
    env.seed_reports(port);
    configs[port] = bank;
    $display("%s", bank.describe());
    $display("port %0d: %s", port, population_text(bank));
  endtask

  task configure_ports();
    running = NUM_PORTS;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned port = p;
        begin
          configure_port(port);
          running--;
        end
      join_none
    end
    wait (running == 0);
    env.hints.hints_on = 1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.wait_frames(p, 2);
      env.scoreboard.expect_lists[p] = 1;
    end
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================

  // New traffic in every frame, the bank and the live state never change
  task run_port(int unsigned port);
    gdb_rand_traffic traffic;
    traffic = new();
    for (int unsigned f = 0; f < frames; f++) begin
      env.wait_frames(port, 1);
      if (!traffic.randomize()) fail("traffic not randomized");
      if (configs[port].tables.cfg.deadline > FRAME_WORDS - 3000) begin
        traffic.backpressure_pct = 0;
        traffic.stall_cycles = 0;
      end
      traffic.apply(env, port, configs[port]);
      if (port == 0) begin
        frames_done++;
        if (frames_done % 100 == 0) begin
          $display("[%0d] frame %0d of %0d, %0d checks passed, %0d failed", env.sys.edges_total,
                   frames_done, frames, tally.passed, tally.failed);
        end
      end
    end
  endtask

  virtual task body();
    longint fixed_total;
    longint lc_total;
    longint errors;
    string  target;

    fork
      watch_hints();
    join_none
    reset_and_wait();
    configure_ports();
    foreach (configs[p]) if (configs[p] == null) return;

    running = NUM_PORTS;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      fork
        automatic int unsigned port = p;
        begin
          run_port(port);
          running--;
        end
      join_none
    end
    wait (running == 0);

    fixed_total = 0;
    lc_total = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_frames(p);
      $display("port %0d: %0d fixed and %0d LC windows due over %0d frames", p, fixed_due[p],
               lc_due[p], frames);
      fixed_total += fixed_due[p];
      lc_total += lc_due[p];
    end
    check(fixed_total != 0, "no fixed window was due");
    check(lc_total != 0, "no latency-critical window was due");
    errors = missed + moved + resized + unexpected;
    $display("test_target_stability: %0d missed, %0d moved, %0d resized, %0d unexpected", missed,
             moved, resized, unexpected);
    target = $test$plusargs("STABILITY") ? "stability" : "test";
    report_figure($sformatf("fixed and LC grants missed or moved over %0d frames", frames), errors,
                  "grants", "0", errors == 0, target);
  endtask

endclass
