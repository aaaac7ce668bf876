// =============================================================================
// test_polls_while_asleep.svh : polls limited per frame and held while asleep
// =============================================================================

// With no traffic every dynamic grant is a poll. Five polls fall due in each
// frame and poll_slots allows four, and the polls of a dozing ONU wait,
// marked, for its wake frames.
class test_polls_while_asleep extends gdb_test_base;

  localparam int unsigned ONUS = 20;
  localparam int unsigned POLL_SLOTS = 4;
  localparam int unsigned DOZE_ONU = 5;
  localparam int unsigned WAKE_LOG2 = 1;

  int unsigned frames = 16;
  int unsigned most_polls;
  int unsigned doze_polls;
  int unsigned doze_polls_outside;

  function new();
    super.new("test_polls_while_asleep");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    int unsigned polls;
    if (list.port != 0 || list.fallback || expected == null) return;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind != GRANT_DYNAMIC) continue;
      polls++;
      if (list.grants[i].onu == DOZE_ONU) begin
        doze_polls++;
        if (!expected.view.onu_eligible[DOZE_ONU]) doze_polls_outside++;
      end
    end
    if (polls > most_polls) most_polls = polls;
    check(polls <= POLL_SLOTS, $sformatf(
          "frame %0d: %0d polls served, poll_slots %0d", expected.frame_count, polls, POLL_SLOTS));
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.poll_slots = POLL_SLOTS;
    standard_population(0, ONUS, 2, 0);
    setup.set_onu(DOZE_ONU, 0, 40, 1, POWER_DOZE, WAKE_LOG2, 1);
    env.configure_port(0, result);
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(most_polls == POLL_SLOTS, $sformatf(
          "at most %0d polls in a list, %0d expected at full poll load", most_polls, POLL_SLOTS));
    check(doze_polls != 0, $sformatf("ONU %0d never polled in its wake frames", DOZE_ONU));
    check(doze_polls_outside == 0, $sformatf(
          "ONU %0d polled %0d times outside its wake frames", DOZE_ONU, doze_polls_outside));
  endtask

endclass
