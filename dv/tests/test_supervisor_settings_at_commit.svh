// =============================================================================
// test_supervisor_settings_at_commit.svh : burst check across a commit
// =============================================================================

// A commit lengthens every preamble, raises the management words and
// narrows the burst tolerance from 30 to 8 words. It swaps at the start of
// frame n, whose list was published with the old bank, so the bursts of
// frame n must be checked with the old settings and those of frame n+1
// with the new. In both frames the ONUs start their long bursts 20 words
// late, which the old tolerance takes as on time and the new one as late.
class test_supervisor_settings_at_commit extends gdb_test_base;

  localparam int unsigned ONUS = 16;
  localparam int unsigned OLD_TOLERANCE = 30;
  localparam int unsigned NEW_TOLERANCE = 8;
  localparam int unsigned LATE_WORDS = 20;
  localparam int unsigned PREAMBLE_ADDED = 24;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  int unsigned swap_frame;
  bit          armed_late;
  longint      late_sent      [2];
  longint      late_before;

  function new();
    super.new("test_supervisor_settings_at_commit");
    watchdog_cycles = 24 * FRAME_WORDS;
  endfunction

  // The lists of frames n and n+1 are played late, and later ones on time
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0 || expected == null || !armed_late) return;
    if (expected.frame_count == swap_frame || expected.frame_count == swap_frame + 1) begin
      late_sent[expected.frame_count-swap_frame] = env.receivers[0].bursts_late - late_before;
      late_before = env.receivers[0].bursts_late;
    end
    if (expected.frame_count == swap_frame + 1) env.receivers[0].late_pct = 0;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int unsigned    lost;
    int unsigned    late;
    int unsigned    rogue;
    int unsigned    errors;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.burst_tolerance = OLD_TOLERANCE;
    standard_population(0, ONUS, 2, 400);
    for (int unsigned o = 0; o < ONUS; o++) setup.live[o].mgmt_req = o % 4 == 1;
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, 2);
    check_port_events(0, SUPERVISOR_EVENTS, "before the commit");

    // New bank: longer preambles, more management words, a tighter tolerance
    for (int unsigned k = 0; k < PROFILES_PER_PORT; k++) begin
      profile_entry_t profile;
      profile = setup.shadow.profile[k];
      setup.set_profile(k, profile.guard, profile.preamble + PREAMBLE_ADDED, profile.delimiter);
      env.regs.write_profile(0, k);
    end
    setup.shadow.cfg.mgmt_words = 12;
    setup.shadow.cfg.burst_tolerance = NEW_TOLERANCE;
    env.regs.write_settings(0);

    // The request lands early in frame n-1, so the swap comes at the start
    // of frame n, after the deadline that publishes frame n's list
    env.align_commit(0);
    swap_frame = env.model.superframe(0) + 1;
    late_before = env.receivers[0].bursts_late;
    env.receivers[0].late_words = LATE_WORDS;
    env.receivers[0].late_pct = 100;
    armed_late = 1;
    env.regs.commit(0, 1, result);
    check(result.passed, "commit of the new settings did not pass");
    check(env.model.superframe(0) == swap_frame, $sformatf(
          "commit done in frame %0d, swap expected at the start of frame %0d",
          env.model.superframe(0),
          swap_frame
          ));
    while (env.model.superframe(0) < swap_frame + 3) env.wait_frames(0, 1);
    env.wait_position(0, cutoff + 2000);

    // Only the late starts of frame n+1 count
    env.regs.read_event_count(0, EVENT_LOST_BURST, lost);
    env.regs.read_event_count(0, EVENT_LATE_BURST, late);
    env.regs.read_event_count(0, EVENT_ROGUE, rogue);
    env.regs.read_event_count(0, EVENT_BURST_ERROR, errors);
    check(late_sent[0] != 0 && late_sent[1] != 0, $sformatf(
          "late starts sent: %0d in frame n, %0d in frame n+1", late_sent[0], late_sent[1]));
    check(lost == 0 && rogue == 0 && errors == 0 && late == late_sent[1], $sformatf(
          "counted lost %0d late %0d rogue %0d errors %0d, %0d late starts expected in frame n+1 only",
          lost,
          late,
          rogue,
          errors,
          late_sent[1]
          ));
    check(env.model.read_event_count(0, EVENT_LOST_BURST) == lost &&
          env.model.read_event_count(0, EVENT_LATE_BURST) == late &&
          env.model.read_event_count(0, EVENT_ROGUE) == rogue &&
          env.model.read_event_count(0, EVENT_BURST_ERROR) == errors,
          "supervisor counters differ from the model");
    for (int unsigned onu = 0; onu < ONUS; onu++) begin
      logic [31:0] data;
      logic [31:0] expected;
      env.regs.read_ok(env.regs.port_base(0) + env.regs.SUPERVISOR_WINDOW + APB_ADDR_W'(8 * onu),
                       data);
      expected = env.model.read_supervisor_word(0, onu, 0);
      check(data == expected, $sformatf("ONU %0d supervisor word 0 reads %h, model %h", onu, data,
                                        expected));
    end
    check_lists(0, 8);
  endtask

endclass
