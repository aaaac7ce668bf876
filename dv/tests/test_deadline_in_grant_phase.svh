// =============================================================================
// test_deadline_in_grant_phase.svh : deadline while the solve sends its grants
// =============================================================================

// The stall holds the solve in its Grant phase until the deadline passes.
// The abandoned solve writes nothing back, so the lists that follow must
// match a model that never applied it, and the port is busy at the deadline.
class test_deadline_in_grant_phase extends test_fallback_missed_deadline;

  function new();
    super.new("test_deadline_in_grant_phase");
    missed = '{0, 1, 0, 0, 1, 0, 0};
  endfunction

  virtual task frame_changes();
    super.frame_changes();
    if (missed[frame_index]) begin
      fork
        check_busy();
      join_none
    end
  endtask

  task check_busy();
    int unsigned count;
    bit          in_sync;
    bit          solve_busy;
    env.wait_position(LATE_PORT, env.setups[LATE_PORT].active.cfg.deadline - 200);
    env.regs.read_port_status(LATE_PORT, count, in_sync, solve_busy);
    check(solve_busy, "no solve running 200 cycles before the missed deadline");
  endtask

endclass
