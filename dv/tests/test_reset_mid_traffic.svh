// =============================================================================
// test_reset_mid_traffic.svh : resets under traffic and accesses right after
// =============================================================================

class test_reset_mid_traffic extends gdb_test_base;

  // A transfer started in cycle 0 after reset is held through the sweep
  localparam int unsigned SWEEP_WAITS = 512;

  function new();
    super.new("test_reset_mid_traffic");
    watchdog_cycles = 40 * FRAME_WORDS;
  endfunction

  task traffic();
    for (int unsigned p = 0; p < 2; p++) bring_up(p, 8, 3, 250);
    env.wait_frames(1, 2);
    env.scoreboard.expect_lists[0] = 1;
    env.scoreboard.expect_lists[1] = 1;
    env.wait_frames(1, 3);
  endtask

  // Every ready stays low through the 512 cycles of the sweep
  task watch_sweep();
    int unsigned high;
    high = 0;
    while (!(env.sys.rst_n === 1'b1 && env.sys.edge_now() == 0)) @(posedge env.sys.i_clk);
    while (env.sys.edge_now() < SWEEP_WAITS) begin
      if (env.hint_bus.ready === 1'b1) high++;
      foreach (env.port_bus[p]) begin
        if (env.port_bus[p].report_ready === 1'b1 || env.port_bus[p].burst_event_ready === 1'b1)
          high++;
      end
      @(posedge env.sys.i_clk);
    end
    check(high == 0, $sformatf("stream readies high in %0d port-cycles of the sweep", high));
  endtask

  task disarm();
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 0;
  endtask

  // Registers read their reset values after the sweep
  task check_reset_values();
    logic           [31:0] data;
    int unsigned           count;
    bit                    in_sync;
    bit                    solve_busy;
    commit_result_t        status;
    onu_live_t             live;
    bit                    error;

    env.regs.read_ok(env.regs.STATUS, data);
    check(data[0] == 1'b1, "STATUS ready low after the sweep");
    env.regs.read_ok(env.regs.VERSION, data);
    check(data == env.regs.VERSION_VALUE, $sformatf("VERSION %h after reset", data));
    for (int unsigned p = 0; p < 2; p++) begin
      env.regs.read_port_status(p, count, in_sync, solve_busy);
      check(count == 0 && !in_sync && !solve_busy, $sformatf(
            "port %0d status count %0d sync %0d busy %0d after reset", p, count, in_sync, solve_busy
            ));
      env.regs.read_commit_status(p, status);
      check(status.state == COMMIT_IDLE, $sformatf(
            "port %0d commit state %0d after reset", p, status.state));
      env.regs.read_ok(env.regs.port_base(p) + env.regs.TIMING, data);
      check(data == 0, $sformatf("port %0d TIMING %h after reset", p, data));
      env.regs.read_ok(env.regs.port_base(p) + env.regs.SLA_TABLE, data);
      check(data == 0, $sformatf("port %0d SLA entry 0 word 0 %h after the sweep", p, data));
      env.regs.read_live(p, 1, live, error);
      check(!error && live == '0, $sformatf("port %0d ONU 1 live state %h after reset", p, live));
      env.regs.read_ok(env.regs.port_base(p) + env.regs.IRQ_STATUS, data);
      check(data == 0, $sformatf("port %0d IRQ_STATUS %h after reset", p, data));
    end
    check(env.apb_bus.irq === 1'b0, "irq high after reset");
  endtask

  virtual task body();
    logic        [31:0] data;
    bit                 error;
    int unsigned        waits;
    bit                 streaming;

    reset_and_wait();
    traffic();

    // Reset while port 0 streams a list, with a read in the first cycle after
    repeat (2 * FRAME_WORDS) begin
      if (env.port_bus[0].grant_valid === 1'b1) break;
      @(posedge env.sys.i_clk);
    end
    check(env.port_bus[0].grant_valid === 1'b1, "port 0 streamed no list to reset into");
    repeat (3) @(posedge env.sys.i_clk);
    disarm();
    fork
      watch_sweep();
    join_none
    env.reset(4, 1, 0, env.regs.BLOCK_ID, '0, data, error, waits);
    check(!error && data == env.regs.BLOCK_ID_VALUE, $sformatf(
          "read at reset release: data %h error %0d", data, error));
    check(waits == SWEEP_WAITS, $sformatf(
          "read at reset release waited %0d cycles, %0d expected", waits, SWEEP_WAITS));
    streaming = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) streaming |= env.port_bus[p].grant_valid === 1'b1;
    check(!streaming, "a grant stream is still valid after reset");
    check_reset_values();
    traffic();

    // Reset inside a solve, with a write in the first cycle after
    env.wait_position(0, cutoff + 50);
    disarm();
    fork
      watch_sweep();
    join_none
    env.reset(20, 1, 1, env.regs.port_base(1) + env.regs.IRQ_MASK, 32'h0000_A5A5, data, error,
              waits);
    check(!error, "write at reset release answered with PSLVERR");
    check(waits == SWEEP_WAITS, $sformatf(
          "write at reset release waited %0d cycles, %0d expected", waits, SWEEP_WAITS));
    env.regs.read_ok(env.regs.port_base(1) + env.regs.IRQ_MASK, data);
    check(data == 32'h0000_A5A5, $sformatf("IRQ_MASK %h after a write at reset release", data));
    env.regs.write_ok(env.regs.port_base(1) + env.regs.IRQ_MASK, 32'h0);
    traffic();

    // Reset while reports and events queue, held for one cycle only
    env.wait_position(1, 1000);
    disarm();
    env.reset_plain(1);
    env.regs.wait_ready();
    traffic();

    for (int unsigned p = 0; p < 2; p++) begin
      check(env.scoreboard.lists_matched[p] == env.scoreboard.lists_seen[p], $sformatf(
            "port %0d: %0d of %0d lists matched the model",
            p,
            env.scoreboard.lists_matched[p],
            env.scoreboard.lists_seen[p]
            ));
    end
  endtask

endclass
