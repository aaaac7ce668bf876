// =============================================================================
// test_swap_sweep_onu.svh : polls of a swap frame go to the new ONUs
// =============================================================================

// A bank that swaps in at a frame start moves half of the allocations due
// for a poll in that frame to other ONUs. The sweep of that frame waits for
// the port's SLA copy, so every allocation it links is polled under the ONU
// of the new bank in the list that follows. Moved allocations also get one
// report each, well before the frame start, around it, and well after it.
// A word that leaves the FIFO before the swap pulse links under the old ONU
// and the walk unlinks it, and a later one waits for the copy and links
// under the new ONU. The second phase resets the block and commits so that
// the slot ends shortly before a frame sync, and the first frame start
// after the reset falls inside the copy.
class test_swap_sweep_onu extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned BACKGROUND_ONUS = 8;
  localparam int unsigned ONUS = 24;

  // Allocations 64 to 127 never report demand. Group j of eight sits on
  // ONU 8 + j, and the new bank moves the even groups to ONU 16 + j.
  localparam int unsigned POLL_FIRST = 64;
  localparam int unsigned POLL_GROUPS = 8;
  localparam int unsigned GROUP_SIZE = 8;

  // Backlogged allocation that is linked when the bank moves it
  localparam int unsigned LINKED_ALLOC = 128;
  localparam int unsigned LINKED_OLD_ONU = 8;
  localparam int unsigned LINKED_NEW_ONU = 17;

  // Moved allocations with one report each: four taken 60 cycles before the
  // swap frame's sync, four 40 cycles after it on ONU 9 to 19, and sixteen
  // from 8 cycles before it on ONU 10 to 21
  localparam int unsigned EARLY_FIRST = 136;
  localparam int unsigned LATE_FIRST = 140;
  localparam int unsigned AROUND_FIRST = 144;
  localparam int unsigned REPORTED_LAST = 159;

  // Cycles from the swap at the end of the slot to the frame sync, and from
  // the start of the COMMIT write to the end of its slot
  localparam int unsigned SWAP_LEAD = 60;
  localparam int unsigned SLOT_CYCLES = 10_001;

  int unsigned phase;
  bit          watching;
  bit          target_pending;
  int unsigned sweep_count;
  int unsigned sweep_waits[2];
  int unsigned targets_checked[2];
  int unsigned polls_checked[2];
  int unsigned linked_alloc_lists;
  int unsigned linked_alloc_new_grants;
  bit          linked_before_swap;

  function new();
    super.new("test_swap_sweep_onu");
    watchdog_cycles = 26 * FRAME_WORDS;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  static function int unsigned bank_onu(int unsigned alloc, bit moved);
    int unsigned group;
    if (alloc == LINKED_ALLOC) return moved ? LINKED_NEW_ONU : LINKED_OLD_ONU;
    if (alloc >= EARLY_FIRST && alloc < AROUND_FIRST) return moved ? 19 : 9;
    if (alloc >= AROUND_FIRST && alloc <= REPORTED_LAST) return moved ? 21 : 10;
    group = (alloc - POLL_FIRST) / GROUP_SIZE;
    return (moved && group % 2 == 0) ? 16 + group : BACKGROUND_ONUS + group;
  endfunction

  static function bit poll_alloc(int unsigned alloc);
    return alloc >= POLL_FIRST && alloc < POLL_FIRST + POLL_GROUPS * GROUP_SIZE;
  endfunction

  static function bit watched(int unsigned alloc);
    return poll_alloc(alloc) || (alloc >= LINKED_ALLOC && alloc <= REPORTED_LAST);
  endfunction

  // Standard settings and a reporting population on ONUs 0 to 7, then the
  // poll allocations and the backlogged one
  function void build_bank(bit moved);
    gdb_port_setup setup;
    setup = env.setups[PORT];
    standard_settings(PORT);
    standard_population(PORT, BACKGROUND_ONUS, 2, 300);
    for (int unsigned o = BACKGROUND_ONUS; o < ONUS; o++) begin
      setup.set_onu(o, $urandom_range(PROFILES_PER_PORT - 1), $urandom_range(eqd_max));
    end
    for (int unsigned a = POLL_FIRST; a < POLL_FIRST + POLL_GROUPS * GROUP_SIZE; a++) begin
      setup.set_alloc(a, bank_onu(a, moved), 1, TIER_BEST_EFFORT, 1, 0, 0, 1024, 16384);
      env.populations[PORT].set_load(a, 0);
    end
    for (int unsigned a = EARLY_FIRST; a <= REPORTED_LAST; a++) begin
      setup.set_alloc(a, bank_onu(a, moved), 1, TIER_BEST_EFFORT, 1, 0, 0, 1024, 16384);
      env.populations[PORT].set_load(a, 0);
    end
    setup.set_alloc(LINKED_ALLOC, bank_onu(LINKED_ALLOC, moved), 1, TIER_BEST_EFFORT, 1, 0, 0, 16,
                    32);
    env.populations[PORT].set_load(LINKED_ALLOC, 1);
    env.populations[PORT].backlog[LINKED_ALLOC] = 50_000;
  endfunction

  // ===========================================================================
  // Lists
  // ===========================================================================

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != PORT) return;

    // Every grant of a watched allocation names the ONU of the solving bank
    if (expected != null) begin
      foreach (list.grants[i]) begin
        grant_t grant;
        grant = list.grants[i];
        if (grant.kind != GRANT_DYNAMIC || !watched(grant.alloc)) continue;
        check(grant.onu == expected.view.tables.sla[grant.alloc].onu, $sformatf(
              "frame %0d: allocation %0d granted under ONU %0d, its bank names ONU %0d",
              expected.frame_count,
              grant.alloc,
              grant.onu,
              expected.view.tables.sla[grant.alloc].onu
              ));
      end
    end

    if (target_pending) begin
      target_pending = 0;
      check_target(list);
    end else if (phase == 0 && targets_checked[0] != 0) begin
      linked_alloc_lists++;
      foreach (list.grants[i]) begin
        if (list.grants[i].alloc == LINKED_ALLOC && list.grants[i].onu == LINKED_NEW_ONU) begin
          linked_alloc_new_grants++;
        end
      end
    end
  endfunction

  // The list solved in the swap frame, judged from the specification alone:
  // each due poll allocation has one poll of report_words under its new ONU
  function void check_target(gdb_grant_list list);
    int unsigned frame_count;
    int unsigned due_phase;
    frame_count = (sweep_count + 1) & 16'hFFFF;
    due_phase = sweep_count % (1 << env.setups[PORT].active.cfg.poll_log2);
    targets_checked[phase]++;
    check(!list.fallback, $sformatf("phase %0d: the swap frame's list is a fallback", phase));
    check(list.frame_tag() == frame_count % 16, $sformatf(
          "phase %0d: list after the swap frame has tag %0d, frame %0d expected",
          phase,
          list.frame_tag(),
          frame_count
          ));

    for (int unsigned a = POLL_FIRST; a < POLL_FIRST + POLL_GROUPS * GROUP_SIZE; a++) begin
      int unsigned polls;
      int unsigned others;
      if (a % (1 << env.setups[PORT].active.cfg.poll_log2) != due_phase) continue;
      polls  = 0;
      others = 0;
      foreach (list.grants[i]) begin
        grant_t grant;
        grant = list.grants[i];
        if (grant.alloc != a) continue;
        if (grant.kind == GRANT_DYNAMIC && grant.onu == bank_onu(a, 1) && grant.report &&
            grant.size == env.setups[PORT].active.cfg.report_words) begin
          polls++;
        end else begin
          others++;
        end
      end
      polls_checked[phase]++;
      check(polls == 1 && others == 0, $sformatf(
            "phase %0d frame %0d: allocation %0d has %0d polls under ONU %0d and %0d other grants",
            phase,
            frame_count,
            a,
            polls,
            bank_onu(a, 1),
            others
            ));
    end

    // The walk finds the backlogged allocation and the early reported ones
    // under their old ONUs. The late reported ones wait for the copy, and
    // are granted unless the poll of the frame before still held them
    // linked under the old ONU.
    if (phase == 0) begin
      for (int unsigned a = LINKED_ALLOC; a < AROUND_FIRST; a++) begin
        int unsigned grants;
        bit          late;
        if (a > LINKED_ALLOC && a < EARLY_FIRST) continue;
        late = a >= LATE_FIRST &&
            a % (1 << env.setups[PORT].active.cfg.poll_log2) !=
            ((sweep_count - 1) & 16'hFFFF) % (1 << env.setups[PORT].active.cfg.poll_log2);
        grants = 0;
        foreach (list.grants[i]) begin
          if (list.grants[i].alloc != a) continue;
          if (late && list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].onu == bank_onu(a, 1))
          begin
            grants++;
          end else begin
            grants += 2;
          end
        end
        check(grants == int'(late), $sformatf(
              "frame %0d: allocation %0d, %s, %0s",
              frame_count,
              a,
              late ? "reported after the frame start" : "linked under its old ONU at the swap",
              late ? $sformatf("expected one grant under ONU %0d", bank_onu(a, 1)) :
                  "granted although the walk unlinks it"
              ));
      end
    end
  endfunction

  // ===========================================================================
  // Threads
  // ===========================================================================

  // A sweep that waits for the copy marks the next list as the one to judge
  task watch_sweeps();
    bit waiting;
    bit now_waiting;
    waiting = 0;
    forever begin
      @(posedge env.sys.i_clk);
      now_waiting = env.model.port[PORT].copying && env.model.port[PORT].sweep_pending();
      if (watching && now_waiting && !waiting) begin
        sweep_waits[phase]++;
        sweep_count = env.model.port[PORT].count;
        target_pending = 1;
        linked_before_swap = 0;
        for (int unsigned a = POLL_FIRST; a < POLL_FIRST + POLL_GROUPS * GROUP_SIZE; a++) begin
          if (a % (1 << env.setups[PORT].shadow.cfg.poll_log2) ==
              sweep_count % (1 << env.setups[PORT].shadow.cfg.poll_log2) &&
              env.model.port[PORT].linked[a]) begin
            linked_before_swap = 1;
          end
        end
      end
      waiting = now_waiting;
    end
  endtask

  // One report each for the moved allocations, once the commit is made
  task reports_of_moved();
    longint             sync_tick;
    logic   [TAG_W-1:0] tag;
    while (env.model.port[PORT].pending == null) @(posedge env.sys.i_clk);
    sync_tick = env.framers[PORT].frame_of(env.sys.edges_total) + FRAME_WORDS;
    while (env.sys.edges_total < sync_tick - 70) @(posedge env.sys.i_clk);
    tag = TAG_W'(env.model.superframe(PORT));
    for (int unsigned a = EARLY_FIRST; a < LATE_FIRST; a++) begin
      env.framers[PORT].queue_report(a, 100, tag, sync_tick - 60);
    end
    for (int unsigned a = AROUND_FIRST; a <= REPORTED_LAST; a++) begin
      env.framers[PORT].queue_report(a, 100, tag, sync_tick - 8 + (a - AROUND_FIRST));
    end
    for (int unsigned a = LATE_FIRST; a < AROUND_FIRST; a++) begin
      env.framers[PORT].queue_report(a, 100, tag, sync_tick + 40);
    end
  endtask

  // Reports that run over every frame start, applied on either side of it
  task reports_at_frame_start();
    forever begin
      env.wait_position(PORT, FRAME_WORDS - 14);
      env.seed_reports(PORT);
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // In-sync port: the commit swaps at the next frame start
  task swap_in_sync();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[PORT];
    reset_and_wait();
    build_bank(0);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    env.report_offset = 2;
    env.report_each_frame[PORT] = 1;
    fork
      reports_at_frame_start();
    join_none
    arm_lists(PORT);
    env.wait_frames(PORT, 2);

    for (int unsigned a = POLL_FIRST; a <= REPORTED_LAST; a++) begin
      if (!watched(a)) continue;
      setup.shadow.sla[a].onu = ONU_W'(bank_onu(a, 1));
      env.regs.write_sla(PORT, a);
    end
    watching = 1;
    fork
      reports_of_moved();
    join_none
    env.commit(PORT, 1, result);
    check(result.passed, $sformatf(
          "phase 0: commit not passed, code %0d entry %0d", result.code, result.entry));
    env.wait_frames(PORT, 4);
    watching = 0;
    check(!linked_before_swap, "phase 0: a due poll allocation was linked before the swap");
  endtask

  // Port out of sync after reset: the swap comes at the end of the slot,
  // SWAP_LEAD cycles before the frame sync that the port then acquires
  task swap_after_reset();
    commit_result_t result;
    longint         sync_tick;
    logic   [TAG_W-1:0] tag;

    phase = 1;
    env.scoreboard.expect_lists[PORT] = 0;
    env.report_each_frame[PORT] = 0;
    env.reset_plain();
    env.regs.wait_ready();
    build_bank(1);
    env.regs.write_tables(PORT);

    sync_tick = env.framers[PORT].frame_of(env.sys.edges_total) + FRAME_WORDS;
    while (sync_tick - env.sys.edges_total < SLOT_CYCLES + SWAP_LEAD + 100) begin
      sync_tick += FRAME_WORDS;
    end
    while (env.sys.edges_total < sync_tick - SLOT_CYCLES - SWAP_LEAD) @(posedge env.sys.i_clk);

    // Reports of the background allocations from eight cycles before the
    // frame sync on
    tag = TAG_W'(env.model.superframe(PORT));
    for (int unsigned a = 0; a < 2 * BACKGROUND_ONUS; a++) begin
      env.framers[PORT].queue_report(a, 100, tag, sync_tick - 8 + a);
    end
    watching = 1;
    env.regs.commit(PORT, 1, result);
    check(result.passed, $sformatf(
          "phase 1: commit not passed, code %0d entry %0d", result.code, result.entry));
    env.regs.write_all_live(PORT);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 2);
    watching = 0;
  endtask

  virtual task body();
    fork
      watch_sweeps();
    join_none
    swap_in_sync();
    swap_after_reset();

    check(sweep_waits[0] == 1 && targets_checked[0] == 1, $sformatf(
          "phase 0: %0d sweeps waited for the copy, %0d lists judged, 1 each expected",
          sweep_waits[0],
          targets_checked[0]
          ));
    check(sweep_waits[1] == 1 && targets_checked[1] == 1, $sformatf(
          "phase 1: %0d sweeps waited for the copy, %0d lists judged, 1 each expected",
          sweep_waits[1],
          targets_checked[1]
          ));
    check(polls_checked[0] == POLL_GROUPS && polls_checked[1] == POLL_GROUPS, $sformatf(
          "%0d and %0d due poll allocations judged, %0d each expected",
          polls_checked[0],
          polls_checked[1],
          POLL_GROUPS
          ));
    check(linked_alloc_lists >= 2 && linked_alloc_new_grants != 0, $sformatf(
          "allocation %0d granted under ONU %0d in %0d of %0d lists after the swap frame",
          LINKED_ALLOC,
          LINKED_NEW_ONU,
          linked_alloc_new_grants,
          linked_alloc_lists
          ));
    check(env.scoreboard.lists_matched[PORT] == env.scoreboard.lists_seen[PORT], $sformatf(
          "port %0d: %0d of %0d lists matched the model",
          PORT,
          env.scoreboard.lists_matched[PORT],
          env.scoreboard.lists_seen[PORT]
          ));
    check(env.scoreboard.lists_seen[PORT] >= 8, $sformatf(
          "port %0d: %0d lists seen, at least 8 expected", PORT, env.scoreboard.lists_seen[PORT]));
  endtask

endclass
