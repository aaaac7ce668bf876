// =============================================================================
// test_eqd_change_against_lc_window.svh : delay changes next to latency-critical windows
// =============================================================================

class test_eqd_change_against_lc_window extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 20;

  int unsigned changes = 8;

  function new();
    super.new("test_eqd_change_against_lc_window");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             error;
    onu_live_t      live;

    reset_and_wait();
    standard_settings(0);
    standard_population(0, 16, 2, 900);
    env.setups[0].set_onu(WINDOW_ONU, 1, 100);
    spread_windows(0, 0, 6, WINDOW_ONU, 40, 48);
    env.configure_port(0, result);
    env.seed_reports(0);
    env.hints.hints_on = 1;
    arm_lists(0);
    env.wait_frames(0, 1);

    // A delay at either end of its range, written at a random point of the
    // frame. Writes inside a solve wait for its end.
    for (int unsigned i = 0; i < changes; i++) begin
      int unsigned onu;
      int unsigned eqd;
      onu = i % 3 == 2 ? WINDOW_ONU : $urandom_range(15);
      case (i % 3)
        0: eqd = 0;
        1: eqd = eqd_max;
        default: eqd = $urandom_range(eqd_max);
      endcase
      env.wait_position(0, $urandom_range(FRAME_WORDS - 1));
      env.regs.write_live_delay(0, onu, eqd, 1, error);
      check(!error, $sformatf("delay write of ONU %0d refused", onu));
      env.wait_frames(0, 1);
    end

    // A delay above the limit is refused and changes nothing
    env.regs.write(env.regs.live_address(0, 3, 0), {7'h0, 1'b1, 7'h0, 17'(eqd_max + 1)}, error);
    check(error, "delay above EQD_LIMIT accepted");
    env.regs.read_live(0, 3, live, error);
    check(!error && live.eqd == env.setups[0].live[3].eqd, $sformatf(
          "ONU 3 delay %0d after a refused write, %0d expected", live.eqd, env.setups[0].live[3].eqd
          ));

    env.wait_frames(0, 2);
    check_lists(0, changes);
    check(env.scoreboard.hints_taken != 0, "no hint was taken");
  endtask

endclass
