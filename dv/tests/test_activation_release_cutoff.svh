// =============================================================================
// test_activation_release_cutoff.svh : usage events at each offset around a cutoff
// =============================================================================

// Each round uses its own ONU with an unlinked non-reporting allocation T
// and an unlinked reporting allocation R. One usage event of T is taken at
// an offset from the cutoff, from 12 cycles before it to 3 after, and a
// report of R 10 cycles after the cutoff, which the freeze holds.
//
// The mark of an event taken in cycle t is offered in t + 6 at the
// earliest, and the monitor judges release in the cycle before the offer.
// An event 7 or more cycles before the cutoff is offered before it and
// linked before the walk. One 6 cycles before is taken by the monitor in the
// cycle before the cutoff, offered in the cutoff cycle and held in the
// freeze ahead of the report. Later events wait for the deadline, behind the
// report. So T leads R in its ONU's list from offset -6 down, and R leads T
// from offset -5 up. The receiver sends no other burst event, so the
// estimates change only by these events.
class test_activation_release_cutoff extends gdb_test_base;

  localparam int unsigned PORT = 0;
  localparam int FIRST_OFFSET = -12;
  localparam int unsigned ROUNDS = 16;
  localparam int unsigned FIRST_ONU = 40;
  localparam int unsigned FIRST_ALLOC = 200;
  localparam int unsigned REPORT_DELAY = 10;
  localparam int unsigned REPORT_WORDS = 500;

  // Round results, from the block's lists
  int          taken_offset   [ROUNDS];
  longint      round_count    [ROUNDS];
  bit          round_started  [ROUNDS];
  bit          in_first_list  [ROUNDS];
  int          order_seen     [ROUNDS];  // 1 T ahead, 0 R ahead, -1 not seen
  int unsigned round_now;

  function new();
    super.new("test_activation_release_cutoff");
    watchdog_cycles = (ROUNDS + 14) * FRAME_WORDS;
  endfunction

  function int unsigned target_alloc(int unsigned round);
    return FIRST_ALLOC + 2 * round;
  endfunction

  function int unsigned report_alloc(int unsigned round);
    return FIRST_ALLOC + 2 * round + 1;
  endfunction

  // The list of the frame after the round shows T only when it was linked
  // before the walk, and the list after it holds both
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != PORT || expected == null) return;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      int target_index;
      int report_index;
      if (!round_started[round]) continue;
      target_index = -1;
      report_index = -1;
      foreach (list.grants[i]) begin
        if (list.grants[i].kind != GRANT_DYNAMIC) continue;
        if (list.grants[i].alloc == target_alloc(round)) target_index = i;
        if (list.grants[i].alloc == report_alloc(round)) report_index = i;
      end
      if (expected.frame_count == ((round_count[round] + 1) & 16'hFFFF)) begin
        in_first_list[round] = target_index >= 0;
      end
      if (expected.frame_count == ((round_count[round] + 2) & 16'hFFFF) && target_index >= 0 &&
          report_index >= 0) begin
        order_seen[round] = target_index < report_index;
      end
    end
  endfunction

  // Edge at which the usage word of the round was taken, from the cutoff
  task watch_round(longint cutoff_tick);
    while (env.sys.edges_total < cutoff_tick + 16) begin
      @(posedge env.sys.i_clk);
      if (env.port_bus[PORT].burst_event_valid === 1'b1 &&
          env.port_bus[PORT].burst_event_ready === 1'b1 &&
          env.port_bus[PORT].burst_event_data[3:0] == EVENT_USAGE) begin
        taken_offset[round_now] = int'(env.sys.edges_total - cutoff_tick);
      end
    end
  endtask

  // The receiver offers a scheduled word from the edge after its action
  task run_round(int unsigned round);
    gdb_burst_action action;
    burst_event_t    word;
    longint          cutoff_tick;
    int              offset;

    offset = FIRST_OFFSET + int'(round);
    env.wait_position(PORT, cutoff - 100);
    cutoff_tick = env.position_tick(PORT, cutoff);
    round_now = round;
    round_count[round] = env.model.superframe(PORT);
    round_started[round] = 1;
    taken_offset[round] = 1000;

    word         = '0;
    word.kind    = EVENT_USAGE;
    word.rx_tag  = TAG_W'(env.model.superframe(PORT));
    word.onu     = ONU_W'(FIRST_ONU + round);
    word.alloc   = ALLOC_W'(target_alloc(round));
    word.value_a = 16'd8;
    word.value_b = 24'd8;
    action       = new();
    action.kind  = ACTION_EVENT;
    action.tick  = cutoff_tick + offset - 1;
    action.word  = word;
    env.receivers[PORT].schedule(action);
    env.framers[PORT].queue_report(report_alloc(round), OCC_W'(REPORT_WORDS),
                                   TAG_W'(env.model.superframe(PORT)), cutoff_tick + REPORT_DELAY);
    watch_round(cutoff_tick);
    check(taken_offset[round] == offset, $sformatf(
          "round %0d: usage event taken at offset %0d, %0d planned", round, taken_offset[round],
          offset));
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[PORT];
    reset_and_wait();
    standard_settings(PORT);

    // Allocations from 100 up are never due for a poll in this run
    setup.shadow.cfg.poll_log2 = 9;
    standard_population(PORT, 8, 2, 200);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      setup.set_onu(FIRST_ONU + round, round % PROFILES_PER_PORT, 10 * round);
      setup.set_alloc(target_alloc(round), FIRST_ONU + round, 0, TIER_BEST_EFFORT, 10, 0, 0, 400,
                      4000);
      setup.set_alloc(report_alloc(round), FIRST_ONU + round, 1, TIER_BEST_EFFORT, 10, 0, 0, 400,
                      4000);
      order_seen[round] = -1;
    end
    env.receivers[PORT].events_on = 0;
    env.configure_port(PORT, result);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);

    for (int unsigned round = 0; round < ROUNDS; round++) run_round(round);
    env.wait_frames(PORT, 3);

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      int offset;
      bit ahead;
      offset = FIRST_OFFSET + int'(round);
      ahead = offset <= -6;
      check(in_first_list[round] == (offset <= -7), $sformatf(
            "offset %0d: allocation %0d %s the list of the next frame", offset, target_alloc(round),
            in_first_list[round] ? "in" : "not in"));
      check(order_seen[round] == int'(ahead), $sformatf(
            "offset %0d: order of allocations %0d and %0d in the list after %0d (1: %0d ahead), %0d expected",
            offset, target_alloc(round), report_alloc(round), order_seen[round],
            target_alloc(round), ahead));
      $display("offset %0d: taken at %0d, in the next list %0d, %s ahead", offset,
               taken_offset[round], in_first_list[round],
               order_seen[round] == 1 ? "activation" : order_seen[round] == 0 ? "report" : "none");
    end
    check_lists(PORT, ROUNDS);
  endtask

endclass
