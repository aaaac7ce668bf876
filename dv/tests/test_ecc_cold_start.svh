// =============================================================================
// test_ecc_cold_start.svh : no error after reset from random RAM contents
// =============================================================================

// The macro models start with unknown contents, which stand in for random
// ones: a word that the sweep missed would read unknown flags. The
// initialization sweep writes the all-zero codeword into every word, so a
// full scrub pass of the deepest RAM under traffic counts no error and
// writes nothing.
class test_ecc_cold_start extends gdb_ecc_test_base;

  function new();
    super.new("test_ecc_cold_start");
    watchdog_cycles = 12 * FRAME_WORDS;
  endfunction

  virtual task body();
    bit present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    bring_up(0, 10, 3, 200);
    bring_up(2, 6, 2, 400);
    set_interval(FAST_INTERVAL, "cold start: fast slots");
    env.wait_frames(2, 2);
    env.scoreboard.expect_lists[0] = 1;
    env.scoreboard.expect_lists[2] = 1;

    // One pass of the hint RAM, the deepest, with every slot taken
    env.wait_cycles(FAST_INTERVAL * ecc().words(gdb_ref_ecc::HINT) + 1000);
    check_error_registers("cold start after one hint RAM pass");
    check(ecc().latent_errors() == 0, "cold start: the model holds an error");
    for (int unsigned g = 0; g < gdb_ref_ecc::GROUPS; g++) begin
      check(env.model.ecc.corrected[g] == 0 && env.model.ecc.uncorrectable[g] == 0, $sformatf(
            "cold start: the model counted errors in group %0d", g));
    end
    check_irq_output("cold start");
    env.wait_frames(2, 3);
    check_lists(0, 3);
    check_lists(2, 3);
  endtask

endclass
