// =============================================================================
// test_commit_rejects.svh : every commit check rejects with its code
// =============================================================================

class test_commit_rejects extends gdb_test_base;

  localparam int unsigned PORT = 1;

  gdb_ref_tables good;

  function new();
    super.new("test_commit_rejects");
    watchdog_cycles = 80 * FRAME_WORDS;
  endfunction

  // Four ONUs, six dynamic allocations and a fixed and an LC window
  function void base_config();
    gdb_port_setup setup;
    setup = env.setups[PORT];
    standard_settings(PORT);
    setup.shadow.cfg.discovery_period = 4;
    setup.set_onu(0, 0, 40);
    setup.set_onu(1, 1, 60);
    setup.set_onu(2, 2, 200);
    setup.set_onu(3, 1, 10);
    for (int unsigned a = 0; a < 6; a++) begin
      setup.set_alloc(a, a % 4, 1, a % 2 ? TIER_BEST_EFFORT : TIER_NON_ASSURED, 10 + a,
                      a < 4 ? 20 : 0, a < 4 ? 400 : 0, 400, 8000);
      env.populations[PORT].set_load(a, 120);
    end
    spread_windows(PORT, 1, 1, 3, 6, 40);
  endfunction

  task restore();
    env.setups[PORT].shadow = good.copy();
    env.regs.write_tables(PORT);
  endtask

  task expect_reject(string what, int unsigned code, int unsigned entry);
    commit_result_t result;
    env.regs.commit(PORT, 0, result);
    check(
        result.done && result.state == COMMIT_REJECTED && result.code == code &&
          result.entry == entry,
        $sformatf(
        "%s: commit state %0d code %0d entry %0d, expected rejected code %0d entry %0d",
        what,
        result.state,
        result.code,
        result.entry,
        code,
        entry
        ));
    restore();
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    window_entry_t  first_window;
    bit             error;
    int unsigned    count;

    setup = env.setups[PORT];
    reset_and_wait();
    base_config();
    env.configure_port(PORT, result);
    good = setup.shadow.copy();
    env.seed_reports(PORT);
    arm_lists(PORT);
    first_window = good.window[0];

    // Settings checks
    setup.shadow.cfg.deadline = setup.shadow.cfg.cutoff + 5999;
    env.regs.write_settings(PORT);
    expect_reject("deadline too close to cutoff", 1, 0);

    setup.shadow.cfg.cutoff = 0;
    env.regs.write_settings(PORT);
    expect_reject("cutoff 0", 1, 0);

    setup.shadow.cfg.cutoff = gdb_ref_commit::CUTOFF_MIN - 1;
    env.regs.write_settings(PORT);
    expect_reject("cutoff one below the minimum", 1, 0);

    // Smallest cutoff and gap
    setup.shadow.cfg.cutoff   = gdb_ref_commit::CUTOFF_MIN;
    setup.shadow.cfg.deadline = gdb_ref_commit::CUTOFF_MIN + gdb_ref_commit::CUTOFF_GAP;
    env.regs.write_settings(PORT);
    env.commit(PORT, 1, result);
    check(result.passed, $sformatf("cutoff %0d with deadline %0d not passed, code %0d entry %0d",
                                   setup.shadow.cfg.cutoff, setup.shadow.cfg.deadline, result.code,
                                   result.entry));
    env.wait_frames(PORT, 2);
    restore();
    env.commit(PORT, 1, result);
    check(result.passed, $sformatf("commit back to the first bank not passed, code %0d",
                                   result.code));

    setup.shadow.cfg.cutoff   = 30000;
    setup.shadow.cfg.deadline = FRAME_WORDS - GRANTS_PER_LIST + 1;
    env.regs.write_settings(PORT);
    expect_reject("deadline too late", 2, 0);

    setup.shadow.cfg.assured_poll_log2 = setup.shadow.cfg.poll_log2 + 1;
    env.regs.write_settings(PORT);
    expect_reject("assured poll period longer", 3, 0);

    setup.shadow.cfg.min_grant = 0;
    env.regs.write_settings(PORT);
    expect_reject("minimum grant 0", 4, 0);

    setup.shadow.cfg.serial_size = 0;
    env.regs.write_settings(PORT);
    expect_reject("serial window size 0", 5, 0);

    setup.shadow.cfg.ranging_size = 0;
    env.regs.write_settings(PORT);
    expect_reject("ranging window size 0", 5, 0);

    // ONU 2 holds a live delay of 200
    setup.shadow.cfg.eqd_max = 150;
    env.regs.write_settings(PORT);
    expect_reject("live delay above eqd_max", 6, 2);

    // ONU checks
    setup.shadow.profile[3] = '0;
    setup.shadow.onu[3].profile = 3;
    env.regs.write_profile(PORT, 3);
    env.regs.write_onu(PORT, 3);
    expect_reject("ONU with a missing profile", 7, 3);

    setup.shadow.onu[1].wake_log2  = 2;
    setup.shadow.onu[1].wake_phase = 4;
    env.regs.write_onu(PORT, 1);
    expect_reject("wake phase out of period", 8, 1);

    setup.shadow.onu[0].wake_log2 = 9;
    env.regs.write_onu(PORT, 0);
    expect_reject("wake period too long", 8, 0);

    // Allocation checks
    setup.shadow.sla[5].onu = 20;
    env.regs.write_sla(PORT, 5);
    expect_reject("allocation of a disabled ONU", 9, 5);

    setup.shadow.sla[4].tier   = TIER_NON_ASSURED;
    setup.shadow.sla[4].weight = 0;
    env.regs.write_sla(PORT, 4);
    expect_reject("sharing allocation with weight 0", 10, 4);

    setup.shadow.sla[3].tier = 2'd3;
    env.regs.write_sla(PORT, 3);
    expect_reject("tier 3", 10, 3);

    // Window checks
    setup.shadow.window[1].alloc = 300;
    env.regs.write_window(PORT, 1);
    expect_reject("window of a disabled allocation", 11, 1);

    setup.shadow.window[1].onu = setup.shadow.window[1].onu + 1;
    env.regs.write_window(PORT, 1);
    expect_reject("window ONU other than its allocation's", 12, 1);

    setup.shadow.window[1].alloc = first_window.alloc;
    env.regs.write_window(PORT, 1);
    expect_reject("two windows of one allocation", 13, 1);

    setup.shadow.window[0].period_log2 = 1;
    setup.shadow.window[0].phase = 2;
    env.regs.write_window(PORT, 0);
    expect_reject("window phase out of period", 14, 0);

    setup.shadow.window[1].start = first_window.start - 10;
    env.regs.write_window(PORT, 1);
    expect_reject("windows out of order", 15, 1);

    setup.shadow.window[1].start = first_window.start + first_window.size - 1;
    env.regs.write_window(PORT, 1);
    expect_reject("overlapping windows", 16, 1);

    setup.shadow.window[1].start = FRAME_WORDS - setup.shadow.window[1].size + 1;
    env.regs.write_window(PORT, 1);
    expect_reject("window past the frame end", 17, 1);

    setup.shadow.window[0].size = first_window.size - 1;
    env.regs.write_window(PORT, 0);
    expect_reject("window smaller than overhead and payload", 18, 0);

    setup.shadow.sla[first_window.alloc].ce_circuits = 5;
    setup.shadow.sla[first_window.alloc].ce_overhead = 16;
    env.regs.write_sla(PORT, first_window.alloc);
    expect_reject("window smaller than the circuit-emulation size", 18, 0);

    // Discovery placement
    setup.shadow.cfg.serial_offset = FRAME_WORDS - 100;
    setup.shadow.cfg.serial_size   = 200;
    env.regs.write_settings(PORT);
    expect_reject("serial window past the frame end", 19, 0);

    setup.shadow.cfg.ranging_offset = FRAME_WORDS - 50;
    env.regs.write_settings(PORT);
    expect_reject("ranging window past the frame end", 19, 1);

    // Capacity and slots
    setup.shadow.sla[0].assured_rate = 38000;
    env.regs.write_sla(PORT, 0);
    expect_reject("assured rates above the free capacity", 20, 0);

    setup.shadow.cfg.poll_slots = 250;
    env.regs.write_settings(PORT);
    expect_reject("more entries than a list holds", 21, 0);

    // Requests that meet a busy commit
    env.regs.write(env.regs.port_base(PORT) + env.regs.COMMIT, 32'h1, error);
    check(!error, "commit request refused while idle");
    env.regs.post_commit(PORT, env.apb.last_edge);
    env.regs.write(env.regs.port_base(PORT) + env.regs.COMMIT, 32'h1, error);
    check(error, "second commit request accepted while the first is busy");
    env.regs.write(env.regs.port_base(PORT) + env.regs.PROBE, 32'(good.cfg.probe_words), error);
    check(error, "shadow write accepted while the commit is busy");
    result = '{default: 0};
    env.regs.wait_commit(PORT, result);
    check(result.passed, $sformatf("unchanged commit not passed, code %0d", result.code));
    if (result.passed) env.regs.commit_passed(PORT);
    env.regs.read_event_count(PORT, env.regs.EVENT_REFUSED_WRITE, count);
    check(count == 2, $sformatf("%0d refused writes counted, 2 expected", count));

    // Every rejection left the active bank alone, so the lists still match
    env.wait_frames(PORT, 3);
    check_lists(PORT, 3);

    // A commit with enable clear makes no check
    setup.shadow.cfg.enable = 0;
    setup.shadow.cfg.min_grant = 0;
    env.regs.write_settings(PORT);
    env.commit(PORT, 1, result);
    check(result.passed, $sformatf("commit with enable clear not passed, code %0d", result.code));
    env.scoreboard.expect_lists[PORT] = 0;
    env.wait_frames(PORT, 1);
    restore();
    env.commit(PORT, 1, result);
    check(result.passed, $sformatf("restored commit not passed, code %0d", result.code));
    env.wait_frames(PORT, 2);
  endtask

endclass
