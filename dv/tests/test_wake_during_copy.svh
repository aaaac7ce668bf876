// =============================================================================
// test_wake_during_copy.svh : wake reports in the copy after a bank swap
// =============================================================================

// A commit moves allocation 500 from ONU 20 to 21 and allocation 8 from
// ONU 22 to 23, makes allocation 499 of ONU 24 non-reporting and raises the
// wake threshold. Reports of 200,000 words arrive for allocations 500 and
// 499 a few cycles after the swap, before their copy words, and for
// allocation 8 well after its copy word. A report of 50,000 words for
// allocation 498 of ONU 25 lies between the two thresholds. The swap comes
// at a frame start, so the reports wait in the FIFO behind the sweep until
// the port's last SLA copy word, and all of them take the new ONU and the
// new reporting bit.
class test_wake_during_copy extends gdb_test_base;

  localparam int unsigned OLD_THRESHOLD = 4096;
  localparam int unsigned NEW_THRESHOLD = 100000;
  localparam int unsigned HIGH = 200000;
  localparam int unsigned MIDDLE = 50000;
  localparam int unsigned FIRST_DOZE_ONU = 20;
  localparam int unsigned DOZE_ONUS = 6;

  // Allocation, old ONU, new ONU, occupancy and report cycles after the swap,
  // in the order the reports are sent
  int unsigned alloc      [4] = '{500, 499, 498, 8};
  int unsigned old_onu    [4] = '{20, 24, 25, 22};
  int unsigned new_onu    [4] = '{21, 24, 25, 23};
  int unsigned occupancy  [4] = '{HIGH, HIGH, MIDDLE, HIGH};
  int unsigned delay      [4] = '{8, 9, 10, 1000};

  // Awake expected for ONUs 20 to 25
  bit          awake      [DOZE_ONUS] = '{0, 1, 0, 1, 0, 0};

  longint      swap_tick;
  bit          reports_sent;

  function new();
    super.new("test_wake_during_copy");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  // Sends the reports once the model has made the swap
  task send_after_swap();
    while (env.model.port[0].pending == null) env.wait_cycles(1);
    while (env.model.port[0].pending != null) env.wait_cycles(1);
    swap_tick = env.sys.edges_total;
    for (int unsigned i = 0; i < 4; i++) begin
      env.framers[0].queue_report(alloc[i], OCC_W'(occupancy[i]), TAG_W'(env.model.superframe(0)),
                                  swap_tick + delay[i]);
    end
    reports_sent = 1;
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.wake_threshold = OLD_THRESHOLD;
    standard_population(0, 8, 1, 200);
    for (int unsigned o = FIRST_DOZE_ONU; o < FIRST_DOZE_ONU + DOZE_ONUS; o++) begin
      setup.set_onu(o, o % PROFILES_PER_PORT, 10 * (o - FIRST_DOZE_ONU), 1, POWER_DOZE, 8, 255);
    end
    foreach (alloc[i]) setup.set_alloc(alloc[i], old_onu[i], 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);
    env.wait_frames(0, 2);

    // New bank
    foreach (alloc[i]) begin
      setup.set_alloc(alloc[i], new_onu[i], i != 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
      env.regs.write_sla(0, alloc[i]);
    end
    setup.shadow.cfg.wake_threshold = NEW_THRESHOLD;
    env.regs.write_settings(0);
    fork
      send_after_swap();
    join_none
    env.commit(0, 1, result);
    check(result.passed && reports_sent, "commit did not pass, or no swap seen");
    env.wait_position(0, 3000);

    // New ONU and reporting bit, and the threshold of the active bank
    for (int unsigned i = 0; i < DOZE_ONUS; i++) begin
      onu_live_t live;
      bit        error;
      env.regs.read_live(0, FIRST_DOZE_ONU + i, live, error);
      check(!error && live.awake == awake[i] &&
            live.awake == env.model.port[0].live[FIRST_DOZE_ONU+i].awake, $sformatf(
            "ONU %0d awake reads %0d, %0d expected, model %0d",
            FIRST_DOZE_ONU + i,
            live.awake,
            awake[i],
            env.model.port[0].live[FIRST_DOZE_ONU+i].awake
            ));
    end
    env.wait_frames(0, 3);
    check_lists(0, 5);
  endtask

endclass
