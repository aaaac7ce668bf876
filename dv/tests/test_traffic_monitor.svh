// =============================================================================
// test_traffic_monitor.svh : demand estimates of silent ONUs
// =============================================================================

// Four silent ONUs each have one non-reporting allocation. One always fills
// its grants, one has ten words a frame, one is drained and refilled, and
// one never has traffic. The cutoff is the earliest that the commit checks
// allow, and a fixed window covers the frame up to just before it, so every
// usage event of a dynamic grant arrives after the cutoff and the first ones
// fall into the hold of the solve. In the first frames three more usage
// events are sent from the cutoff cycle on, while the Gather phase still has
// the estimates of the silent allocations to read, so the block must hold
// them. Its list would otherwise differ from the model's, which reads the
// estimates as they stood at the cutoff.
class test_traffic_monitor extends gdb_test_base;

  localparam int unsigned ANCHOR_ONU = 0;
  localparam int unsigned FULL_ALLOC = 1;
  localparam int unsigned PART_ALLOC = 2;
  localparam int unsigned REFILL_ALLOC = 3;
  localparam int unsigned IDLE_ALLOC = 4;
  localparam int unsigned HOLD_CUTOFF = 4000;
  localparam int unsigned WINDOW_END = HOLD_CUTOFF - 20;
  localparam int unsigned PART_WORDS = 10;
  localparam int unsigned POLL_PERIOD = 8;

  localparam int unsigned RISE_FRAMES = 10;
  localparam int unsigned HELD_FRAMES = 4;
  localparam int unsigned HELD_EVENTS = 3;
  localparam int unsigned DRAIN_FRAMES = 20;
  localparam int unsigned REFILL_FRAMES = 12;

  // Estimates by the rules of the specification, from the accepted events
  longint      estimate       [ALLOCS_PER_PORT];
  int unsigned raised;
  int unsigned lowered;
  int unsigned held;
  int unsigned held_full_below;
  int unsigned events_in_hold;
  longint      events_held;
  int unsigned earlier_reads;
  bit          refilled;
  bit          drained_unlinked;
  int unsigned refill_frames_granted;
  int unsigned refill_unpolled_grants;

  function new();
    super.new("test_traffic_monitor");
    cutoff = HOLD_CUTOFF;
    deadline = 30000;
  endfunction

  virtual function void build();
    watchdog_cycles = (RISE_FRAMES + DRAIN_FRAMES + REFILL_FRAMES + 12) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    bit granted;
    if (list.port != 0 || list.fallback || expected == null || !refilled) return;
    granted = 0;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].alloc == REFILL_ALLOC) granted = 1;
    end
    if (!granted) return;
    refill_frames_granted++;

    // The sweep at the start of frame c polls it for frame c + 1
    if ((expected.frame_count - 1) % POLL_PERIOD != REFILL_ALLOC % POLL_PERIOD) begin
      refill_unpolled_grants++;
    end
  endfunction

  function void usage_taken(burst_event_t word, longint position);
    longint granted;
    longint used;
    longint target;
    longint next;
    bit     full;
    if (word.kind != EVENT_USAGE || word.alloc < FULL_ALLOC || word.alloc > IDLE_ALLOC) return;
    granted = word.value_a;
    used = word.value_b;
    if (granted == 0 || used > granted) return;
    if (position >= cutoff && position < cutoff + WINDOWS_PER_PORT) events_in_hold++;

    full = used == granted;
    target = full ? 32 * granted : 16 * used;
    next = estimate[word.alloc];
    if (target > next) next += (target - next) >> (full ? 1 : 2);
    else if (target < next && !full) next -= (next - target) >> 2;
    if (next > estimate[word.alloc]) raised++;
    else if (next < estimate[word.alloc]) lowered++;
    else held++;
    if (full && target < estimate[word.alloc]) held_full_below++;
    estimate[word.alloc] = next;
  endfunction

  task watch_usage();
    forever begin
      @(posedge env.sys.i_clk);
      if (env.sys.rst_n && env.port_bus[0].burst_event_valid === 1'b1 &&
          env.port_bus[0].burst_event_ready === 1'b1) begin
        usage_taken(env.port_bus[0].burst_event_data,
                    env.framers[0].position_at(env.sys.edges_total));
      end
    end
  endtask

  // Estimate window against the model and the rules, at a quiet point
  task check_estimates(string label);
    for (int unsigned alloc = FULL_ALLOC; alloc <= IDLE_ALLOC; alloc++) begin
      logic   [31:0] word0;
      logic   [31:0] word1;
      longint        model_estimate;
      env.regs.read_ok(env.regs.port_base(0) + env.regs.ESTIMATE_WINDOW + APB_ADDR_W'(8 * alloc),
                       word0);
      env.regs.read_ok(env.regs.port_base(0) + env.regs.ESTIMATE_WINDOW +
                           APB_ADDR_W'(8 * alloc + 4), word1);
      model_estimate = env.model.port[0].estimate[alloc];
      if (word0[23:0] != model_estimate) earlier_reads++;
      check(estimate[alloc] == model_estimate &&
            env.model.estimate_allowed(0, alloc, word0[23:0]) && word0[31:24] == 0 &&
            word1 == word0[23:4], $sformatf(
            "%s: allocation %0d estimate %0d demand %0d, rules give %0d, model %0d",
            label,
            alloc,
            word0[23:0],
            word1,
            estimate[alloc],
            model_estimate
            ));
    end
  endtask

  // Usage events taken from the cutoff cycle on, which the model counts as
  // held only up to the earliest end of the hold
  task send_held_events();
    burst_event_t word;
    longint       held_before;
    int unsigned  alloc      [HELD_EVENTS] = '{PART_ALLOC, FULL_ALLOC, PART_ALLOC};
    int unsigned  granted    [HELD_EVENTS] = '{40, 24, 40};
    held_before = env.model.port[0].usage_held_total;
    env.wait_position(0, cutoff);
    foreach (alloc[i]) begin
      word         = '0;
      word.kind    = EVENT_USAGE;
      word.alloc   = ALLOC_W'(alloc[i]);
      word.onu     = ONU_W'(alloc[i]);
      word.rx_tag  = TAG_W'(env.model.superframe(0));
      word.value_a = WORD_W'(granted[i]);
      word.value_b = 24'(granted[i]);
      env.receivers[0].event_queue.push_back(word);
    end
    env.wait_position(0, cutoff + WINDOWS_PER_PORT);
    events_held += env.model.port[0].usage_held_total - held_before;
  endtask

  // Per-frame traffic, set at the frame start before any grant is used
  task frame_traffic(int unsigned frames, longint refill_backlog, bit held_events = 0);
    gdb_onu_population population;
    population = env.populations[0];
    for (int unsigned f = 0; f < frames; f++) begin
      population.backlog[FULL_ALLOC]   = 1_000_000;
      population.backlog[PART_ALLOC]   = PART_WORDS;
      population.backlog[IDLE_ALLOC]   = 0;
      if (refill_backlog >= 0) population.backlog[REFILL_ALLOC] = refill_backlog;
      if (held_events && f < HELD_FRAMES) send_held_events();
      env.wait_position(0, 20000);
      check_estimates($sformatf("frame %0d", env.model.superframe(0)));
      if (refill_backlog == 0 && !env.model.port[0].linked[REFILL_ALLOC]) drained_unlinked = 1;
      env.wait_frames(0, 1);
    end
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.poll_log2 = 3;

    setup.set_onu(ANCHOR_ONU, 0, 60);
    setup.set_alloc(0, ANCHOR_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0,
                    WINDOW_END - profile_overhead(setup.shadow.profile[0]));
    setup.set_window(0, WINDOW_FIXED, 0, 0, WINDOW_END);
    for (int unsigned alloc = FULL_ALLOC; alloc <= IDLE_ALLOC; alloc++) begin
      setup.set_onu(alloc, alloc % PROFILES_PER_PORT, 20 * alloc);
      env.populations[0].behaviour[alloc] = ONU_SILENT;
    end
    setup.set_alloc(FULL_ALLOC, 1, 0, TIER_BEST_EFFORT, 10, 0, 0, 24, 24);
    setup.set_alloc(PART_ALLOC, 2, 0, TIER_BEST_EFFORT, 10, 0, 0, 400, 4000);
    setup.set_alloc(REFILL_ALLOC, 3, 0, TIER_BEST_EFFORT, 10, 0, 0, 16, 16);
    setup.set_alloc(IDLE_ALLOC, 4, 0, TIER_BEST_EFFORT, 10, 0, 0, 400, 4000);
    env.configure_port(0, result);
    fork
      watch_usage();
    join_none
    arm_lists(0);

    // Rise, then the refilled allocation drains until it is unlinked and
    // is left to polls, then gets traffic again
    frame_traffic(RISE_FRAMES, 100_000, 1);
    frame_traffic(DRAIN_FRAMES, 0);
    check(estimate[REFILL_ALLOC] < 16 && drained_unlinked, $sformatf(
          "drained allocation: estimate %0d, unlinked %0d", estimate[REFILL_ALLOC],
          drained_unlinked));
    refilled = 1;
    frame_traffic(REFILL_FRAMES, 100_000);

    check_lists(0, RISE_FRAMES + DRAIN_FRAMES + REFILL_FRAMES - 2);
    check(raised != 0 && lowered != 0 && held != 0, $sformatf(
          "estimates raised %0d, lowered %0d and held %0d times", raised, lowered, held));
    check(events_in_hold != 0, "no usage event taken while the events were held");
    check(events_held >= HELD_FRAMES * HELD_EVENTS, $sformatf(
          "%0d usage events certainly held in the first %0d frames, at least %0d sent", events_held,
          HELD_FRAMES, HELD_FRAMES * HELD_EVENTS));
    check(env.model.port[0].activations_linked != 0, "no activation linked an allocation");
    check(refill_unpolled_grants >= 2, $sformatf(
          "refilled allocation granted in %0d frames, %0d of them without a poll",
          refill_frames_granted,
          refill_unpolled_grants
          ));
    check(estimate[IDLE_ALLOC] == 0, "idle allocation has an estimate");
    $display("estimates raised %0d, lowered %0d, held %0d (%0d full below), %0d events in hold",
             raised, lowered, held, held_full_below, events_in_hold);
    $display("usage events certainly held %0d, reads of an earlier estimate %0d", events_held,
             earlier_reads);
  endtask

endclass
