// =============================================================================
// test_commit_during_solve.svh : commits requested around and inside a solve
// =============================================================================

class test_commit_during_solve extends gdb_test_base;

  function new();
    super.new("test_commit_during_solve");
    watchdog_cycles = 40 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int             offsets    [4] = '{-1, 0, 40, 3000};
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

      // Request inside the solve
      env.wait_position(0, cutoff + offsets[i]);
      env.regs.write(env.regs.port_base(0) + env.regs.COMMIT, 32'h1, error);
      check(!error, "commit request refused");
      env.regs.post_commit(0, env.apb.last_edge);

      env.regs.read_port_status(0, count, in_sync, solve_busy);
      if (offsets[i] >= 0 && offsets[i] < 1000) begin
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
      env.wait_frames(0, 1);
    end

    env.wait_frames(0, 2);
    check_lists(0, 10);
  endtask

endclass
