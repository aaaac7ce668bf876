// =============================================================================
// test_sync_loss.svh : sync loss and a moved frame on one port
// =============================================================================

class test_sync_loss extends gdb_test_base;

  localparam int unsigned LOST_PORT = 1;

  function new();
    super.new("test_sync_loss");
    watchdog_cycles = 24 * FRAME_WORDS;
  endfunction

  virtual task body();
    int unsigned        count;
    bit                 in_sync;
    bit                 busy;
    int unsigned        errors;
    int unsigned        losses;
    logic        [15:0] status;

    reset_and_wait();
    bring_up(0, 8, 2, 200);
    bring_up(LOST_PORT, 8, 2, 200);
    env.wait_frames(LOST_PORT, 2);
    env.scoreboard.expect_lists[0] = 1;
    env.scoreboard.expect_lists[LOST_PORT] = 1;
    env.wait_frames(LOST_PORT, 2);
    env.regs.read_event_count(LOST_PORT, env.regs.EVENT_SYNC_ERROR, errors);
    env.regs.read_event_count(LOST_PORT, env.regs.EVENT_SYNC_LOSS, losses);
    env.regs.clear_irq(LOST_PORT, 16'hFFFF);

    // The framer stops its pulses in the middle of a frame. Three frames
    // run on the timer alone and the fourth missed wrap loses sync.
    env.wait_position(LOST_PORT, 5000);
    env.framers[LOST_PORT].sync_on = 0;
    env.scoreboard.expect_lists[LOST_PORT] = 0;
    env.wait_frames(0, 6);
    env.regs.read_port_status(LOST_PORT, count, in_sync, busy);
    check(!in_sync, "port still in sync after six frames without a pulse");
    env.regs.read_event_count(LOST_PORT, env.regs.EVENT_SYNC_ERROR, errors);
    env.regs.read_event_count(LOST_PORT, env.regs.EVENT_SYNC_LOSS, losses);
    check(errors == 4 && losses == 1, $sformatf(
          "%0d sync errors and %0d losses counted, 4 and 1 expected", errors, losses));
    env.regs.read_irq_status(LOST_PORT, status);
    check(status[env.regs.EVENT_SYNC_ERROR] && status[env.regs.EVENT_SYNC_LOSS], $sformatf(
          "IRQ_STATUS %h after the loss", status));

    // The pulses come back 5,000 words later in the frame
    env.framers[LOST_PORT].phase += 5000;
    env.framers[LOST_PORT].sync_on = 1;
    env.wait_frames(LOST_PORT, 2);
    env.regs.read_port_status(LOST_PORT, count, in_sync, busy);
    check(in_sync, "port not back in sync at the first pulse");
    env.scoreboard.expect_lists[LOST_PORT] = 1;
    env.wait_frames(LOST_PORT, 3);
    env.regs.read_event_count(LOST_PORT, env.regs.EVENT_SYNC_ERROR, errors);
    check(errors == 0, $sformatf("%0d sync errors after the acquisition", errors));
    check_lists(0, 10);
    check_lists(LOST_PORT, 6);
  endtask

endclass
