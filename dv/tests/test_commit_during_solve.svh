// =============================================================================
// test_commit_during_solve.svh : commits requested around and inside a solve
// =============================================================================

// The first requests fall around the cutoff. A request made at position
// FRAME_WORDS - 10,000 + o ends its walk slot about o + 5 cycles after the
// next frame start strobe, so the others land from four cycles before the
// strobe to three after it, which decides the frame of the swap.

class test_commit_during_solve extends gdb_test_base;

  localparam int unsigned COMMIT_SLOT = 10000;

  function new();
    super.new("test_commit_during_solve");
    watchdog_cycles = 80 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int             offsets    [12] = '{-1, 0, 40, 3000, -9, -8, -7, -6, -5, -4, -3, -2};
    int unsigned    position;
    longint         request_edge;
    bit             error;
    int unsigned    count;
    bit             in_sync;
    bit             solve_busy;
    int unsigned    refused;

    setup = env.setups[0];
    reset_and_wait();
    bring_up(0, 8, 3, 150);
    arm_lists(0);
    env.wait_frames(0, 1);

    foreach (offsets[i]) begin
      // New weights and peak rates in the shadow, written before the cutoff
      env.wait_position(0, 2000);
      for (int unsigned a = 0; a < setup.allocs_used; a++) begin
        if (setup.shadow.sla[a].tier != TIER_NONE) begin
          setup.shadow.sla[a].weight = WEIGHT_W'($urandom_range(255, 1));
          setup.shadow.sla[a].peak_rate = RATE_W'($urandom_range(1200, 100));
          env.regs.write_sla(0, a);
        end
      end

      // Request inside the solve, or ending its slot next to a frame start
      position = i < 4 ? cutoff + offsets[i] : FRAME_WORDS - COMMIT_SLOT + offsets[i];
      env.wait_position(0, position);
      env.regs.write(env.regs.port_base(0) + env.regs.COMMIT, 32'h1, error);
      check(!error, "commit request refused");
      request_edge = env.apb.last_edge;
      env.regs.post_commit(0, request_edge);

      env.regs.read_port_status(0, count, in_sync, solve_busy);
      if (i < 4 && offsets[i] >= 0 && offsets[i] < 1000) begin
        check(solve_busy, $sformatf("no solve running %0d cycles after the cutoff", offsets[i]));
      end

      // Shadow writes are refused until the copy ends
      env.regs.write(env.regs.port_base(0) + env.regs.SLA_TABLE + 12, setup.shadow.sla[0][127:96],
                     error);
      check(error, "shadow write accepted during a busy commit");

      result = '{default: 0};
      env.regs.wait_commit(0, result);
      check(result.passed, $sformatf(
            "commit %0d not passed, code %0d entry %0d", i, result.code, result.entry));
      env.regs.commit_passed(0);
      env.regs.read_event_count(0, env.regs.EVENT_REFUSED_WRITE, refused);
      check(refused == 1, $sformatf("%0d refused writes counted, 1 expected", refused));
      $display("commit %0d requested at position %0d, request edge %0d", i, position,
               request_edge);
      env.wait_frames(0, 1);
    end

    env.wait_frames(0, 2);
    check_lists(0, 28);
  endtask

endclass
