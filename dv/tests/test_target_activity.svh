// =============================================================================
// test_target_activity.svh : solve activity with all and a tenth of allocations
// =============================================================================

class test_target_activity extends gdb_test_base;

  localparam real FULL_TARGET = 0.35;
  localparam real TENTH_TARGET = 0.06;

  int unsigned frames = 4;

  function new();
    super.new("test_target_activity");
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (2 * frames + 24) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64 + p * 3000;
  endfunction

  // Every allocation enabled, one in every spacing of them with traffic.
  // With all active every allocation also reports once a frame outside its
  // bursts, the heaviest report load. With a tenth active the allocations
  // report only in the bursts of their own grants, as ONUs do.
  task load_ports(int unsigned spacing);
    commit_result_t result;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      env.setups[p].shadow.cfg.poll_log2 = 4;
      env.setups[p].shadow.cfg.assured_poll_log2 = 2;
      standard_population(p, ONUS_PER_PORT, ALLOCS_PER_PORT / ONUS_PER_PORT, 60);
      env.populations[p].drain_all();
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
        if (a % spacing != 0) env.populations[p].set_load(a, 0);
      end
      env.configure_port(p, result);
      env.report_each_frame[p] = spacing == 1;
    end
    env.wait_frames(NUM_PORTS - 1, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
  endtask

  // The cycles counter must agree with the edges between the clear and the
  // read of that counter. The power run takes its switching activity over
  // the window printed here in ps.
  task measure(input string window, output real share,
               output longint counters[gdb_reg_model::ACTIVITY_COUNTERS]);
    longint cleared;
    longint read;
    longint started;
    logic [31:0] data;
    env.regs.clear_activity();
    cleared = env.apb.last_edge;
    started = longint'($realtime / 1ps);
    env.wait_frames(0, frames);
    env.regs.read_activity(counters);
    $display("activity window %s: from %0d to %0d", window, started, longint'($realtime / 1ps));
    env.regs.read_ok(gdb_reg_model::ACTIVITY_WINDOW, data);
    read = env.apb.last_edge;
    share = counters[ACTIVITY_CYCLES] != 0 ?
        real'(counters[ACTIVITY_SOLVE]) / real'(counters[ACTIVITY_CYCLES]) : 1.0;
    check(
        data > counters[ACTIVITY_CYCLES] && data <= read - cleared &&
          data + 4 * gdb_reg_model::ACTIVITY_COUNTERS + 64 >= read - cleared,
        $sformatf(
        "cycles counter %0d at the end of %0d cycles since the clear", data, read - cleared));
    $display("activity: cycles %0d solver %0d credit %0d state RAMs %0d solve %0d",
             counters[ACTIVITY_CYCLES], counters[ACTIVITY_SOLVER], counters[ACTIVITY_CREDIT],
             counters[ACTIVITY_STATE_RAMS], counters[ACTIVITY_SOLVE]);
    $display("activity groups: occupancy %0d credit %0d estimate %0d work %0d",
             counters[ACTIVITY_GROUP_OCCUPANCY], counters[ACTIVITY_GROUP_CREDIT],
             counters[ACTIVITY_GROUP_ESTIMATE], counters[ACTIVITY_GROUP_WORK]);
  endtask

  virtual task body();
    longint counters[gdb_reg_model::ACTIVITY_COUNTERS];
    real    full_share;
    real    tenth_share;

    // All allocations active
    reset_and_wait();
    load_ports(1);
    env.wait_frames(0, 3);
    measure("all", full_share, counters);
    for (int unsigned p = 0; p < NUM_PORTS; p++) check_lists(p, frames);
    check(full_share <= FULL_TARGET, $sformatf("solve activity %0.4f with all active", full_share));
    report_figure("solver, credit and state-RAM activity, all 2048 allocations active",
                  100.0 * full_share, "% of cycles", "<= 35", full_share <= FULL_TARGET, "test");

    // A tenth active, after a fresh start so the lists hold only them
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 0;
    reset_and_wait();
    load_ports(10);
    env.wait_frames(0, 6);
    measure("tenth", tenth_share, counters);
    check(tenth_share <= TENTH_TARGET, $sformatf(
          "solve activity %0.4f with a tenth active", tenth_share));
    report_figure("solver, credit and state-RAM activity, a tenth of allocations active",
                  100.0 * tenth_share, "% of cycles", "<= 6", tenth_share <= TENTH_TARGET, "test");
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check(env.scoreboard.lists_matched[p] == env.scoreboard.lists_seen[p], $sformatf(
            "port %0d: %0d of %0d lists matched the model",
            p,
            env.scoreboard.lists_matched[p],
            env.scoreboard.lists_seen[p]
            ));
    end
  endtask

endclass
