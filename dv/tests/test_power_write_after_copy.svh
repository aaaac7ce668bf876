// =============================================================================
// test_power_write_after_copy.svh : power writes across a held report's wake
// =============================================================================

// A report of a doze ONU's reporting allocation arrives in the SLA copy
// after a bank swap at a frame start, so it waits behind the swap frame's
// poll sweep. In every commit the host writes the ONU's power state, doze
// with no wake request, in one cycle of the span from two cycles before the
// earliest write of the report's wake to two cycles after the latest one.
// A write up to the earliest wake cycle comes first and the ONU stays
// awake, a write after the latest one clears the flag, and in between
// either order is allowed (specification, section 14.2). The awake flag is
// read once the wake can no longer come and must be one the model allows.
// The first pass commits the same bank every time. The second pass
// alternates with a bank that disables the upper half of the polled
// allocations, so the sweep after the swap finds their groups empty. Four
// frames without a commit come first, with the report behind the frame
// start's sweep alone.
class test_power_write_after_copy extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned DOZE_ONU = 1;
  localparam int unsigned POLL_ONU = 2;
  localparam int unsigned WAKE_ALLOC = 3;
  localparam int unsigned POLL_FIRST = 64;
  localparam int unsigned POLL_LAST = 447;
  localparam int unsigned POLL_SPLIT = 256;
  localparam int unsigned HIGH = 200000;
  localparam int unsigned REPORT_DELAY = 8;
  localparam int unsigned REQUEST_POSITION = 22000;

  // Idle cycles of the sweep, one per group of 32 allocations at most
  localparam int unsigned SHIFT_MOST = ALLOCS_PER_PORT / 32;
  localparam int FIRST_OFFSET = -2;
  localparam int LAST_OFFSET = SHIFT_MOST + 2;

  int          write_lead;
  int unsigned commits;
  int unsigned stayed_awake;
  int unsigned cleared;
  int unsigned open_orders;
  int          last_awake_offset [3];

  function new();
    super.new("test_power_write_after_copy");
    watchdog_cycles = 64 * FRAME_WORDS;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  task write_upper_half(bit enable);
    for (int unsigned a = POLL_SPLIT; a <= POLL_LAST; a++) begin
      env.setups[PORT].shadow.sla[a].enable = enable;
      env.regs.write_sla(PORT, a);
    end
  endtask

  // ===========================================================================
  // One commit
  // ===========================================================================

  // Writes the power state at the given offset from the earliest write of
  // the report's wake, and reads the awake flag once the wake can no longer
  // come. A write up to the earliest cycle leaves the ONU awake, one after
  // the latest cycle clears it, and the model judges the cycles between.
  task write_and_judge(int offset, longint earliest, string label, int unsigned pass);
    longint    target;
    longint    wake_last;
    onu_live_t live;
    bit        error;

    target = earliest + offset;
    if (env.sys.edge_now() + write_lead >= target) begin
      fail($sformatf("%s: cycle %0d of the power write already passed", label, target));
      return;
    end
    while (env.sys.edge_now() + write_lead < target) env.wait_cycles(1);
    env.regs.write_live_power(PORT, DOZE_ONU, POWER_DOZE, 0, 0, error);
    check(!error && env.apb.last_edge == target, $sformatf(
          "%s: power write in cycle %0d, cycle %0d wanted", label, env.apb.last_edge, target));
    while (env.model.now < target) env.wait_cycles(1);
    if (env.model.awake_open_until(PORT, DOZE_ONU) >= 0) open_orders++;
    env.regs.settle_awake(PORT, DOZE_ONU, target);

    wake_last = earliest + SHIFT_MOST;
    while (env.sys.edge_now() <= wake_last + 2) env.wait_cycles(1);
    env.regs.read_live(PORT, DOZE_ONU, live, error);
    check(!error && live.awake == env.model.port[PORT].live[DOZE_ONU].awake, $sformatf(
          "%s: awake reads %0d, model %0d", label, live.awake,
          env.model.port[PORT].live[DOZE_ONU].awake));
    if (offset <= 0) begin
      check(live.awake, $sformatf("%s: a write before the wake cleared awake", label));
    end
    if (offset > int'(SHIFT_MOST)) begin
      check(!live.awake, $sformatf("%s: a write after the latest wake left the ONU awake", label));
    end
    if (live.awake) begin
      stayed_awake++;
      if (offset > last_awake_offset[pass]) last_awake_offset[pass] = offset;
    end else begin
      cleared++;
    end
    $display("[%0d] %s: earliest wake %0d, power write %0d, awake %0d", env.sys.edge_now(), label,
             earliest, target, live.awake);
  endtask

  // Requests the commit, waits for the model's swap and queues the report
  // into the copy. The report is the first word behind the sweep, which
  // the model starts in the cycle after the last copy word.
  task commit_and_write(int offset, int unsigned pass);
    commit_result_t result;
    longint         swap_tick;
    longint         copy_last;
    bit             error;

    // Asleep and not awake before the swap
    env.regs.write_live_power(PORT, DOZE_ONU, POWER_DOZE, 0, 0, error);
    check(!error, "power write before the commit refused");

    env.wait_position(PORT, REQUEST_POSITION);
    result = '{default: 0};
    env.regs.write(env.regs.port_base(PORT) + env.regs.COMMIT, 32'h1, error);
    result.request_cycle = env.apb.last_edge;
    if (error) begin
      fail("commit request refused");
      return;
    end
    env.regs.post_commit(PORT, result.request_cycle);

    while (env.model.port[PORT].pending == null) env.wait_cycles(1);
    while (env.model.port[PORT].pending != null) env.wait_cycles(1);
    swap_tick = env.sys.edges_total;
    env.framers[PORT].queue_report(WAKE_ALLOC, OCC_W'(HIGH), TAG_W'(env.model.superframe(PORT)),
                                   swap_tick + REPORT_DELAY);
    copy_last = env.model.copy_end(PORT);
    while (env.model.now <= copy_last) env.wait_cycles(1);
    write_and_judge(offset, env.model.port[PORT].sweep_end + 2,
                    $sformatf("pass %0d offset %0d", pass, offset), pass);

    env.regs.wait_commit(PORT, result);
    check(result.done && result.passed, $sformatf("offset %0d: commit did not pass", offset));
    if (result.passed) env.regs.commit_passed(PORT);
    commits++;
  endtask

  // A frame without a commit, where the report waits behind the frame
  // start's sweep alone
  task frame_write(int offset);
    bit error;
    env.regs.write_live_power(PORT, DOZE_ONU, POWER_DOZE, 0, 0, error);
    env.wait_frames(PORT, 1);
    env.framers[PORT].queue_report(WAKE_ALLOC, OCC_W'(HIGH), TAG_W'(env.model.superframe(PORT)),
                                   env.sys.edges_total + 3);
    env.wait_cycles(6);
    write_and_judge(offset, env.model.port[PORT].sweep_end + 2,
                    $sformatf("frame offset %0d", offset), 2);
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    longint         call_cycle;
    bit             error;

    setup = env.setups[PORT];
    reset_and_wait();
    standard_settings(PORT);
    setup.shadow.cfg.poll_slots = 64;
    setup.set_onu(DOZE_ONU, 1, 20, 1, POWER_DOZE, 8, 255);
    setup.set_onu(POLL_ONU, 2, 40);
    env.populations[PORT].behaviour[POLL_ONU] = ONU_SILENT;
    setup.set_alloc(WAKE_ALLOC, DOZE_ONU, 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
    for (int unsigned a = POLL_FIRST; a <= POLL_LAST; a++) begin
      setup.set_alloc(a, POLL_ONU, 1, TIER_BEST_EFFORT, 1, 0, 0, 100, 1000);
    end
    env.configure_port(PORT, result);
    arm_lists(PORT);

    // Cycles from the call of a live write to the edge that completes it
    env.wait_position(PORT, 1000);
    call_cycle = env.sys.edge_now();
    env.regs.write_live_power(PORT, DOZE_ONU, POWER_DOZE, 0, 0, error);
    write_lead = int'(env.apb.last_edge - call_cycle);
    check(!error && write_lead > 0 && write_lead < 8, $sformatf(
          "live write took %0d cycles", write_lead));

    last_awake_offset = '{FIRST_OFFSET - 1, FIRST_OFFSET - 1, FIRST_OFFSET - 1};
    for (int offset = -1; offset <= 2; offset++) frame_write(offset);

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      commit_and_write(offset, 0);
    end
    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      write_upper_half(offset % 2 == 0);
      commit_and_write(offset, 1);
    end
    env.wait_frames(PORT, 2);

    check_lists(PORT, commits);
    check(stayed_awake != 0 && cleared != 0, $sformatf(
          "%0d writes left the ONU awake and %0d cleared it", stayed_awake, cleared));
    $display("test_power_write_after_copy: %0d commits, %0d orders left open", commits,
             open_orders);
    $display("test_power_write_after_copy: last offset awake %0d, %0d and %0d",
             last_awake_offset[0], last_awake_offset[1], last_awake_offset[2]);
  endtask

endclass
