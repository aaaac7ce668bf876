// =============================================================================
// test_ecc_list_burst_marks.svh : bad list entries cut the streamed bursts
// =============================================================================

// Port 0 carries eight ONUs of three allocations each and two fixed windows
// of ONU 8. In one frame the first entry of one multi-entry burst, a middle
// entry of another and the last entry of a third go bad in the built list
// before the deadline. In a later frame two adjacent entries of one burst
// and a window entry go bad. The streamed lists, the supervisor's counts of
// the frames they govern and the error registers are compared with the
// model. The invariant checkers are off for the two damaged lists, which
// miss grants that the tables give.
class test_ecc_list_burst_marks extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned WINDOW_ONU = 8;

  // Between the end of the placement and the deadline
  localparam int unsigned DAMAGE_POSITION = 31000;

  // Slots during the injections, sparse so that the scrub passes few words
  localparam int unsigned INJECT_INTERVAL = 64;

  int unsigned damaged_lists;

  function new();
    super.new("test_ecc_list_burst_marks");
    watchdog_cycles = 36 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    standard_settings(PORT);
    standard_population(PORT, 8, 3, 300);
    env.setups[PORT].set_onu(WINDOW_ONU, 0, 16);
    spread_windows(PORT, 2, 0, WINDOW_ONU, 24, 60);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 2);
    set_interval(0, "burst marks: slots stopped");

    damage_bursts(0);
    env.wait_frames(PORT, 2);
    damage_bursts(1);
    env.wait_frames(PORT, 3);

    check(damaged_lists == 2, $sformatf("burst marks: %0d of 2 lists damaged", damaged_lists));
    check_error_registers("burst marks");
    check_irq_output("burst marks");
    check_supervisor("burst marks");
    check_lists(PORT, 6);
  endtask

  // ===========================================================================
  // Damage
  // ===========================================================================

  // Round 0: first entry, middle entry and last entry of three bursts.
  // Round 1: two adjacent entries of one burst and one window entry.
  task damage_bursts(int unsigned round);
    gdb_ref_build item;
    list_entry_t  entries   [$];
    int unsigned  buffer;
    int           first     [$];
    int           length    [$];
    int           window    [$];
    int           targets   [$];
    int unsigned  streamable;
    string        label;

    label = $sformatf("burst marks round %0d", round);
    env.wait_position(PORT, DAMAGE_POSITION);
    item = env.model.build[PORT];
    if (item == null || item.resolved || !item.has_solve) begin
      fail($sformatf("%s: no complete build before the deadline", label));
      return;
    end
    entries = item.place.entries;
    buffer  = env.model.list_free[PORT];
    bursts_of(entries, first, length, window);

    // Bursts of three entries or more are wanted for the middle entries
    begin
      int long_bursts[$];
      foreach (first[k]) if (length[k] >= 3) long_bursts.push_back(k);
      if (round == 0) begin
        if (long_bursts.size() < 3) begin
          fail($sformatf("%s: %0d bursts of three entries, 3 wanted", label, long_bursts.size()));
          return;
        end
        targets.push_back(first[long_bursts[0]]);
        targets.push_back(first[long_bursts[1]] + 1);
        targets.push_back(first[long_bursts[2]] + length[long_bursts[2]] - 1);
      end else begin
        if (long_bursts.size() < 1 || window.size() < 1) begin
          fail($sformatf("%s: %0d bursts of three entries and %0d windows, 1 of each wanted",
                         label, long_bursts.size(), window.size()));
          return;
        end
        targets.push_back(first[long_bursts[0]] + 1);
        targets.push_back(first[long_bursts[0]] + 2);
        targets.push_back(window[0]);
      end
    end

    set_interval(INJECT_INTERVAL, {label, ": slots"});
    foreach (targets[i]) begin
      inject(gdb_ref_ecc::LIST_FIRST + 2 * PORT + buffer, targets[i], i % 2, 3 + i, 40 + i,
             $sformatf("%s: entry %0d of buffer %0d", label, targets[i], buffer));
    end
    set_interval(0, {label, ": slots stopped"});
    check(!item.resolved, $sformatf("%s: the list was published during the injections", label));

    // The damaged list misses grants on purpose
    env.scoreboard.invariants_on = 0;
    env.wait_position(PORT, deadline + 2000);
    env.scoreboard.invariants_on = 1;

    streamable = 0;
    foreach (entries[i]) if (!entries[i].placeholder) streamable++;
    check(item.resolved && !item.published_fallback, $sformatf(
          "%s: the damaged list was not published as a complete list", label));
    check(item.complete_list.grants.size() < streamable, $sformatf(
          "%s: the model streams %0d of %0d entries", label, item.complete_list.grants.size(),
          streamable));
    damaged_lists++;
  endtask

  // Dynamic bursts of a placed list as first index and length, and the
  // indices of its streamed window entries
  function void bursts_of(list_entry_t entries[$], output int first[$], output int length[$],
                          output int window[$]);
    first.delete();
    length.delete();
    window.delete();
    foreach (entries[i]) begin
      if (entries[i].placeholder) continue;
      if (entries[i].grant.kind == GRANT_WINDOW) begin
        window.push_back(i);
      end else if (entries[i].grant.kind == GRANT_DYNAMIC) begin
        if (entries[i].grant.first_of_burst) begin
          first.push_back(i);
          length.push_back(1);
        end else if (length.size() != 0) begin
          length[length.size()-1]++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Supervisor
  // ===========================================================================

  task check_supervisor(string label);
    check_port_events(PORT, 16'(1 << EVENT_LOST_BURST) | 16'(1 << EVENT_LATE_BURST) |
                      16'(1 << EVENT_ROGUE) | 16'(1 << EVENT_BURST_ERROR), label);
    for (int unsigned onu = 0; onu <= WINDOW_ONU; onu++) begin
      for (int unsigned word = 0; word < 2; word++) begin
        logic [31:0] data;
        logic [31:0] expected;
        env.regs.read_ok(env.regs.port_base(PORT) + env.regs.SUPERVISOR_WINDOW +
                             APB_ADDR_W'(8 * onu + 4 * word), data);
        expected = env.model.read_supervisor_word(PORT, onu, word);
        check(data == expected, $sformatf(
              "%s: ONU %0d supervisor word %0d reads %h, model %h", label, onu, word, data,
              expected));
      end
    end
  endtask

endclass
