// =============================================================================
// test_random.svh : random banks, faulty commits and traffic on every port
// =============================================================================

class test_random extends gdb_test_base;

  localparam int unsigned COMMIT_SLOT = 10000;

  int unsigned         frames      = 4;
  int unsigned         faulty_pct  = 30;
  int unsigned         commit_pct  = 30;
  bit                  anywhere    = 1;  // requests of in-sync ports at any position
  int unsigned         ports_used;
  gdb_rand_port_config configs     [NUM_PORTS];
  gdb_ref_commit       rules;
  int unsigned         commits_passed;
  int unsigned         commits_rejected;
  int unsigned         running;

  function new();
    super.new("test_random");
    rules = new();
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("FAULTY_PCT=%d", faulty_pct));
    void'($value$plusargs("COMMIT_PCT=%d", commit_pct));
    if ($test$plusargs("COMMIT_ALIGNED")) anywhere = 0;
    watchdog_cycles = (2 * longint'(frames) + 30) * FRAME_WORDS;
    env.scoreboard.keep_lists = 4;

    // Frame starts of the ports apart or together
    ports_used = $urandom_range(3) == 0 ? $urandom_range(NUM_PORTS, 1) : NUM_PORTS;
    foreach (env.framers[p]) begin
      env.framers[p].phase = $urandom_range(1) ? 64 + $urandom_range(FRAME_WORDS - 1) : 64;
    end
  endfunction

  // ===========================================================================
  // Commits
  // ===========================================================================

  function gdb_rand_port_config draw(int unsigned port, int unsigned fault_share);
    gdb_rand_port_config bank;
    bank = new(port);
    bank.faulty_pct = fault_share;
    if (env.setups[port].active.cfg.enable) bank.keep_eqd_max = env.setups[port].active.cfg.eqd_max;
    if (!bank.randomize()) fail($sformatf("port %0d: configuration not randomized", port));
    return bank;
  endfunction

  // The outcome is predicted from the shadow bank and the live state that
  // the walk sees. A passed bank gets its live state written afterwards.
  task commit(int unsigned port, gdb_rand_port_config bank, bit any_position);
    gdb_port_setup  setup;
    commit_result_t result;
    int unsigned    code;
    int unsigned    entry;
    int unsigned    position;

    setup = env.setups[port];
    bank.apply(setup, env.populations[port]);
    code = rules.check(setup.shadow, setup.live, entry);
    env.regs.write_tables(port);

    // A third of the requests end their walk slot within four cycles of a
    // frame start strobe. The slot of a request made at position
    // FRAME_WORDS - COMMIT_SLOT + o ends about o + 5 cycles after the strobe.
    if (any_position && env.model.port[port].in_sync) begin
      position = $urandom_range(2) == 0 ? FRAME_WORDS - COMMIT_SLOT - 9 + $urandom_range(8) :
          $urandom_range(FRAME_WORDS - 1);
      env.wait_position(port, position);
    end else begin
      env.align_commit(port);
    end
    env.regs.commit(port, code == 0, result);
    note_commit(port, bank, code, entry, result);

    if (result.passed && code == 0) begin
      commits_passed++;
      for (int unsigned o = 0; o < bank.onus; o++) setup.live[o] = bank.live[o];
      env.regs.write_all_live(port);
      configs[port] = bank;
    end else begin
      commits_rejected++;
      setup.shadow = setup.active.copy();
      env.regs.write_tables(port);
    end
  endtask

  function void note_commit(int unsigned port, gdb_rand_port_config bank, int unsigned code,
                            int unsigned entry, commit_result_t result);
    string text;
    text = bank.describe();
    if (result.refused) begin
      fail($sformatf("%s: commit request refused", text));
    end else if (!result.done) begin
      fail($sformatf("%s: commit never completed", text));
    end else if (code == 0) begin
      check(result.passed, $sformatf(
            "%s: commit rejected with code %0d entry %0d", text, result.code, result.entry));
    end else begin
      check(!result.passed && result.code == code && result.entry == entry, $sformatf(
            "%s: commit state %0d code %0d entry %0d, check %0d entry %0d expected",
            text,
            result.state,
            result.code,
            result.entry,
            code,
            entry
            ));
    end
    $display("[%0d] %s, outcome %s", env.sys.edges_total, text,
             result.passed ? "passed" : $sformatf("rejected %0d/%0d", result.code, result.entry));
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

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
      if (f + 2 < frames && $urandom_range(99) < commit_pct) begin
        commit(port, draw(port, faulty_pct), anywhere);
      end
    end
  endtask

  virtual task body();
    reset_and_wait();

    // A faulty bank or two, then a legal one, on every port used
    for (int unsigned p = 0; p < ports_used; p++) begin
      while ($urandom_range(99) < faulty_pct / 2) commit(p, draw(p, 100), 0);
      configs[p] = null;
      for (int unsigned attempt = 0; attempt < 3 && configs[p] == null; attempt++) begin
        commit(p, draw(p, 0), 0);
      end
      if (configs[p] == null) begin
        fail($sformatf("port %0d: no legal bank was committed", p));
        return;
      end
      env.report_each_frame[p] = $urandom_range(3) != 0;
      env.seed_reports(p);
      $display("port %0d: %s", p, configs[p].describe());
    end
    env.hints.hints_on = 1;
    for (int unsigned p = 0; p < ports_used; p++) begin
      env.wait_frames(p, 2);
      env.scoreboard.expect_lists[p] = 1;
    end

    running = ports_used;
    for (int unsigned p = 0; p < ports_used; p++) begin
      fork
        automatic int unsigned port = p;
        begin
          run_port(port);
          running--;
        end
      join_none
    end
    wait (running == 0);

    // Frames whose list is empty publish nothing
    for (int unsigned p = 0; p < ports_used; p++) begin
      check(env.scoreboard.lists_seen[p] + env.scoreboard.lists_empty[p] >= frames - 1, $sformatf(
            "port %0d: %0d lists and %0d empty frames seen, at least %0d expected",
            p,
            env.scoreboard.lists_seen[p],
            env.scoreboard.lists_empty[p],
            frames - 1
            ));
      check(env.scoreboard.lists_matched[p] == env.scoreboard.lists_seen[p], $sformatf(
            "port %0d: %0d of %0d lists matched the model",
            p,
            env.scoreboard.lists_matched[p],
            env.scoreboard.lists_seen[p]
            ));
    end
    $display("test_random: %0d ports, %0d commits passed, %0d rejected", ports_used,
             commits_passed, commits_rejected);
  endtask

endclass
