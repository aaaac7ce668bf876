// =============================================================================
// test_table_read_at_copy_end.svh : host table reads held to a copy or sweep end
// =============================================================================

// Every port stays out of sync, so a passed commit swaps when its walk slot
// ends and its copy starts at once.
class test_table_read_at_copy_end extends gdb_test_base;

  // Window 63 of port 3 in bank 1 is word 511 of window copy 0, the last
  // word that the sweep writes
  localparam int unsigned SWEEP_PORT = NUM_PORTS - 1;
  localparam int unsigned SWEEP_WINDOW = WINDOWS_PER_PORT - 1;
  localparam int unsigned COPY_PORT = 0;
  localparam int unsigned WALK_PORT = 1;
  localparam int unsigned LAST_ONU = ONUS_PER_PORT - 1;
  localparam int unsigned LAST_ALLOC = ALLOCS_PER_PORT - 1;
  localparam int unsigned STEP_COPY = 3;

  function new();
    super.new("test_table_read_at_copy_end");
    watchdog_cycles = 200_000;
  endfunction

  virtual function void build();
    foreach (env.framers[p]) env.framers[p].sync_on = 0;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function logic [APB_ADDR_W-1:0] onu_address(int unsigned port, int unsigned onu);
    return env.regs.port_base(port) + env.regs.ONU_TABLE + APB_ADDR_W'(4 * onu);
  endfunction

  function logic [APB_ADDR_W-1:0] sla_address(int unsigned port, int unsigned alloc,
                                              int unsigned word);
    return env.regs.port_base(port) + env.regs.SLA_TABLE +
        APB_ADDR_W'(env.regs.SLA_STRIDE * alloc + 4 * word);
  endfunction

  function logic [APB_ADDR_W-1:0] window_address(int unsigned port, int unsigned window,
                                                 int unsigned word);
    return env.regs.port_base(port) + env.regs.WINDOW_TABLE + APB_ADDR_W'(8 * window + 4 * word);
  endfunction

  // The last ONU word of the port, ONUs 124 to 127, and the last allocation,
  // all with values that differ from round to round
  function void copy_port_tables(int unsigned round);
    gdb_port_setup setup;
    setup = env.setups[COPY_PORT];
    standard_settings(COPY_PORT);
    for (int unsigned o = LAST_ONU - 3; o <= LAST_ONU; o++) begin
      setup.set_onu(o, (o + round) % PROFILES_PER_PORT, 10 * o, 1, POWER_ACTIVE, round + 1,
                    (o + round) % (1 << (round + 1)));
    end
    setup.set_alloc(LAST_ALLOC, LAST_ONU, 1, TIER_BEST_EFFORT, 10 + round, 0, 0, 100 * (round + 1),
                    1000 * (round + 1), 0);
  endfunction

  // Requests a commit that the test expects to pass, without waiting
  task request_commit(int unsigned port);
    bit error;
    env.regs.write(env.regs.port_base(port) + env.regs.COMMIT, 32'h1, error);
    check(!error, $sformatf("port %0d: commit request refused", port));
    env.regs.post_commit(port, env.apb.last_edge);
  endtask

  task wait_for_copy(int unsigned port);
    logic [31:0] status;
    do begin
      env.regs.read_ok(env.regs.port_base(port) + env.regs.COMMIT_STATUS, status);
    end while (!(status[1:0] == 2'd1 && status[3:2] == 2'(STEP_COPY)) && status[1:0] != 2'd2 &&
               status[1:0] != 2'd3);
    check(status[1:0] == 2'd1, $sformatf(
          "port %0d: status %h, no copy step seen before the read", port, status));
  endtask

  task finish_commit(int unsigned port);
    commit_result_t result;
    result = '{default: 0};
    env.regs.wait_commit(port, result);
    check(result.done && result.passed, $sformatf(
          "port %0d: commit done %0d passed %0d code %0d", port, result.done, result.passed,
          result.code));
    if (result.passed) env.regs.commit_passed(port);
  endtask

  // A shadow read issued in the copy waits for its end. The status read
  // right after it must already show the copy done.
  task read_held_by_copy(logic [APB_ADDR_W-1:0] address, logic [31:0] expected, string label);
    logic [31:0] data;
    logic [31:0] status;
    bit          error;
    longint      issued;
    issued = env.sys.edge_now();
    env.regs.read(address, data, error);
    $display("%s: read issued at edge %0d answered at edge %0d after %0d wait states", label, issued,
             env.apb.last_edge, env.apb.last_wait_states);
    env.regs.read_ok(env.regs.port_base(COPY_PORT) + env.regs.COMMIT_STATUS, status);
    check(!error && data == expected, $sformatf(
          "%s: read %h error %0d, %h expected", label, data, error, expected));
    check(status[1:0] == 2'd2, $sformatf("%s: status %h after the held read", label, status));
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  // The read is set up in the first cycle after reset and held through the
  // sweep, which writes the word it reads in the sweep's last cycle
  task sweep_end();
    logic        [31:0] data;
    logic        [31:0] written;
    bit                 error;
    int unsigned        waits;

    written = 32'h3C5A_0F21;
    env.regs.write_ok(window_address(SWEEP_PORT, SWEEP_WINDOW, 0), written);
    env.regs.read_ok(window_address(SWEEP_PORT, SWEEP_WINDOW, 0), data);
    check(data == written, $sformatf("window word reads %h before reset, %h written", data, written));

    env.reset(4, 1, 0, window_address(SWEEP_PORT, SWEEP_WINDOW, 0), '0, data, error, waits);
    $display("sweep: window read at reset release answered after %0d wait states", waits);
    check(!error && data == 0, $sformatf(
          "window word read held through the sweep: %h error %0d, 0 expected", data, error));
    // Served in cycle 512 with the two wait states of a table read, and one
    // more because its word was written in the cycle before
    check(waits == INIT_SWEEP_CYCLES + 2, $sformatf(
          "window read held through the sweep waited %0d cycles, %0d expected",
          waits,
          INIT_SWEEP_CYCLES + 2
          ));
    env.regs.read_ok(window_address(SWEEP_PORT, SWEEP_WINDOW, 1), data);
    check(data == 0, $sformatf("window word 1 reads %h after the sweep", data));
  endtask

  // The walk of another port, queued behind this commit, takes the shared
  // ONU read port from the swap on, so the copy's ONU words can end last
  task copy_end_with_walk();
    logic [31:0] expected;
    copy_port_tables(1);
    env.regs.write_tables(COPY_PORT);
    standard_settings(WALK_PORT);
    standard_population(WALK_PORT, ONUS_PER_PORT, ALLOCS_PER_PORT / ONUS_PER_PORT, 100);
    env.regs.write_tables(WALK_PORT);

    request_commit(COPY_PORT);
    request_commit(WALK_PORT);
    wait_for_copy(COPY_PORT);
    expected = env.setups[COPY_PORT].shadow.onu[LAST_ONU];
    read_held_by_copy(onu_address(COPY_PORT, LAST_ONU), expected, "ONU read held by a copy");
    finish_commit(COPY_PORT);
    finish_commit(WALK_PORT);
  endtask

  // With no walk queued the copy ends with SLA entry 511
  task copy_end_alone();
    logic [$bits(sla_entry_t)-1:0] bits;
    copy_port_tables(2);
    env.regs.write_tables(COPY_PORT);
    request_commit(COPY_PORT);
    wait_for_copy(COPY_PORT);
    bits = env.setups[COPY_PORT].shadow.sla[LAST_ALLOC];
    read_held_by_copy(sla_address(COPY_PORT, LAST_ALLOC, 2), bits[64+:32],
                      "SLA read held by a copy");
    finish_commit(COPY_PORT);
  endtask

  // The held reads of the rounds before, now without a copy
  task read_back();
    logic [$bits(sla_entry_t)-1:0] bits;
    logic [                  31:0] data;
    bits = env.setups[COPY_PORT].active.sla[LAST_ALLOC];
    for (int unsigned w = 0; w < SLA_COLUMNS; w++) begin
      env.regs.read_ok(sla_address(COPY_PORT, LAST_ALLOC, w), data);
      check(data == bits[w*32+:32], $sformatf(
            "SLA entry %0d word %0d reads %h, %h expected", LAST_ALLOC, w, data, bits[w*32+:32]));
    end
    for (int unsigned o = LAST_ONU - 3; o <= LAST_ONU; o++) begin
      env.regs.read_ok(onu_address(COPY_PORT, o), data);
      check(data == env.setups[COPY_PORT].active.onu[o], $sformatf(
            "ONU entry %0d reads %h, %h expected", o, data, env.setups[COPY_PORT].active.onu[o]));
    end
  endtask

  virtual task body();
    reset_and_wait();
    sweep_end();
    copy_end_with_walk();
    copy_end_alone();
    read_back();
  endtask

endclass
