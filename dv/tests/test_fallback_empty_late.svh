// =============================================================================
// test_fallback_empty_late.svh : late solves whose two lists are both empty
// =============================================================================

// Three sleeping ONUs share one wake phase in every fourth frame, and each
// has one reporting allocation with a large backlog, below the wake
// threshold, so all three stay linked and only the wake frames have grants. The port has no window, so
// every fallback list is empty, and the complete list of every other frame
// is empty too. Nothing is polled in the run.
//
// The testbench hook holds the records of chosen solves of the empty frames
// past their deadlines. Such a deadline streams nothing, but it is missed:
// the fallback event is counted, nothing is written back and no rotation is
// made, so the head ONU of the next wake frame differs from the one after a
// completed empty solve. The first solve after the port acquires sync is
// held as well, before there is any last good list.
class test_fallback_empty_late extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned FIRST_ONU = 1;
  localparam int unsigned ONUS = 3;
  localparam int unsigned FIRST_ALLOC = 100;
  localparam int unsigned WAKE_LOG2 = 2;
  localparam longint BACKLOG = 1_000_000;

  localparam int unsigned FRAMES = 16;

  int unsigned holds;
  int unsigned empty_holds;

  function new();
    super.new("test_fallback_empty_late");
    watchdog_cycles = (FRAMES + 12) * FRAME_WORDS;
  endfunction

  // The held solve was judged late, with both lists empty
  function void check_late(string label);
    gdb_ref_build item;
    item = env.model.build[PORT];
    check(item != null && item.has_solve && item.resolved && item.published_fallback, $sformatf(
          "%s: the model published no fallback for the held solve", label));
    if (item == null || item.complete_list == null || item.fallback_list == null) return;
    check(item.complete_list.grants.size() == 0 && item.fallback_list.grants.size() == 0,
          $sformatf("%s: complete list of %0d and fallback list of %0d entries, both empty expected",
                    label, item.complete_list.grants.size(), item.fallback_list.grants.size()));
    if (item.complete_list.grants.size() == 0 && item.fallback_list.grants.size() == 0) begin
      empty_holds++;
    end
  endfunction

  // Frame n is a wake frame when n mod 4 is 0. Between wake frames 4 and 8
  // one solve is held, between 12 and 16 two, and none between the others,
  // so the head ONU of the next wake frame moves by 2, 1 or 3 ONUs.
  static function bit held_frame(int unsigned n);
    return n % 8 == 6 || n % 16 == 13;
  endfunction

  task hold_solve(string label);
    stall_solve(PORT, deadline - cutoff + 64);
    holds++;
    check_late(label);
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int unsigned    scheduled;
    int unsigned    counted;

    setup = env.setups[PORT];
    reset_and_wait();
    standard_settings(PORT);
    setup.shadow.cfg.poll_log2 = 9;
    setup.shadow.cfg.assured_poll_log2 = 9;

    // No report is above the wake threshold, so the ONUs never wake
    setup.shadow.cfg.wake_threshold = '1;
    for (int unsigned k = 0; k < ONUS; k++) begin
      int unsigned alloc;
      alloc = FIRST_ALLOC + k;
      setup.set_onu(FIRST_ONU + k, k, 20 * k, 1, POWER_SLEEP, WAKE_LOG2, 0);
      setup.set_alloc(alloc, FIRST_ONU + k, 1, TIER_BEST_EFFORT, 10 + k, 0, 0, 400, 400);
      env.populations[PORT].backlog[alloc] = BACKLOG;
    end
    env.configure_port(PORT, result);

    // The first solve after the acquisition finds no last good list and no
    // linked allocation
    while (!env.model.port[PORT].in_sync) env.wait_cycles(1);
    hold_solve("first solve");
    check(!env.model.good_valid[PORT], "first solve: the model has a last good list");
    check_port_events(PORT, 16'h4000, "first solve");
    for (int unsigned k = 0; k < ONUS; k++) begin
      env.framers[PORT].queue_report(FIRST_ALLOC + k, OCC_W'(BACKLOG),
                                     TAG_W'(env.model.superframe(PORT)),
                                     env.sys.edges_total + 1 + k);
    end

    arm_lists(PORT);
    repeat (FRAMES) begin
      env.wait_position(PORT, cutoff - 100);
      scheduled = (env.model.superframe(PORT) + 1) & 16'hFFFF;
      if (held_frame(scheduled)) hold_solve($sformatf("frame %0d", scheduled));
      else env.wait_position(PORT, deadline + 100);
      if (scheduled % (1 << WAKE_LOG2) == 0) begin
        check_port_events(PORT, 16'h4000, $sformatf("frame %0d", scheduled));
      end
    end
    env.wait_frames(PORT, 2);

    check_lists(PORT, 3);
    check(env.scoreboard.fallbacks_seen[PORT] == 0, $sformatf(
          "%0d fallback lists streamed, every one should be empty",
          env.scoreboard.fallbacks_seen[PORT]));
    check(env.scoreboard.lists_empty[PORT] >= FRAMES / 2, $sformatf(
          "%0d frames without a list", env.scoreboard.lists_empty[PORT]));
    check_port_events(PORT, 16'h4000, "end");
    counted = env.model.expected_event_total(PORT, EVENT_FALLBACK);
    check(counted == holds && empty_holds == holds, $sformatf(
          "model counted %0d fallbacks for %0d held solves, %0d of them with both lists empty",
          counted, holds, empty_holds));
    $display("held solves %0d, both lists empty in %0d, lists %0d, frames without a list %0d",
             holds, empty_holds, env.scoreboard.lists_seen[PORT],
             env.scoreboard.lists_empty[PORT]);
  endtask

endclass
