// =============================================================================
// test_ecc_phase_entry.svh : a bad phase entry costs shares and fill only
// =============================================================================

// Port 0 has no window, so every solve reads phase entry 0 of its active
// bank. With that entry uncorrectable the solve takes no free capacity and
// no extra-only entry, and gives the assured and poll grants alone. A commit
// swaps the entry out, and a second commit's walk writes it again. Every
// list is compared with the model.
class test_ecc_phase_entry extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;

  function new();
    super.new("test_ecc_phase_entry");
    watchdog_cycles = 24 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;
    int unsigned    word;
    longint         lists_before;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    bring_up(PORT, 6, 3, 300);
    arm_lists(PORT);

    // The slots stop once the entry is bad, so only the solves read it
    env.wait_position(PORT, deadline + 1000);
    set_interval(FAST_INTERVAL, "phase entry: slots");
    word = gdb_ref_ecc::phase_word(PORT, env.model.ecc.bank[PORT], 0);
    inject(gdb_ref_ecc::PHASE, word, 0, 5, 29, "phase entry: double error");
    set_interval(0, "phase entry: slots stopped");
    lists_before = env.scoreboard.lists_matched[PORT];
    env.wait_frames(PORT, 3);
    check_error_registers("phase entry after three solves");
    check(env.scoreboard.lists_matched[PORT] >= lists_before + 2, $sformatf(
          "phase entry: %0d lists matched in three frames with the bad entry",
          env.scoreboard.lists_matched[PORT] - lists_before
          ));

    // The commit swaps the bad entry into the shadow bank, the next one
    // writes it again
    env.regs.commit(PORT, 1, result);
    check(result.passed, "phase entry: first commit did not pass");
    env.wait_frames(PORT, 2);
    env.regs.commit(PORT, 1, result);
    check(result.passed, "phase entry: second commit did not pass");
    check(ecc().latent_errors() == 0, "phase entry: the walk left the error in the model");
    check_error_registers("phase entry after the commits");
    clear_errors("phase entry");
    set_interval(FAST_INTERVAL, "phase entry: slots again");

    env.wait_frames(PORT, 2);
    check_lists(PORT, 8);
  endtask

endclass
