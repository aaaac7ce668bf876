// =============================================================================
// test_random.svh : random banks, faulty commits and traffic on every port
// =============================================================================

class test_random extends gdb_test_base;

  localparam int unsigned COMMIT_SLOT = 10000;
  localparam int unsigned SWEEP_WAITS = 512;
  localparam int unsigned SOLVER_IDLE_CYCLES = 1000;
  localparam int unsigned RANGING_QUEUE_DEPTH = 8;
  localparam int unsigned EQD_FIELD_MOST = (1 << 17) - 1;
  localparam int unsigned RANGING_VALUE_MOST = (1 << 24) - 1;
  localparam logic [15:0] CHECKED_EVENTS = 16'h40C0;  // ranging done, failed, fallback

  // Runs this short draw discovery periods of one or two frames and
  // ranging time-outs of at most two, and send commands more often, so that
  // rangings end within the run. They also try a missed deadline more
  // often, because most tries find another solve in the way.
  localparam int unsigned SHORT_RUN = 16;
  localparam int unsigned SHORT_RUN_RANGING_PCT = 50;
  localparam int unsigned SHORT_RUN_STALL_PCT = 20;

  int unsigned         frames                        = 4;
  int unsigned         faulty_pct                    = 30;
  int unsigned         commit_pct                    = 30;
  int unsigned         ranging_pct                   = 25;
  int unsigned         live_pct                      = 30;
  int unsigned         stall_pct                     = 8;
  int unsigned         reset_pct                     = 8;
  bit                  anywhere                      = 1;  // requests of in-sync ports at any position
  int unsigned         ports_used;
  int unsigned         segments             [$];  // frames between resets
  gdb_rand_port_config configs              [NUM_PORTS];
  gdb_ref_commit       rules;
  int unsigned         running;
  int unsigned         frames_done;

  // Host accesses in flight, and the quiet time around a forced miss
  int unsigned         host_busy;
  bit                  stall_pending;
  longint              quiet_until;
  longint              outcomes_checked     [NUM_PORTS];

  // Tallies
  int unsigned         commits_passed;
  int unsigned         commits_rejected;
  int unsigned         commands_taken;
  int unsigned         commands_refused;
  int unsigned         outcomes_judged;
  int unsigned         outcome_kinds        [4];  // by the result's outcome field
  longint              ranging_done;
  longint              ranging_failed;
  int unsigned         live_written;
  int unsigned         live_refused;
  int unsigned         stalls;
  int unsigned         stalls_skipped;
  int unsigned         skipped_host;
  int unsigned         skipped_solver;
  int unsigned         skipped_unsure;
  int unsigned         stalls_together;
  int unsigned         missed_others;
  int unsigned         empty_fallbacks;
  int unsigned         event_checks;
  int unsigned         event_checks_skipped;

  function new();
    super.new("test_random");
    rules = new();
  endfunction

  virtual function void build();
    int unsigned length;

    void'($value$plusargs("FRAMES=%d", frames));
    void'($value$plusargs("FAULTY_PCT=%d", faulty_pct));
    void'($value$plusargs("COMMIT_PCT=%d", commit_pct));
    if (frames <= SHORT_RUN) begin
      ranging_pct = SHORT_RUN_RANGING_PCT;
      stall_pct   = SHORT_RUN_STALL_PCT;
    end
    void'($value$plusargs("RANGING_PCT=%d", ranging_pct));
    void'($value$plusargs("LIVE_PCT=%d", live_pct));
    void'($value$plusargs("RESET_PCT=%d", reset_pct));
    void'($value$plusargs("STALL_PCT=%d", stall_pct));
    if ($test$plusargs("COMMIT_ALIGNED")) anywhere = 0;
    env.scoreboard.keep_lists = 4;

    // Frame starts of the ports apart or together
    ports_used = $urandom_range(3) == 0 ? $urandom_range(NUM_PORTS, 1) : NUM_PORTS;
    foreach (env.framers[p]) begin
      env.framers[p].phase = $urandom_range(1) ? 64 + $urandom_range(FRAME_WORDS - 1) : 64;
    end

    // Resets cut the run into segments, each configured afresh, with at
    // most one reset in every four frames
    length = 0;
    for (int unsigned f = 0; f < frames; f++) begin
      length++;
      if (f + 1 < frames && segments.size() < frames / 4 && $urandom_range(99) < reset_pct) begin
        segments.push_back(length);
        length = 0;
      end
    end
    segments.push_back(length);
    watchdog_cycles = (3 * longint'(frames) + 30 + 8 * segments.size()) * FRAME_WORDS;

    // The model says which lists are fallbacks, and every list is compared
    if (stall_pct != 0) foreach (env.scoreboard.fallback_allowed[p]) env.scoreboard.fallback_allowed[p] = 1;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // No host access may start while a forced miss is pending, or while a
  // fallback list that it caused can still stream, because a live-state
  // write that lands in a fallback stream changes entries not yet read.
  function bit quiet();
    return stall_pending || env.sys.edges_total < quiet_until;
  endfunction

  function int unsigned position_now(int unsigned port);
    return int'(env.framers[port].position_at(env.sys.edges_total));
  endfunction

  // A position ahead in the current frame, or -1 when little is left. A
  // frame sync has just been driven when the position reads near the end.
  function int later_position(int unsigned port);
    int unsigned now;
    now = position_now(port);
    if (now + 64 >= FRAME_WORDS) now = 0;
    if (now + 64 >= FRAME_WORDS - 16) return -1;
    return $urandom_range(FRAME_WORDS - 16, now + 16);
  endfunction

  function longint ranging_outcomes(int unsigned port);
    return env.model.expected_event_total(port, EVENT_RANGING_DONE) +
        env.model.expected_event_total(port, EVENT_RANGING_FAILED);
  endfunction

  // The ONU is queued for ranging or being ranged
  function bit ranging_busy(int unsigned port, int unsigned onu);
    if (env.model.port[port].ranging_active && env.model.port[port].ranging_onu == onu) return 1;
    foreach (env.model.port[port].ranging_queue[i]) begin
      if (env.model.port[port].ranging_queue[i] == onu) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Commits
  // ===========================================================================

  virtual function gdb_rand_port_config draw(int unsigned port, int unsigned fault_share);
    gdb_rand_port_config bank;
    bank = new(port);
    bank.faulty_pct = fault_share;
    if (env.setups[port].active.cfg.enable) bank.keep_eqd_max = env.setups[port].active.cfg.eqd_max;
    if (frames <= SHORT_RUN && ranging_pct != 0) begin
      bank.discovery_least      = 1;
      bank.discovery_most       = 2;
      bank.ranging_timeout_most = 2;
    end
    if (!bank.randomize()) fail($sformatf("port %0d: configuration not randomized", port));
    return bank;
  endfunction

  // The outcome is predicted from the shadow bank and the live state that
  // the walk sees, which ranging and live writes may have changed. A passed
  // bank gets its live state written afterwards, except on ONUs queued for
  // ranging or being ranged.
  task commit(int unsigned port, gdb_rand_port_config bank, bit any_position);
    gdb_port_setup  setup;
    commit_result_t result;
    int unsigned    code;
    int unsigned    entry;
    int unsigned    position;
    bit             error;

    setup = env.setups[port];
    foreach (setup.live[o]) setup.live[o] = env.model.port[port].live[o];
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

      // The live state is written at once, so a power write can meet the
      // wake of a report held through the copy. The awake flag is then read
      // once the wake can no longer come.
      for (int unsigned o = 0; o < bank.onus; o++) setup.live[o] = bank.live[o];
      for (int unsigned o = 0; o < setup.onus_used; o++) begin
        if (ranging_busy(port, o)) continue;
        env.regs.write_live(port, o, setup.live[o], error);
        if (error) fail($sformatf("port %0d: live state write of ONU %0d refused", port, o));
        else env.regs.settle_awake(port, o, env.apb.last_edge);
      end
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

  // A faulty bank or two, then a legal one, on every port used, and lists
  // expected from the second frame on. The ports are configured side by
  // side.
  task configure_port(int unsigned port);
    while ($urandom_range(99) < faulty_pct / 2) commit(port, draw(port, 100), 0);
    configs[port] = null;
    for (int unsigned attempt = 0; attempt < 3 && configs[port] == null; attempt++) begin
      commit(port, draw(port, 0), 0);
    end
    if (configs[port] == null) begin
      fail($sformatf("port %0d: no legal bank was committed", port));
      return;
    end
    env.report_each_frame[port] = $urandom_range(3) != 0;
    env.seed_reports(port);
    $display("port %0d: %s", port, configs[port].describe());
  endtask

  task configure_ports();
    running = ports_used;
    for (int unsigned p = 0; p < ports_used; p++) begin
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
    for (int unsigned p = 0; p < ports_used; p++) begin
      env.wait_frames(p, 2);
      env.scoreboard.expect_lists[p] = 1;
    end
  endtask

  // ===========================================================================
  // Live state and ranging
  // ===========================================================================

  // One write of the delay word or the power word of an ONU that no ranging
  // touches, read back against the model. Delays above EQD_LIMIT must be
  // refused.
  task live_write(int unsigned port);
    onu_live_t   live;
    onu_live_t   expected;
    longint      limit;
    int unsigned onu;
    int unsigned eqd;
    bit          error;
    bit          read_error;

    onu = $urandom_range(configs[port].onus - 1);
    if (ranging_busy(port, onu)) return;
    if ($urandom_range(1)) begin
      limit = env.model.eqd_limit(port);
      eqd = ($urandom_range(99) < 85 || limit >= EQD_FIELD_MOST) ? $urandom_range(int'(limit)) :
          $urandom_range(EQD_FIELD_MOST, int'(limit) + 1);
      env.regs.write_live_delay(port, onu, eqd, $urandom_range(9) != 0, error);
      check(error == (eqd > limit), $sformatf(
            "port %0d: delay %0d of ONU %0d against EQD_LIMIT %0d answered with PSLVERR %0d",
            port,
            eqd,
            onu,
            limit,
            error
            ));
      if (error) live_refused++;
    end else begin
      env.regs.write_live_power(port, onu, power_state_e'($urandom_range(3)), $urandom_range(1),
                                $urandom_range(1), error);
      check(!error, $sformatf("port %0d: power write of ONU %0d refused", port, onu));
      if (!error) env.regs.settle_awake(port, onu, env.apb.last_edge);
    end
    live_written++;

    env.regs.read_live(port, onu, live, read_error);
    expected = env.model.port[port].live[onu];
    check(!read_error && live.eqd == expected.eqd && live.ranged == expected.ranged &&
          live.power == expected.power && live.mgmt_req == expected.mgmt_req, $sformatf(
          "port %0d: ONU %0d live state %h after a write, model %h", port, onu, live, expected));
  endtask

  task live_writes(int unsigned port);
    int position;
    host_busy++;
    repeat ($urandom_range(4, 1)) begin
      position = later_position(port);
      if (position < 0) break;
      env.wait_position(port, position);
      if (quiet()) break;
      live_write(port);
    end
    host_busy--;
  endtask

  // A command for a random ONU, whose receiver then answers in range, out of
  // range or not at all. A port without discovery frames never takes its
  // commands, so only there is a full queue certain to refuse one.
  task ranging_command(int unsigned port);
    port_cfg_t   cfg;
    int unsigned queued;
    int unsigned onu;
    int unsigned roll;
    longint      limit;
    int          position;
    bit          full;
    bit          error;

    cfg = env.setups[port].active.cfg;
    queued = env.model.port[port].ranging_queue.size();
    full = queued >= RANGING_QUEUE_DEPTH;
    if (cfg.discovery_period != 0 && queued + 1 >= RANGING_QUEUE_DEPTH) return;

    onu = $urandom_range(configs[port].onus - 1);
    limit = env.model.eqd_limit(port);
    roll = $urandom_range(99);
    env.receivers[port].ranging_mute[onu] = roll >= 80;
    if (roll < 55 || limit >= RANGING_VALUE_MOST) begin
      env.receivers[port].ranging_delay[onu] = $urandom_range(int'(limit));
    end else if (roll < 70) begin
      env.receivers[port].ranging_delay[onu] = $urandom_range(int'(limit) + 1000, int'(limit) + 1);
    end else begin
      env.receivers[port].ranging_delay[onu] = $urandom_range(RANGING_VALUE_MOST, int'(limit) + 1);
    end

    position = later_position(port);
    if (position < 0) return;
    env.wait_position(port, position);
    if (quiet()) return;
    host_busy++;
    env.regs.range_onu(port, onu, error);
    host_busy--;
    check(error == full, $sformatf(
          "port %0d: ranging command for ONU %0d with %0d queued answered with PSLVERR %0d",
          port,
          onu,
          queued,
          error
          ));
    if (error) commands_refused++;
    else commands_taken++;
  endtask

  // ===========================================================================
  // Missed deadlines
  // ===========================================================================

  // A held solve must not delay a ranging result into a fallback stream, so
  // no port may be ranging, and only the stalled port may hold commands
  // that a discovery frame could take.
  function bit may_stall(int unsigned port);
    if (host_busy != 0) return 0;
    for (int unsigned q = 0; q < ports_used; q++) begin
      if (env.model.port[q].ranging_active) return 0;
      if (q != port && env.model.port[q].ranging_queue.size() != 0 &&
          env.setups[q].active.cfg.discovery_period != 0)
        return 0;
    end
    return 1;
  endfunction

  // Other ports whose solves a hold of the given length from the port's
  // cutoff delays. Such a solve misses its deadline when the deadline falls
  // inside the hold, and completes when it falls 6,000 cycles or more after
  // the hold, the budget of four queued solves. In between the model cannot
  // tell which, so no such hold is made, and -1 is returned. Otherwise the
  // ports that miss with it are marked, and their number returned.
  //
  // The held solve must also find the solver idle for some time, or -2 is
  // returned. The model delays a solve of another port that is still
  // running by the whole hold, even when its records all went out before
  // the hold, so it would take that solve as late.
  function int others_missing(int unsigned port, longint hold_cycles,
                              output bit missing[NUM_PORTS]);
    gdb_ref_build item;
    port_cfg_t    cfg;
    longint       hold_end;
    longint       cutoff_tick;
    longint       deadline_tick;
    int           count;
    foreach (missing[q]) missing[q] = 0;
    if (env.model.solver_free + SOLVER_IDLE_CYCLES >= env.sys.edge_now()) return -2;
    hold_end = env.sys.edges_total + 1 + hold_cycles;
    count = 0;
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      if (q == port || !env.setups[q].active.cfg.enable) continue;
      cfg = env.setups[q].active.cfg;
      item = env.model.build[q];
      cutoff_tick = env.position_tick(q, cfg.cutoff);
      if (cutoff_tick <= env.sys.edges_total) cutoff_tick += FRAME_WORDS;
      if (item != null && item.has_solve && !item.written_back && !item.abandoned &&
          !item.resolved) begin
        deadline_tick = env.position_tick(q, cfg.deadline);
        if (deadline_tick <= env.sys.edges_total) deadline_tick += FRAME_WORDS;
      end else if (cutoff_tick < hold_end) begin
        deadline_tick = cutoff_tick + cfg.deadline - cfg.cutoff;
      end else begin
        continue;
      end
      if (deadline_tick < hold_end) begin
        missing[q] = 1;
        count++;
      end else if (deadline_tick <= hold_end + 6000) begin
        return -1;
      end
    end
    return count;
  endfunction

  // A hold that also covers the next deadline of another port, whose solve
  // then misses together with the port's own, or the given hold when no
  // other deadline can be reached before the port's next cutoff
  function longint covering_hold(int unsigned port, longint hold_cycles);
    port_cfg_t   cfg;
    longint      cutoff_tick;
    longint      reach;
    int unsigned candidates[$];
    longint      lengths   [$];
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      if (q == port || !env.setups[q].active.cfg.enable) continue;
      cfg = env.setups[q].active.cfg;
      cutoff_tick = env.position_tick(q, cfg.cutoff);
      if (cutoff_tick <= env.sys.edges_total) cutoff_tick += FRAME_WORDS;
      reach = cutoff_tick + cfg.deadline - cfg.cutoff - env.sys.edges_total + 64 +
          $urandom_range(200);
      if (reach > hold_cycles && reach < FRAME_WORDS - 400) begin
        candidates.push_back(q);
        lengths.push_back(reach);
      end
    end
    if (candidates.size() == 0) return hold_cycles;
    return lengths[$urandom_range(candidates.size() - 1)];
  endfunction

  // The held solve and every solve that misses with it published a
  // fallback in the model, which counts the empty ones
  function void check_held_fallback(int unsigned port, bit missing[NUM_PORTS]);
    gdb_ref_build item;
    for (int unsigned q = 0; q < NUM_PORTS; q++) begin
      if (q != port && !missing[q]) continue;
      item = env.model.build[q];
      check(item != null && item.deadline_seen && item.resolved && item.published_fallback,
            $sformatf("port %0d: the model published no fallback for a held solve", q));
      if (item != null && item.fallback_list != null && item.fallback_list.grants.size() == 0) begin
        empty_fallbacks++;
      end
    end
  endfunction

  // The solver's records are held from the port's cutoff to past its
  // deadline, and in half of the tries to past the deadline of another port
  task force_missed_deadline(int unsigned port);
    port_cfg_t cfg;
    longint    hold_cycles;
    longint    longer;
    bit        missing     [NUM_PORTS];
    int        together;
    cfg = env.setups[port].active.cfg;
    hold_cycles = cfg.deadline - cfg.cutoff + 64 + $urandom_range(200);
    stall_pending = 1;
    env.wait_position(port, cfg.cutoff - 1);
    together = -1;
    if ($urandom_range(1)) begin
      longer = covering_hold(port, hold_cycles);
      if (longer != hold_cycles) begin
        together = others_missing(port, longer, missing);
        if (together > 0) hold_cycles = longer;
      end
    end
    if (together <= 0) together = others_missing(port, hold_cycles, missing);
    if (may_stall(port) && together >= 0) begin
      $display("[%0d] port %0d: solve held from the cutoff past the deadline, %0d cycles, %0d %s",
               env.sys.edges_total, port, hold_cycles, together,
               together == 1 ? "other port misses" : "other ports miss");
      stall_solve(port, hold_cycles);
      check_held_fallback(port, missing);
      quiet_until = env.sys.edges_total + FRAME_WORDS / 2;
      stalls++;
      if (together > 0) stalls_together++;
      missed_others += together;
    end else begin
      stalls_skipped++;
      if (!may_stall(port)) skipped_host++;
      else if (together == -2) skipped_solver++;
      else skipped_unsure++;
    end
    stall_pending = 0;
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================

  task run_port(int unsigned port, int unsigned segment_frames);
    gdb_rand_traffic traffic;
    bit              judged;
    traffic = new();
    for (int unsigned f = 0; f < segment_frames; f++) begin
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

      if (ranging_outcomes(port) != outcomes_checked[port]) begin
        check_ranging_result(port, $sformatf("port %0d ranging outcome", port), judged);
        if (judged) begin
          outcome_kinds[env.model.expected_ranging_result(port)[25:24]]++;
          outcomes_judged += ranging_outcomes(port) - outcomes_checked[port];
          outcomes_checked[port] = ranging_outcomes(port);
        end
      end

      if (!quiet() && $urandom_range(99) < stall_pct) begin
        force_missed_deadline(port);
      end else begin
        if (!quiet() && $urandom_range(99) < live_pct) live_writes(port);
        if (!quiet() && $urandom_range(99) < ranging_pct) ranging_command(port);
      end

      if (f + 2 < segment_frames && !quiet() && $urandom_range(99) < commit_pct) begin
        host_busy++;
        commit(port, draw(port, faulty_pct), anywhere);
        host_busy--;
      end
    end
  endtask

  // Event counters of every port against the model, each read at the
  // position 2,000 words before its cutoff, far from its deadline and its
  // frame start. A port that is still ranging is skipped.
  task check_events();
    bit     done     [NUM_PORTS];
    longint next_tick;
    int     next_port;

    for (int unsigned p = 0; p < ports_used; p++) done[p] = 0;
    for (int unsigned round = 0; round < ports_used; round++) begin
      next_port = -1;
      for (int unsigned p = 0; p < ports_used; p++) begin
        longint tick;
        if (done[p]) continue;
        tick = env.position_tick(p, event_position(p));
        if (tick <= env.sys.edges_total) tick += FRAME_WORDS;
        if (next_port < 0 || tick < next_tick) begin
          next_port = p;
          next_tick = tick;
        end
      end
      done[next_port] = 1;
      env.wait_position(next_port, event_position(next_port));
      if (env.model.port[next_port].ranging_active) begin
        event_checks_skipped++;
        continue;
      end
      check_port_events(next_port, CHECKED_EVENTS, $sformatf("port %0d events", next_port));
      event_checks++;
    end
  endtask

  function int unsigned event_position(int unsigned port);
    int unsigned cutoff_position;
    cutoff_position = env.setups[port].active.cfg.cutoff;
    return cutoff_position > 2500 ? cutoff_position - 2000 : cutoff_position / 2;
  endfunction

  task run_segment(int unsigned segment_frames);
    longint published[NUM_PORTS];

    for (int unsigned p = 0; p < ports_used; p++) begin
      published[p] = env.scoreboard.lists_seen[p] + env.scoreboard.lists_empty[p];
    end
    running = ports_used;
    for (int unsigned p = 0; p < ports_used; p++) begin
      fork
        automatic int unsigned port = p;
        begin
          run_port(port, segment_frames);
          running--;
        end
      join_none
    end
    wait (running == 0);
    check_events();

    // Frames whose list is empty publish nothing
    for (int unsigned p = 0; p < ports_used; p++) begin
      longint frames_published;
      frames_published = env.scoreboard.lists_seen[p] + env.scoreboard.lists_empty[p] - published[p];
      check(frames_published >= segment_frames - 1, $sformatf(
            "port %0d: %0d lists or empty frames seen in %0d frames", p, frames_published,
            segment_frames));
    end
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset at a random point of the next frame, with traffic still flowing
  // and no host access in flight, then a read at its release in half of
  // the cases
  task reset_in_traffic();
    logic [31:0] data;
    bit          error;
    int unsigned waits;
    bit          read_at_release;

    env.wait_cycles($urandom_range(FRAME_WORDS - 1));
    count_rangings();
    env.hints.hints_on = 0;
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 0;
    read_at_release = $urandom_range(1);
    $display("[%0d] reset", env.sys.edges_total);
    env.reset($urandom_range(20, 1), read_at_release, 0, env.regs.BLOCK_ID, '0, data, error,
              waits);
    if (read_at_release) begin
      check(!error && data == env.regs.BLOCK_ID_VALUE && waits == SWEEP_WAITS, $sformatf(
            "read at reset release: data %h error %0d after %0d wait states", data, error, waits));
    end else begin
      env.regs.wait_ready();
    end
    stall_pending = 0;
    quiet_until = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) outcomes_checked[p] = ranging_outcomes(p);
  endtask

  virtual task body();
    reset_and_wait();
    foreach (segments[s]) begin
      if (s != 0) reset_in_traffic();
      configure_ports();
      for (int unsigned p = 0; p < ports_used; p++) if (configs[p] == null) return;
      run_segment(segments[s]);
    end

    count_rangings();
    for (int unsigned p = 0; p < ports_used; p++) begin
      check(env.scoreboard.lists_matched[p] == env.scoreboard.lists_seen[p], $sformatf(
            "port %0d: %0d of %0d lists matched the model",
            p,
            env.scoreboard.lists_matched[p],
            env.scoreboard.lists_seen[p]
            ));
    end
    $display("test_random: %0d ports, %0d frames, %0d resets, %0d commits passed, %0d rejected",
             ports_used, frames, segments.size() - 1, commits_passed, commits_rejected);
    $display("test_random: %0d ranging commands taken, %0d refused, %0d outcomes checked",
             commands_taken, commands_refused, outcomes_judged);
    $display("test_random: %0d rangings done and %0d failed in the model", ranging_done,
             ranging_failed);
    $display("test_random: last outcome at the checks %0d done, %0d out of range, %0d timed out",
             outcome_kinds[1], outcome_kinds[2], outcome_kinds[3]);
    $display("test_random: %0d live writes, %0d of them refused", live_written, live_refused);
    $display("test_random: %0d power writes in the window of a report wake",
             env.model.awake_open_writes);
    $display("test_random: %0d missed deadlines forced, %0d skipped, %0d fallback lists", stalls,
             stalls_skipped, fallback_lists());
    $display("test_random: %0d holds missed other ports too, %0d deadlines in all, %0d %s",
             stalls_together, missed_others, empty_fallbacks,
             "fallback lists of held solves empty");
    $display("test_random: holds skipped for host access or ranging %0d, %s %0d, %s %0d",
             skipped_host, "busy solver", skipped_solver, "deadline just after the hold",
             skipped_unsure);
    $display("test_random: %0d event checks, %0d skipped while ranging", event_checks,
             event_checks_skipped);
  endtask

  // The model's totals, which a reset clears
  function void count_rangings();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ranging_done += env.model.expected_event_total(p, EVENT_RANGING_DONE);
      ranging_failed += env.model.expected_event_total(p, EVENT_RANGING_FAILED);
    end
  endfunction

  function longint fallback_lists();
    fallback_lists = 0;
    foreach (env.scoreboard.fallbacks_seen[p]) fallback_lists += env.scoreboard.fallbacks_seen[p];
  endfunction

endclass
