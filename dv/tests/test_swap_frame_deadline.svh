// =============================================================================
// test_swap_frame_deadline.svh : four full solves in a frame where every port swaps
// =============================================================================

// Four aligned ports swap their banks at one frame start s, and the first
// port to solve copies last, so its copy ends about 2,057 cycles after s.
// Check 1 must reject every cutoff that this copy can reach, and at the
// smallest legal cutoff and gap the four full solves must still complete
// before their deadlines.
class test_swap_frame_deadline extends gdb_test_base;

  localparam int unsigned CUTOFF_LEAST = gdb_ref_commit::CUTOFF_MIN;
  localparam int unsigned SOLVE_GAP = gdb_ref_commit::CUTOFF_GAP;
  localparam int unsigned SLOT_CYCLES = 10000;
  localparam int unsigned ONUS = 64;
  localparam int unsigned ALLOCS_LEAST = 260;
  localparam int unsigned BACKLOG = 40000;
  localparam int unsigned ARRIVALS = 100;
  localparam int unsigned REPORT_SPAN = 1200;
  localparam int unsigned BUSY_POLL_MARGIN = 200;
  localparam int unsigned WINDOWS = 4;

  // The first slot ends 5,001 cycles into the next frame and the fourth
  // 3,879 cycles before the frame start after it, so all four swap there
  localparam int unsigned REQUEST_POSITION = FRAME_WORDS - 5000;

  // Bring-up order, so that port 0 copies last
  int unsigned bring_up_order   [NUM_PORTS] = '{1, 2, 3, 0};
  int unsigned allocs           [NUM_PORTS];
  longint      swap_start;
  int unsigned swap_work        [NUM_PORTS];
  int unsigned swap_tag         [NUM_PORTS];
  bit          swap_list_seen   [NUM_PORTS];
  longint      worst_swap;
  longint      worst_plain;

  function new();
    super.new("test_swap_frame_deadline");
    cutoff   = CUTOFF_LEAST;
    deadline = CUTOFF_LEAST + SOLVE_GAP;
    eqd_max  = 1500;
  endfunction

  virtual function void build();
    watchdog_cycles = 26 * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
    env.report_offset = FRAME_WORDS - REPORT_SPAN;
    swap_start = -1;
  endfunction

  // Allocations with a dynamic grant in the list published at the deadline
  // of the swap frame, one for each work entry
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    bit granted[int unsigned];
    if (swap_start < 0 || list.fallback) return;
    if (list.first_tick <= swap_start || list.first_tick > swap_start + FRAME_WORDS) return;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC) granted[list.grants[i].alloc] = 1;
    end
    swap_list_seen[list.port] = 1;
    swap_work[list.port]      = granted.num();
    swap_tag[list.port]       = list.frame_tag();
  endfunction

  // Work entries left to extra-only allocations in a frame (specification,
  // section 8.3.1). The windows are apart, so each reserved one is a split
  // point, and window 2 is reserved in even frames only.
  function int unsigned work_entries(int unsigned tag);
    return GRANTS_PER_LIST - WINDOWS - (tag % 2 == 0 ? WINDOWS : WINDOWS - 1);
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function void swap_settings(int unsigned port);
    gdb_port_setup setup;
    setup = env.setups[port];
    standard_settings(port);
    setup.shadow.cfg.poll_log2         = 15;
    setup.shadow.cfg.assured_poll_log2 = 0;
    setup.shadow.cfg.poll_slots        = 0;
    setup.shadow.cfg.stale_frames      = 3;
    setup.shadow.cfg.min_grant         = 4;
    setup.shadow.cfg.report_words      = 2;
    setup.shadow.cfg.mgmt_words        = 3;
    setup.set_profile(0, 4, 6, 2);
    setup.set_profile(1, 8, 10, 4);
    setup.set_profile(2, 2, 3, 1);
    setup.set_profile(3, 16, 20, 8);
  endfunction

  // Window owners 1 to 4 take the payload that fills their window
  function void window_owner(int unsigned port, int unsigned index, window_kind_e kind,
                             int unsigned start, int unsigned size, int unsigned period_log2);
    gdb_port_setup setup;
    int unsigned   alloc;
    int unsigned   onu;
    int unsigned   overhead;
    setup    = env.setups[port];
    alloc    = index + 1;
    onu      = alloc % ONUS;
    overhead = profile_overhead(setup.shadow.profile[setup.shadow.onu[onu].profile]);
    setup.set_alloc(alloc, onu, 0, TIER_NONE, 0, 0, 0, 0, 0, size - overhead);
    setup.set_window(index, kind, alloc, start, size, period_log2, 0);
    env.populations[port].set_load(alloc, 0);
  endfunction

  function void swap_population(int unsigned port);
    gdb_port_setup     setup;
    gdb_onu_population population;
    setup = env.setups[port];
    population = env.populations[port];

    for (int unsigned o = 0; o < ONUS; o++) setup.set_onu(o, o % 3, (29 * o) % 1500);

    // Backlogged best-effort allocations
    for (int unsigned a = 0; a < allocs[port]; a++) begin
      setup.set_alloc(a, a % ONUS, 1, TIER_BEST_EFFORT, 1 + a % 5, 0, 0, 60000, 200000);
      population.set_load(a, ARRIVALS);
      population.backlog[a] = BACKLOG;
    end

    // Fixed and latency-critical windows
    window_owner(port, 0, WINDOW_FIXED, 8000, 120, 0);
    window_owner(port, 1, WINDOW_LC, 12000, 90, 0);
    window_owner(port, 2, WINDOW_FIXED, 16000, 80, 1);
    window_owner(port, 3, WINDOW_FIXED, 24000, 70, 0);
  endfunction

  // ===========================================================================
  // Commits of all four ports
  // ===========================================================================

  // Requested in port order within a few cycles, so the walks run one after
  // another and a passed commit swaps at the first frame start strobe in or
  // after the cycle that follows its slot (specification, section 6.4)
  task request_commits(bit expect_pass, output longint swap_expected);
    longint walk_start;
    longint first_swap;
    longint last_swap;
    bit     error;

    env.wait_position(0, REQUEST_POSITION);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.write(env.regs.port_base(p) + env.regs.COMMIT, 32'h1, error);
      check(!error, $sformatf("port %0d: commit request refused", p));
      if (p == 0) walk_start = env.apb.last_edge + 1 + env.sys.edges_total - env.sys.edge_now();
      if (expect_pass) env.regs.post_commit(p, env.apb.last_edge);
      else env.regs.post_commit_slot(p, env.apb.last_edge);
    end
    first_swap = strobe_from(walk_start + SLOT_CYCLES);
    last_swap = strobe_from(walk_start + NUM_PORTS * SLOT_CYCLES);
    check(first_swap == last_swap, $sformatf(
          "request at %0d: the first slot swaps at %0d and the last at %0d", walk_start - 1,
          first_swap, last_swap));
    swap_expected = last_swap;
  endtask

  // First frame start strobe of port 0 in the given tick or later
  function longint strobe_from(longint tick);
    longint strobe;
    strobe = env.framers[0].frame_of(tick) + 1;
    if (strobe < tick) strobe += FRAME_WORDS;
    return strobe;
  endfunction

  task wait_commits(bit expect_pass, string label);
    commit_result_t result;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      result = '{default: 0};
      env.regs.wait_commit(p, result);
      if (expect_pass) begin
        check(result.done && result.passed, $sformatf(
              "%s: port %0d commit done %0d passed %0d code %0d entry %0d", label, p, result.done,
              result.passed, result.code, result.entry));
        if (result.passed) env.regs.commit_passed(p);
      end else begin
        check(result.done && result.state == COMMIT_REJECTED && result.code == 1 &&
                  result.entry == 0, $sformatf(
              "%s: port %0d commit state %0d code %0d entry %0d, expected rejected code 1 entry 0",
              label, p, result.state, result.code, result.entry));
      end
    end
  endtask

  // ===========================================================================
  // Measurement
  // ===========================================================================

  // Polls solve busy of every port from the cutoff until each has fallen,
  // and requires the fall before the deadline
  task measure_frame(string label, output longint elapsed[NUM_PORTS]);
    longint      cutoff_tick;
    bit          pending     [NUM_PORTS];
    int unsigned remaining;

    env.wait_position(0, cutoff);
    cutoff_tick = env.sys.edges_total;
    remaining   = NUM_PORTS;
    foreach (pending[p]) begin
      pending[p] = 1;
      elapsed[p] = -1;
    end
    while (remaining != 0 && env.sys.edges_total < cutoff_tick + SOLVE_GAP + BUSY_POLL_MARGIN) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        int unsigned count;
        bit          in_sync;
        bit          busy;
        if (!pending[p]) continue;
        env.regs.read_port_status(p, count, in_sync, busy);
        if (!busy) begin
          elapsed[p] = env.sys.edges_total - cutoff_tick;
          pending[p] = 0;
          remaining--;
        end
      end
    end
    foreach (elapsed[p]) begin
      check(elapsed[p] >= 0 && elapsed[p] <= SOLVE_GAP, $sformatf(
            "%s: port %0d solve busy fell %0d cycles after the cutoff, deadline %0d after it",
            label, p, elapsed[p], SOLVE_GAP));
    end
  endtask

  task read_banks(output bit bank[NUM_PORTS]);
    logic [31:0] data;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_ok(env.regs.port_base(p) + env.regs.PORT_STATUS, data);
      bank[p] = data[18];
    end
  endtask

  function longint latest(longint elapsed[NUM_PORTS]);
    latest = 0;
    foreach (elapsed[p]) if (elapsed[p] > latest) latest = elapsed[p];
  endfunction

  // No fallback list and no count of one, in the block and the model
  task check_no_fallback(string label);
    int unsigned count;
    int unsigned expected;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_event_count(p, env.regs.EVENT_FALLBACK, count);
      expected = env.model.read_event_count(p, env.regs.EVENT_FALLBACK);
      check(count == 0 && expected == 0 && env.scoreboard.fallbacks_seen[p] == 0, $sformatf(
            "%s: port %0d fallback count %0d, model %0d, %0d fallback lists seen", label, p, count,
            expected, env.scoreboard.fallbacks_seen[p]));
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  task bring_up_ports();
    commit_result_t result;
    foreach (allocs[p]) allocs[p] = p == NUM_PORTS - 1 ? ALLOCS_PER_PORT :
        $urandom_range(ALLOCS_PER_PORT, ALLOCS_LEAST);
    foreach (bring_up_order[i]) begin
      int unsigned p;
      p = bring_up_order[i];
      swap_settings(p);
      swap_population(p);
      env.configure_port(p, result);
      env.seed_reports(p);
      env.report_each_frame[p] = 1;
    end
    check(env.model.copy_last == 0, $sformatf("port %0d copied last at bring-up, port 0 expected",
                                              env.model.copy_last));
    $display("allocations per port: %0d %0d %0d %0d", allocs[0], allocs[1], allocs[2],
             allocs[3]);
  endtask

  // Every port commits its unchanged bank, and all four swap at one frame start
  task swap_frame();
    longint swap_expected;
    longint elapsed       [NUM_PORTS];
    longint copy_ends     [NUM_PORTS];
    longint last_copy_end;
    bit     bank_before   [NUM_PORTS];
    bit     bank_after    [NUM_PORTS];

    measure_frame("frame of the requests", elapsed);
    worst_plain = latest(elapsed);
    request_commits(1, swap_expected);
    fork
      wait_commits(1, "swap frame");
    join_none
    measure_frame("frame before the swap", elapsed);
    if (latest(elapsed) > worst_plain) worst_plain = latest(elapsed);

    // Active bank of every port just before and just after the frame start
    env.wait_position(0, FRAME_WORDS - 100);
    check(env.sys.edges_total < swap_expected - 50, $sformatf(
          "tick %0d: the bank read before the swap comes too late", env.sys.edges_total));
    read_banks(bank_before);
    while (env.sys.edges_total < swap_expected + 4) env.wait_cycles(1);
    read_banks(bank_after);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check(bank_after[p] != bank_before[p], $sformatf(
            "port %0d: active bank %0d before and %0d after the frame start in tick %0d", p,
            bank_before[p], bank_after[p], swap_expected));
    end
    swap_start = env.framers[0].frame_of(env.sys.edges_total);
    last_copy_end = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check(env.model.port[p].copying && env.model.port[p].pending == null, $sformatf(
            "port %0d: bank not swapped at the frame start strobe in tick %0d", p, swap_expected));
      copy_ends[p] = env.model.copy_end(p) - env.sys.edge_now() + env.sys.edges_total -
          swap_expected;
      if (copy_ends[p] > last_copy_end) last_copy_end = copy_ends[p];
    end
    $display("swap at tick %0d: copies end %0d, %0d, %0d and %0d cycles after it", swap_expected,
             copy_ends[0], copy_ends[1], copy_ends[2], copy_ends[3]);
    check(copy_ends[0] == last_copy_end && last_copy_end < cutoff, $sformatf(
          "port 0 copy ends %0d cycles after the swap, last copy %0d, cutoff %0d", copy_ends[0],
          last_copy_end, cutoff));

    measure_frame("swap frame", elapsed);
    worst_swap = latest(elapsed);
    foreach (elapsed[p]) begin
      $display("swap frame: port %0d solve busy fell %0d cycles after the cutoff", p, elapsed[p]);
    end
    $display("swap frame: %0d cycles from the cutoff to the last solve busy fall, %0d allowed",
             worst_swap, SOLVE_GAP);

    measure_frame("frame after the swap", elapsed);
    if (latest(elapsed) > worst_plain) worst_plain = latest(elapsed);
    $display("frames around the swap: %0d cycles from the cutoff to the last solve busy fall",
             worst_plain);

    foreach (swap_list_seen[p]) begin
      check(swap_list_seen[p] && swap_work[p] == work_entries(swap_tag[p]), $sformatf(
            "port %0d: list of the swap frame seen %0d with %0d granted allocations, %0d expected",
            p, swap_list_seen[p], swap_work[p], work_entries(swap_tag[p])));
    end
    check_no_fallback("swap frame");
  endtask

  // Check 1 rejects the given timing on every port in the same arrangement
  task rejected_timing(int unsigned new_cutoff, int unsigned new_deadline);
    longint swap_expected;
    string  label;
    label = $sformatf("cutoff %0d deadline %0d", new_cutoff, new_deadline);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.setups[p].shadow.cfg.cutoff   = WORD_W'(new_cutoff);
      env.setups[p].shadow.cfg.deadline = WORD_W'(new_deadline);
      env.regs.write_settings(p);
    end
    request_commits(0, swap_expected);
    wait_commits(0, label);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.setups[p].shadow.cfg = env.setups[p].active.cfg;
      env.regs.write_settings(p);
    end
  endtask

  virtual task body();
    longint armed;

    reset_and_wait();
    bring_up_ports();
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    armed = env.framers[0].frames_started;
    env.wait_frames(0, 1);

    // Smallest legal cutoff and gap
    swap_frame();

    // Timing that check 1 rejects
    rejected_timing(1, 1 + SOLVE_GAP);
    rejected_timing(CUTOFF_LEAST - 1, CUTOFF_LEAST - 1 + SOLVE_GAP);
    env.wait_frames(0, 2);
    check_no_fallback("after the rejected commits");

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, env.framers[0].frames_started - armed - 1);
    end
    check(worst_swap > 0 && worst_swap <= SOLVE_GAP, $sformatf(
          "the last solve of the swap frame ended %0d cycles after the cutoff", worst_swap));
  endtask

endclass
