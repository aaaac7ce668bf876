// =============================================================================
// test_power_wake.svh : wake windows, waking and the activity counters
// =============================================================================

// Reports arrive only in the grants that carry them, so a dozing or
// sleeping ONU reports only when it is granted. The sleeping ONU gets a
// full buffer and wakes by its own report in its wake window, and the
// second dozing ONU is woken by the host. The activity counters are read
// over a window with every port disabled, over an idle stretch of the
// running port and over a whole frame.
class test_power_wake extends gdb_test_base;

  localparam int unsigned ACTIVE_ONUS = 4;
  localparam int unsigned DOZE_ONU = 4;
  localparam int unsigned SLEEP_ONU = 5;
  localparam int unsigned HOST_ONU = 6;
  localparam int unsigned WAKE_ONUS = 3;
  localparam int unsigned IDLE_WINDOW = 3000;
  localparam int unsigned FULL_BUFFER = 60000;

  int unsigned wake_log2   [WAKE_ONUS] = '{2, 3, 3};
  int unsigned wake_phase  [WAKE_ONUS] = '{1, 2, 5};
  int unsigned granted     [WAKE_ONUS] [$];
  int unsigned lists_checked;

  function new();
    super.new("test_power_wake");
    watchdog_cycles = 60 * FRAME_WORDS;
  endfunction

  function bit wake_window(int unsigned onu, int unsigned frame);
    int unsigned k;
    k = onu - DOZE_ONU;
    return (frame % (1 << wake_log2[k])) == wake_phase[k];
  endfunction

  // Next frame from the given one that is a wake window of the ONU
  function int unsigned next_wake(int unsigned onu, int unsigned frame);
    int unsigned candidate;
    candidate = frame;
    while (!wake_window(onu, candidate)) candidate++;
    return candidate;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0) return;
    check(expected != null, "list without an expected list, so no invariant check");
    if (expected == null) return;
    lists_checked++;
    foreach (list.grants[i]) begin
      int unsigned onu;
      onu = list.grants[i].onu;
      if (list.grants[i].kind > GRANT_WINDOW || onu < DOZE_ONU || onu > HOST_ONU) continue;
      if (granted[onu-DOZE_ONU].size() == 0 ||
          granted[onu-DOZE_ONU][$] != expected.frame_count) begin
        granted[onu-DOZE_ONU].push_back(expected.frame_count);
      end
    end
  endfunction

  // Frames in the range in which the ONU was granted outside its wake windows
  function int unsigned grants_outside(int unsigned onu, int unsigned first, int unsigned last);
    int unsigned total;
    int unsigned frames[$];
    frames = granted[onu-DOZE_ONU];
    foreach (frames[i]) begin
      if (frames[i] >= first && frames[i] <= last && !wake_window(onu, frames[i])) total++;
    end
    return total;
  endfunction

  function bit granted_in(int unsigned onu, int unsigned frame);
    int unsigned frames[$];
    frames = granted[onu-DOZE_ONU];
    foreach (frames[i]) if (frames[i] == frame) return 1;
    return 0;
  endfunction

  task check_awake(int unsigned onu, bit awake, string label);
    onu_live_t live;
    bit        error;
    env.regs.read_live(0, onu, live, error);
    check(!error && live.awake == awake && live.awake == env.model.port[0].live[onu].awake,
          $sformatf("%s: ONU %0d awake reads %0d, %0d expected, model %0d", label, onu, live.awake,
                    awake, env.model.port[0].live[onu].awake));
  endtask

  // ===========================================================================
  // Activity
  // ===========================================================================

  task read_window(output longint counters[gdb_reg_model::ACTIVITY_COUNTERS],
                   output longint elapsed);
    longint cleared;
    env.regs.clear_activity();
    cleared = env.apb.last_edge;
    env.wait_cycles(IDLE_WINDOW);
    env.regs.read_activity(counters);
    elapsed = env.apb.last_edge - cleared;
  endtask

  // Nothing is enabled and every group sleeps
  task check_idle(longint counters[gdb_reg_model::ACTIVITY_COUNTERS], longint elapsed,
                  string label);
    check(counters[0] > 0 && counters[0] <= elapsed, $sformatf(
          "%s: cycles counter %0d over %0d cycles", label, counters[0], elapsed));
    for (int unsigned i = 1; i < gdb_reg_model::ACTIVITY_COUNTERS; i++) begin
      check(counters[i] == 0, $sformatf("%s: activity counter %0d reads %0d", label, i, counters[i]
            ));
    end
  endtask

  function longint most(longint a, longint b, longint c = 0, longint d = 0);
    longint result;
    result = a;
    if (b > result) result = b;
    if (c > result) result = c;
    if (d > result) result = d;
    return result;
  endfunction

  // The groups are awake exactly while their units are enabled
  task check_frame_activity(longint counters[gdb_reg_model::ACTIVITY_COUNTERS], string label);
    longint solver;
    longint credit;
    longint monitor;
    longint placer;
    longint grant;
    longint supervisor;
    longint occupancy;
    longint credit_group;
    longint estimate;
    longint work;
    longint active_tables;
    longint lists;
    longint state;
    solver        = counters[ACTIVITY_SOLVER];
    credit        = counters[ACTIVITY_CREDIT];
    monitor       = counters[ACTIVITY_MONITOR];
    placer        = counters[ACTIVITY_PLACER];
    grant         = counters[ACTIVITY_GRANT_OUTPUT];
    supervisor    = counters[ACTIVITY_SUPERVISOR];
    occupancy     = counters[ACTIVITY_GROUP_OCCUPANCY];
    credit_group  = counters[ACTIVITY_GROUP_CREDIT];
    estimate      = counters[ACTIVITY_GROUP_ESTIMATE];
    work          = counters[ACTIVITY_GROUP_WORK];
    active_tables = counters[14];
    lists         = counters[16];
    state         = counters[ACTIVITY_STATE_RAMS];

    for (int unsigned i = 1; i < gdb_reg_model::ACTIVITY_COUNTERS; i++) begin
      check(counters[i] <= counters[0], $sformatf(
            "%s: counter %0d reads %0d, above the cycles %0d", label, i, counters[i], counters[0]));
    end
    check(solver != 0 && credit != 0 && placer != 0 && grant != 0 && supervisor != 0 &&
          counters[ACTIVITY_INGRESS] != 0, $sformatf(
          "%s: a unit never enabled over a frame with traffic", label));
    check(work == solver, $sformatf("%s: work group %0d, solver %0d", label, work, solver));
    check(credit_group == credit, $sformatf(
          "%s: credit group %0d, credit engine %0d", label, credit_group, credit));
    check(counters[17] == supervisor, $sformatf(
          "%s: supervisor group %0d, supervisor %0d", label, counters[17], supervisor));
    check(estimate >= most(monitor, solver) && estimate <= monitor + solver, $sformatf(
          "%s: estimate group %0d, monitor %0d, solver %0d", label, estimate, monitor, solver));
    check(occupancy >= solver, $sformatf(
          "%s: occupancy group %0d, solver %0d", label, occupancy, solver));
    check(active_tables >= most(solver, credit, placer, grant), $sformatf(
          "%s: active tables group %0d below a unit's enable", label, active_tables));
    check(lists >= most(placer, grant, supervisor) && lists <= placer + grant + supervisor,
          $sformatf("%s: lists group %0d, placer %0d, grant output %0d, supervisor %0d", label,
                    lists, placer, grant, supervisor));
    check(state >= most(occupancy, credit_group, estimate, work) &&
          state <= occupancy + credit_group + estimate + work, $sformatf(
          "%s: state RAMs %0d against the groups", label, state));
    check(counters[ACTIVITY_SOLVE] >= most(solver, credit, state) &&
          counters[ACTIVITY_SOLVE] <= solver + credit + state, $sformatf(
          "%s: solve activity %0d against solver, credit and state RAMs", label,
          counters[ACTIVITY_SOLVE]));
    check(counters[15] == 0, $sformatf("%s: shadow tables awake %0d cycles", label, counters[15]));
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    commit_result_t        result;
    gdb_port_setup         setup;
    gdb_onu_population     population;
    longint                counters      [gdb_reg_model::ACTIVITY_COUNTERS];
    longint                elapsed;
    longint                cleared;
    bit                    error;
    int unsigned           frame;
    int unsigned           sleep_full_frame;
    int unsigned           sleep_woken_in;
    int unsigned           sleep_drained_frame;
    int unsigned           sleep_cleared_in;
    int unsigned           host_woken_frame;
    int unsigned           host_cleared_in;

    setup = env.setups[0];
    population = env.populations[0];
    reset_and_wait();

    // Every port disabled
    read_window(counters, elapsed);
    check_idle(counters, elapsed, "ports disabled");

    standard_settings(0);
    standard_population(0, ACTIVE_ONUS, 1, 200);
    setup.set_onu(DOZE_ONU, 1, 30, 1, POWER_DOZE, wake_log2[0], wake_phase[0]);
    setup.set_onu(SLEEP_ONU, 2, 60, 1, POWER_SLEEP, wake_log2[1], wake_phase[1]);
    setup.set_onu(HOST_ONU, 3, 90, 1, POWER_DOZE, wake_log2[2], wake_phase[2]);
    for (int unsigned onu = DOZE_ONU; onu <= HOST_ONU; onu++) begin
      setup.set_alloc(onu, onu, 1, TIER_BEST_EFFORT, 20, 0, 0, 300, 300);
    end
    population.set_load(DOZE_ONU, 100);

    // Below the wake threshold, and reported in every wake window, so the
    // host-woken ONU has demand as soon as it is eligible
    population.backlog[HOST_ONU] = 3000;
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);

    // Wake windows only
    env.wait_frames(0, 8);

    // Full buffer: woken by the report of its next wake window, and granted
    // in the frame after it
    frame = env.model.superframe(0);
    while (wake_window(SLEEP_ONU, frame) || wake_window(SLEEP_ONU, frame + 1)) begin
      env.wait_frames(0, 1);
      frame = env.model.superframe(0);
    end
    env.wait_position(0, 10);
    sleep_full_frame = env.model.superframe(0);
    population.backlog[SLEEP_ONU] = FULL_BUFFER;
    sleep_woken_in = next_wake(SLEEP_ONU, sleep_full_frame);
    while (env.model.superframe(0) <= sleep_woken_in) env.wait_frames(0, 1);
    env.wait_position(0, 1000);
    check_awake(SLEEP_ONU, 1, "full buffer");

    // Host request outside the wake windows of the second dozing ONU
    frame = env.model.superframe(0);
    while (wake_window(HOST_ONU, frame) || wake_window(HOST_ONU, frame + 1)) begin
      env.wait_frames(0, 1);
      frame = env.model.superframe(0);
    end
    env.wait_position(0, 5000);
    host_woken_frame = env.model.superframe(0);
    env.regs.write_live_power(0, HOST_ONU, POWER_DOZE, 0, 1, error);
    check(!error, "wake request refused");
    check_awake(HOST_ONU, 1, "host request");
    host_cleared_in = next_wake(HOST_ONU, host_woken_frame + 1);

    // The sleeping ONU's buffer drains, so its next wake window clears it
    env.wait_frames(0, 1);
    env.wait_position(0, 10);
    sleep_drained_frame = env.model.superframe(0);
    population.backlog[SLEEP_ONU] = 0;
    sleep_cleared_in = next_wake(SLEEP_ONU, sleep_drained_frame + 1);

    // Idle stretch of the running port, between the write-back and the deadline
    env.wait_position(0, cutoff + 6000);
    read_window(counters, elapsed);
    check_idle(counters, elapsed, "port idle");

    // A whole frame
    env.wait_position(0, cutoff + 8000);
    env.regs.clear_activity();
    cleared = env.apb.last_edge;
    env.wait_frames(0, 1);
    env.wait_position(0, cutoff + 8000);
    env.regs.read_activity(counters);
    check(counters[0] >= FRAME_WORDS - 16 && counters[0] <= env.apb.last_edge - cleared, $sformatf(
          "cycles counter %0d over a frame", counters[0]));
    check_frame_activity(counters, "one frame");
    $display("activity over one frame: cycles %0d, solver %0d, placer %0d, state RAMs %0d",
             counters[ACTIVITY_CYCLES], counters[ACTIVITY_SOLVER], counters[ACTIVITY_PLACER],
             counters[ACTIVITY_STATE_RAMS]);

    while (env.model.superframe(0) <= host_cleared_in || env.model.superframe(0) <=
           sleep_cleared_in) begin
      env.wait_frames(0, 1);
    end
    env.wait_position(0, 1000);
    check_awake(HOST_ONU, 0, "after the host-woken ONU's wake window");
    check_awake(SLEEP_ONU, 0, "after the drained ONU's wake window");
    env.wait_frames(0, 10);

    $display("sleeping ONU woken in frame %0d and cleared in %0d, host-woken ONU woken in %0d and cleared in %0d",
             sleep_woken_in, sleep_cleared_in, host_woken_frame, host_cleared_in);
    check_lists(0, 30);
    check(lists_checked == env.scoreboard.lists_seen[0], $sformatf(
          "%0d of %0d lists seen by the invariant checker", lists_checked,
          env.scoreboard.lists_seen[0]));
    check(env.scoreboard.invariant_errors == 0, "invariant errors");
    check(grants_outside(DOZE_ONU, 0, 'hFFFF) == 0, "dozing ONU granted outside its wake windows");
    check(granted[0].size() != 0, "dozing ONU never granted");
    check(grants_outside(SLEEP_ONU, 0, sleep_woken_in) == 0,
          "sleeping ONU granted outside its wake windows before its full buffer");
    check(granted_in(SLEEP_ONU, sleep_woken_in) && granted_in(SLEEP_ONU, sleep_woken_in + 1),
          $sformatf("sleeping ONU not granted in wake window %0d and the frame after",
                    sleep_woken_in));
    check(grants_outside(SLEEP_ONU, sleep_cleared_in + 1, 'hFFFF) == 0,
          "sleeping ONU granted outside its wake windows after the clear");
    check(grants_outside(HOST_ONU, 0, host_woken_frame) == 0,
          "host-woken ONU granted outside its wake windows before the request");
    check(granted_in(HOST_ONU, host_woken_frame + 1), $sformatf(
          "host-woken ONU not granted in frame %0d", host_woken_frame + 1));
    check(grants_outside(HOST_ONU, host_cleared_in + 1, 'hFFFF) == 0,
          "host-woken ONU granted outside its wake windows after the clear");
  endtask

endclass
