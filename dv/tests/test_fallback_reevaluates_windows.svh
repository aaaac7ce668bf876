// =============================================================================
// test_fallback_reevaluates_windows.svh : fallback windows evaluated per frame
// =============================================================================

// Fixed windows get periods up to eight frames. In every frame the window
// ONU gets a new delay and the dozing ONU a new wake request, so each
// fallback of a run must restate phase, eligibility and start for its frame.
class test_fallback_reevaluates_windows extends test_fallback_missed_deadline;

  function new();
    super.new("test_fallback_reevaluates_windows");
    missed = '{0, 1, 1, 1, 1, 1, 0, 1, 0, 0};
    period_most = 3;
  endfunction

  virtual task frame_changes();
    bit error;
    super.frame_changes();
    env.regs.write_live_power(LATE_PORT, DOZE_ONU, POWER_DOZE, 0, $urandom_range(1), error);
    check(!error, "wake write refused");
  endtask

endclass
