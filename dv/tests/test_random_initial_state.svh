// =============================================================================
// test_random_initial_state.svh : traffic from a random initial state
// =============================================================================

// Run with the simulator's random initial register state. Reset and the
// sweep must bring every control flop and RAM to a known state.
class test_random_initial_state extends gdb_test_base;

  function new();
    super.new("test_random_initial_state");
    watchdog_cycles = 14 * FRAME_WORDS;
  endfunction

  virtual task body();
    logic [31:0] data;

    env.reset_plain(4);
    env.regs.read_ok(env.regs.BLOCK_ID, data);
    check(data == env.regs.BLOCK_ID_VALUE, $sformatf("BLOCK_ID %h", data));
    env.regs.read_ok(env.regs.port_base(2) + env.regs.IRQ_STATUS, data);
    check(data == 0, $sformatf("port 2 IRQ_STATUS %h after reset", data));

    bring_up(0, 10, 3, 200);
    bring_up(2, 6, 2, 400);
    env.wait_frames(2, 2);
    env.scoreboard.expect_lists[0] = 1;
    env.scoreboard.expect_lists[2] = 1;
    env.wait_frames(2, 5);
    check_lists(0, 4);
    check_lists(2, 4);
  endtask

endclass
