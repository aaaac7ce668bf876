// =============================================================================
// test_ecc_scrub_meetings.svh : scrub slots against every access of the RAMs
// =============================================================================

// First, with no port enabled, the activity counters of the units and RAM
// groups that only the slots enable count exactly the slot cycles.
//
// Then port 0 runs under traffic with SCRUB_INTERVAL at 4, so slots follow
// each other and every access falls in some cycle s to s + 3 of a slot:
// credit lookups and debits, reports and write-backs, host reads of the
// live windows, host SLA, ONU and window writes, a commit walk and its
// background copy. Single flips are placed beforehand in credit and demand
// words that the solves and reports write again, and in shadow SLA, ONU and
// window words that the host then writes, so scrub writes are made and
// meet those writes. A scrub write that undid a newer write would change a
// later grant, so every list is compared with the model, and the commit
// must pass. After two quiet scrub passes every flip is gone in the model,
// and one more pass after a clear counts no error and makes no scrub write.
//
// The model takes every RAM to read in every slot, which does not hold
// while other accesses take the slots' first cycles, so it does not give
// the number of errors counted or scrub writes made during the traffic.
// Those are checked only after the clear.
class test_ecc_scrub_meetings extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ACTIVITY_INTERVAL = 1000;
  localparam int unsigned ACTIVITY_SLOTS = 20;

  // Passes of the credit and demand RAMs, the deepest that hold flips
  localparam int unsigned PASS_CYCLES = 512 * FAST_INTERVAL;

  localparam int unsigned CREDIT_ALLOCS[4] = '{0, 3, 7, 13};
  localparam int unsigned DEMAND_ALLOCS[3] = '{1, 5, 10};
  localparam int unsigned SHADOW_ALLOC = 4;
  localparam int unsigned SHADOW_ONU = 2;
  localparam int unsigned SHADOW_WINDOW = 1;

  // Activity counters of the units and groups that only the slots use:
  // solver, credit engine, monitor, grant output, supervisor, and the
  // occupancy, credit, estimate, work, lists and supervisor groups
  localparam int unsigned COUNTED[11] = '{1, 2, 4, 6, 7, 10, 11, 12, 13, 16, 17};

  function new();
    super.new("test_ecc_scrub_meetings");
    watchdog_cycles = 32 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    slot_activity();

    standard_settings(PORT);
    standard_population(PORT, 6, 3, 300);
    spread_windows(PORT, 3, 1, 5, 18, 50);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);

    // Flips placed while the port runs, away from the solve
    env.wait_position(PORT, deadline + 500);
    set_interval(FAST_INTERVAL, "scrub meetings: slots");
    place_flips();

    // Host writes of the flipped shadow words, then traffic with slots
    env.regs.write_sla(PORT, SHADOW_ALLOC);
    env.regs.write_onu(PORT, SHADOW_ONU);
    env.regs.write_window(PORT, SHADOW_WINDOW);
    live_reads(2);
    env.commit(PORT, 1, result);
    check(result.passed, "scrub meetings: commit under slots did not pass");
    live_reads(2);

    // Two quiet passes, then a pass that must find nothing
    env.wait_position(PORT, deadline + 500);
    env.wait_cycles(2 * PASS_CYCLES);
    check(ecc().latent_errors() == 0, $sformatf(
          "scrub meetings: %0d stored flips left in the model after two passes",
          ecc().latent_errors()));
    clear_errors("scrub meetings");
    env.wait_cycles(PASS_CYCLES);
    check_error_registers("scrub meetings: pass after the clear");
    check_lists(PORT, 6);
  endtask

  // ===========================================================================
  // Activity
  // ===========================================================================

  // With no port enabled, only the slots enable these units and wake these
  // groups (specification, sections 14.5 and 18.7). The clear and the reads
  // fall between slots.
  task slot_activity();
    longint counters    [gdb_reg_model::ACTIVITY_COUNTERS];
    longint slots_from;
    longint slots_read;
    longint expected;

    set_interval(ACTIVITY_INTERVAL, "slot activity: slots");
    wait_until(ecc().next_slot(env.sys.edge_now() + 1) + 8);
    env.regs.clear_activity();
    slots_from = ecc().slots;
    wait_until(ecc().next_slot(env.sys.edge_now()) + longint'(ACTIVITY_SLOTS - 1) *
               ACTIVITY_INTERVAL + 8);
    slots_read = ecc().slots;
    env.regs.read_activity(counters);
    expected = 4 * (slots_read - slots_from);
    check(ecc().slots == slots_read, "slot activity: a slot fell in the reads");
    check(expected >= 4 * (ACTIVITY_SLOTS - 1), $sformatf(
          "slot activity: the model made %0d slots", expected / 4));
    foreach (COUNTED[i]) begin
      check(counters[COUNTED[i]] == expected, $sformatf(
            "slot activity: counter %0d reads %0d cycles, %0d slots give %0d",
            COUNTED[i],
            counters[COUNTED[i]],
            expected / 4,
            expected
            ));
    end
    set_interval(0, "slot activity: slots stopped");
  endtask

  // ===========================================================================
  // Flips
  // ===========================================================================

  task place_flips();
    int unsigned shadow;
    shadow = !env.model.ecc.bank[PORT];
    foreach (CREDIT_ALLOCS[i]) begin
      inject(gdb_ref_ecc::CREDIT_FIRST + PORT, CREDIT_ALLOCS[i], 0, 5 + 7 * i, -1, $sformatf(
             "scrub meetings: flip in the credit word of allocation %0d", CREDIT_ALLOCS[i]));
    end
    foreach (DEMAND_ALLOCS[i]) begin
      inject(gdb_ref_ecc::DEMAND_FIRST + PORT, DEMAND_ALLOCS[i], 0, 3 + 9 * i, -1, $sformatf(
             "scrub meetings: flip in the demand word of allocation %0d", DEMAND_ALLOCS[i]));
    end
    inject(gdb_ref_ecc::sla_instance(PORT, shadow, 2), SHADOW_ALLOC, 0, 11, -1,
           "scrub meetings: flip in a shadow SLA word");
    inject(gdb_ref_ecc::ONU_SHARED, gdb_ref_ecc::onu_word(PORT, shadow, SHADOW_ONU),
           SHADOW_ONU % 4, 7, -1, "scrub meetings: flip in a shadow ONU entry");
    inject(gdb_ref_ecc::WINDOW_COPY1, gdb_ref_ecc::window_word(PORT, shadow, SHADOW_WINDOW), 0,
           13, -1, "scrub meetings: flip in a shadow window word");
  endtask

  // ===========================================================================
  // Host reads of the live windows
  // ===========================================================================

  // Occupancy, credit and estimate words of every allocation, through the
  // frames, while the slots run
  task live_reads(int unsigned frames);
    longint last_frame;
    last_frame = env.framers[PORT].frames_started + frames;
    while (env.framers[PORT].frames_started < last_frame) begin
      for (int unsigned a = 0; a < 18 && env.framers[PORT].frames_started < last_frame; a++) begin
        logic [31:0] data;
        bit          error;
        env.regs.ecc_table_read(PORT, env.regs.OCCUPANCY_WINDOW + APB_ADDR_W'(8 * a),
                                "scrub meetings: occupancy read", data, error);
        env.regs.ecc_table_read(PORT, 20'h2000 + APB_ADDR_W'(8 * a),
                                "scrub meetings: credit read", data, error);
        env.regs.ecc_table_read(PORT, 20'h3000 + APB_ADDR_W'(8 * a),
                                "scrub meetings: estimate read", data, error);
        env.wait_cycles(97);
      end
    end
  endtask

endclass
