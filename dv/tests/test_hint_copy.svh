// =============================================================================
// test_hint_copy.svh : hints across a four-port bank swap and its copy
// =============================================================================

// Four aligned ports swap at one frame start s and copy in turn, port 0
// first and port 3 last. Copy k in turn sends window w in cycle
// s + 4 + 514 * k + w and its last SLA word in cycle s + 515 + 514 * k
// (specification, section 6.8). Each port has latency-critical windows on an
// early allocation (window 0) and a late one (window 63), and the new bank
// adds one on a third allocation (window 32). Hints checked from the swap
// pulse up to the last SLA copy word, or accepted after the previous
// cutoff, must be stored without the window check and size the windows of
// the swap frame's list, while a checked hint for an allocation without a
// window is still dropped and counted (section 7.10).
class test_hint_copy extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 30;
  localparam int unsigned PAYLOAD = 60;
  localparam int unsigned SLOT_CYCLES = 10000;
  localparam int unsigned REQUEST_POSITION = FRAME_WORDS - 5000;

  // Copy timing of section 6.8
  localparam int unsigned COPY_LEAD = 4;
  localparam int unsigned COPY_TURN = 514;

  // Allocations and their windows
  localparam int unsigned PLAIN_ALLOC = 3;
  localparam int unsigned EARLY_ALLOC = 60;
  localparam int unsigned FIXED_ALLOC = 61;
  localparam int unsigned NEW_ALLOC = 62;
  localparam int unsigned LATE_ALLOC = 63;
  localparam int unsigned EARLY_WINDOW = 0;
  localparam int unsigned FIXED_WINDOW = 1;
  localparam int unsigned NEW_WINDOW = 32;
  localparam int unsigned LATE_WINDOW = 63;

  typedef struct {
    longint      tick;
    int unsigned port;
    int unsigned alloc;
    int unsigned words;
  } planned_hint_t;

  planned_hint_t planned           [        $];
  hint_t         accepted[longint];
  longint        swap_tick;
  gdb_grant_list before_list       [NUM_PORTS];
  gdb_grant_list swap_list         [NUM_PORTS];

  // Last hint of the new bank's window on each port, the one of port 2 above
  // the window's payload
  int unsigned   new_last          [NUM_PORTS]                = '{50, 51, 90, 53};

  // Hint sizes that the lists must show, and drops that event 13 must count
  int unsigned   before_words      [NUM_PORTS];
  int unsigned   swap_words        [NUM_PORTS][int unsigned];
  int unsigned   dropped           [NUM_PORTS];

  function new();
    super.new("test_hint_copy");
  endfunction

  virtual function void build();
    watchdog_cycles = 20 * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
    swap_tick = -1;
  endfunction

  // Lists of the cutoff before the swap frame and of the swap frame's cutoff
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (swap_tick < 0 || list.fallback) return;
    if (list.first_tick > swap_tick - FRAME_WORDS && list.first_tick < swap_tick) begin
      before_list[list.port] = list;
    end else if (list.first_tick > swap_tick && list.first_tick < swap_tick + FRAME_WORDS) begin
      swap_list[list.port] = list;
    end
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function void window_owner(int unsigned port, int unsigned window, window_kind_e kind,
                             int unsigned alloc, int unsigned start);
    gdb_port_setup setup;
    int unsigned   overhead;
    setup = env.setups[port];
    overhead = profile_overhead(setup.shadow.profile[setup.shadow.onu[WINDOW_ONU].profile]);
    setup.set_alloc(alloc, WINDOW_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, PAYLOAD);
    setup.set_window(window, kind, alloc, start, PAYLOAD + overhead);
  endfunction

  task bring_up_ports();
    commit_result_t result;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      standard_population(p, 8, 2, 300);
      env.setups[p].set_onu(WINDOW_ONU, 3, 120);
      window_owner(p, EARLY_WINDOW, WINDOW_LC, EARLY_ALLOC, 2000);
      window_owner(p, FIXED_WINDOW, WINDOW_FIXED, FIXED_ALLOC, 6000);
      window_owner(p, LATE_WINDOW, WINDOW_LC, LATE_ALLOC, 30000);
      env.configure_port(p, result);
      env.seed_reports(p);
    end
    check(env.model.copy_last == NUM_PORTS - 1, $sformatf(
          "port %0d copied last at bring-up, port %0d expected", env.model.copy_last, NUM_PORTS - 1
          ));
  endtask

  // The new bank of every port adds the window of NEW_ALLOC
  task write_new_banks();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      window_owner(p, NEW_WINDOW, WINDOW_LC, NEW_ALLOC, 14000);
      env.regs.write_sla(p, NEW_ALLOC);
      env.regs.write_window(p, NEW_WINDOW);
    end
  endtask

  // Requested in port order within a few cycles, so the four walks run back
  // to back and every port swaps at the frame start strobe that follows the
  // last slot (section 6.4)
  task request_commits();
    longint walk_start;
    longint first_swap;
    longint last_swap;
    bit     error;
    env.wait_position(0, REQUEST_POSITION);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.write(env.regs.port_base(p) + env.regs.COMMIT, 32'h1, error);
      check(!error, $sformatf("port %0d: commit request refused", p));
      if (p == 0) walk_start = env.apb.last_edge + 1 + env.sys.edges_total - env.sys.edge_now();
      env.regs.post_commit(p, env.apb.last_edge);
    end
    first_swap = strobe_from(walk_start + SLOT_CYCLES);
    last_swap  = strobe_from(walk_start + NUM_PORTS * SLOT_CYCLES);
    check(first_swap == last_swap, $sformatf(
          "the first slot swaps at tick %0d and the last at %0d", first_swap, last_swap));
    swap_tick = last_swap;
  endtask

  function longint strobe_from(longint tick);
    longint strobe;
    strobe = env.framers[0].frame_of(tick) + 1;
    if (strobe < tick) strobe += FRAME_WORDS;
    return strobe;
  endfunction

  task wait_commits();
    commit_result_t result;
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
    end
  endtask

  // ===========================================================================
  // Hints
  // ===========================================================================

  // A hint accepted offset cycles after the swap cycle s
  function void plan(longint offset, int unsigned port, int unsigned alloc, int unsigned words);
    planned_hint_t item;
    item.tick  = swap_tick + offset;
    item.port  = port;
    item.alloc = alloc;
    item.words = words;
    foreach (planned[i]) begin
      if (planned[i].tick == item.tick) fail($sformatf("two hints planned in tick %0d", item.tick));
    end
    planned.push_back(item);
    env.hints.add(item.tick, port, alloc, words);
  endfunction

  // Records every hint taken on the stream, by tick
  task watch_hints();
    forever begin
      @(posedge env.sys.i_clk);
      if (env.sys.rst_n === 1'b1 && env.hint_bus.valid === 1'b1 && env.hint_bus.ready === 1'b1) begin
        accepted[env.sys.edges_total] = hint_t'(env.hint_bus.data);
      end
    end
  endtask

  // Offsets are from the swap cycle s. Port k is copy k in turn, so its
  // early window word is in s + 4 + 514k, its late one in s + 67 + 514k and
  // its last SLA copy word in s + 515 + 514k.
  function void plan_hints();
    longint      before_frame;
    longint      last_word;
    int unsigned early_offsets[NUM_PORTS][$];
    int unsigned late_offsets [NUM_PORTS][$];

    before_frame = -longint'(FRAME_WORDS);

    // Frame start cycle, the cycle before each window word, and cycles between
    early_offsets[0] = '{0, 3};
    early_offsets[1] = '{200, 517};
    early_offsets[2] = '{300, 1031};
    early_offsets[3] = '{1, 700, 1545};
    late_offsets[0] = '{2, 66};
    late_offsets[1] = '{400, 580};
    late_offsets[2] = '{600, 1094};
    late_offsets[3] = '{900, 1608};

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      last_word = COPY_LEAD + COPY_TURN * p + ALLOCS_PER_PORT - 1;

      // Frame before the swap: a checked hint of the early window for its own
      // cutoff, a checked one without a window, dropped, and two for the new
      // bank's window from the cutoff cycle on
      before_words[p] = 15 + p;
      plan(before_frame + 3000 + p, p, EARLY_ALLOC, before_words[p]);
      plan(before_frame + 4000 + p, p, PLAIN_ALLOC, 7);
      dropped[p]++;
      plan(before_frame + cutoff + p, p, NEW_ALLOC, 10 + p);
      plan(-1 - longint'(p), p, NEW_ALLOC, new_last[p]);
      swap_words[p][NEW_ALLOC] = new_last[p];

      // Swap frame, from the frame start cycle to each window's copy word
      foreach (early_offsets[p][i]) begin
        plan(early_offsets[p][i], p, EARLY_ALLOC, 20 + 5 * i + p);
        swap_words[p][EARLY_ALLOC] = 20 + 5 * i + p;
      end
      foreach (late_offsets[p][i]) begin
        plan(late_offsets[p][i], p, LATE_ALLOC, 40 + 5 * i + p);
        swap_words[p][LATE_ALLOC] = 40 + 5 * i + p;
      end

      // No window: stored unchecked while the port waits for its copy and in
      // the cycle before its last SLA copy word, dropped from the last word on
      plan(8 + p, p, PLAIN_ALLOC, 8);
      plan(last_word - 1, p, PLAIN_ALLOC, 9);
      plan(last_word, p, PLAIN_ALLOC, 10);
      dropped[p]++;
      plan(10000 + p, p, PLAIN_ALLOC, 11);
      dropped[p]++;
    end
  endfunction

  function void check_accepted();
    foreach (planned[i]) begin
      hint_t word;
      bit    found;
      found = accepted.exists(planned[i].tick);
      if (found) word = accepted[planned[i].tick];
      check(
          found && word.port == planned[i].port && word.alloc == planned[i].alloc &&
                word.words == planned[i].words,
          $sformatf(
          "hint of port %0d allocation %0d size %0d not taken in tick %0d",
          planned[i].port,
          planned[i].alloc,
          planned[i].words,
          planned[i].tick
          ));
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // A latency-critical window is granted min(hint, size - h) (section 10.4)
  function void check_window(gdb_grant_list list, int unsigned port, int unsigned window,
                             int unsigned hint_words, string label);
    window_entry_t entry;
    int unsigned   room;
    int unsigned   expected;
    int unsigned   found;
    int unsigned   words;
    entry = env.setups[port].active.window[window];
    room = entry.size - env.setups[port].overhead(entry.onu);
    expected = hint_words < room ? hint_words : room;
    found = 0;
    words = 0;
    if (list != null) begin
      foreach (list.grants[i]) begin
        if (list.grants[i].kind == GRANT_WINDOW && list.grants[i].alloc == entry.alloc) begin
          found++;
          words = list.grants[i].size;
        end
      end
    end
    check(list != null && found == 1 && words == expected, $sformatf(
          "%s: port %0d window %0d of allocation %0d granted %0d times with %0d words, %0d expected",
          label,
          port,
          window,
          entry.alloc,
          found,
          words,
          expected
          ));
  endfunction

  task check_dropped();
    int unsigned count;
    int unsigned model_count;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_event_count(p, env.regs.EVENT_HINT_DROPPED, count);
      model_count = env.model.read_event_count(p, env.regs.EVENT_HINT_DROPPED);
      check(count == dropped[p] && model_count == dropped[p], $sformatf(
            "port %0d: hint dropped count %0d, model %0d, %0d expected",
            p,
            count,
            model_count,
            dropped[p]
            ));
    end
  endtask

  task clear_dropped();
    int unsigned count;
    int unsigned model_count;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.read_event_count(p, env.regs.EVENT_HINT_DROPPED, count);
      model_count = env.model.read_event_count(p, env.regs.EVENT_HINT_DROPPED);
      check(count == 0 && model_count == 0, $sformatf(
            "port %0d: hint dropped count %0d before the hints, model %0d", p, count, model_count));
    end
  endtask

  // The model's copy order and last SLA words, against section 6.8
  function void check_copy_timing();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      longint last_tick;
      last_tick = env.model.copy_end(p) - env.sys.edge_now() + env.sys.edges_total;
      check(
          env.model.port[p].copying && last_tick == swap_tick + COPY_LEAD + COPY_TURN * p +
                ALLOCS_PER_PORT - 1,
          $sformatf(
          "port %0d: copying %0d, last SLA copy word in tick %0d, swap in tick %0d",
          p,
          env.model.port[p].copying,
          last_tick,
          swap_tick
          ));
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    longint armed;

    reset_and_wait();
    fork
      watch_hints();
    join_none
    bring_up_ports();
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    armed = env.framers[0].frames_started;

    write_new_banks();
    request_commits();
    clear_dropped();
    plan_hints();
    fork
      wait_commits();
    join_none

    while (env.sys.edges_total < swap_tick + 8) env.wait_cycles(1);
    check_copy_timing();

    // The swap frame's list streams after its deadline
    while (env.sys.edges_total < swap_tick + FRAME_WORDS + 200) env.wait_cycles(1);
    check_accepted();
    check_dropped();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_window(before_list[p], p, EARLY_WINDOW, before_words[p], "frame before the swap");
      check_window(swap_list[p], p, EARLY_WINDOW, swap_words[p][EARLY_ALLOC], "swap frame");
      check_window(swap_list[p], p, LATE_WINDOW, swap_words[p][LATE_ALLOC], "swap frame");
      check_window(swap_list[p], p, NEW_WINDOW, swap_words[p][NEW_ALLOC], "swap frame");
    end

    env.wait_frames(0, 1);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, env.framers[0].frames_started - armed - 1);
    end
  endtask

endclass
