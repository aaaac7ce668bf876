// =============================================================================
// test_ranging.svh : discovery schedule and every ranging outcome
// =============================================================================

// Discovery frames come every second frame. A latency-critical window sits
// where the serial-number window would go, so the commit moves the quiet
// window behind it. Four unranged ONUs and one ranged ONU with a fixed
// window are ranged in turn, one command is kept over a fallback, and the
// command queue is filled.
class test_ranging extends gdb_test_base;

  localparam int unsigned PERIOD = 2;
  localparam int unsigned TIMEOUT_FRAMES = 2;
  localparam int unsigned QUEUE_DEPTH = 8;

  localparam int unsigned LC_ONU = 8;
  localparam int unsigned MOVED_ONU = 9;
  localparam int unsigned NEW_ONU = 10;
  localparam int unsigned FAR_ONU = 11;
  localparam int unsigned MUTE_ONU = 12;
  localparam int unsigned KEPT_ONU = 13;
  localparam int unsigned LC_ALLOC = 20;
  localparam int unsigned MOVED_ALLOC = 21;
  localparam int unsigned FIRST_NEW_ALLOC = 22;

  localparam int unsigned LC_START = 4000;
  localparam int unsigned LC_SIZE = 300;
  localparam int unsigned FIXED_START = 12000;
  localparam int unsigned FIXED_WORDS = 60;
  localparam int unsigned OLD_DELAY = 50;
  localparam int unsigned NEW_DELAY = 90;
  localparam int unsigned MEASURED_DELAY = 123;
  localparam int unsigned FAR_DELAY = 300;
  localparam int unsigned KEPT_DELAY = 77;

  localparam int unsigned OUTCOME_DONE = 1;
  localparam int unsigned OUTCOME_RANGE = 2;
  localparam int unsigned OUTCOME_TIMEOUT = 3;
  localparam logic [15:0] RANGING_EVENTS = 16'h00C0;
  localparam logic [15:0] MODELLED_EVENTS = 16'hFFF0;

  // Lists seen
  int unsigned ranging_onus     [$];
  int unsigned ranging_frames   [$];
  int unsigned fallback_frames  [$];
  int unsigned serial_lists;
  int unsigned new_onu_grants;
  int unsigned moved_window_grants;

  function new();
    super.new("test_ranging");
  endfunction

  virtual function void build();
    watchdog_cycles = 48 * FRAME_WORDS;
  endfunction

  // Frame of the first ranging grant of an ONU, -1 while it has none
  function int first_ranging_frame(int unsigned onu);
    foreach (ranging_onus[i]) if (ranging_onus[i] == onu) return ranging_frames[i];
    return -1;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    port_cfg_t   cfg;
    int unsigned frame;
    int unsigned serial;
    int          moved_at;

    if (list.port != 0 || expected == null) return;
    cfg = env.setups[0].active.cfg;
    frame = expected.frame_count;
    serial = 0;
    if (list.fallback) fallback_frames.push_back(frame);

    foreach (list.grants[i]) begin
      grant_t grant;
      grant = list.grants[i];
      case (grant.kind)
        GRANT_SERIAL: begin
          serial++;
          check(grant.start == cfg.serial_start + cfg.eqd_max && grant.size == cfg.serial_size &&
                grant.alloc == 0 && grant.onu == 0 && grant.profile == 0 &&
                grant.first_of_burst && grant.last_of_burst && !grant.report && !grant.mgmt,
                $sformatf("frame %0d: serial-number grant %s", frame, grant_text(grant)));
          check(cfg.serial_start >= LC_START + LC_SIZE || cfg.serial_start + cfg.serial_size <=
                LC_START, $sformatf("frame %0d: quiet window over the latency-critical window",
                                    frame));
        end
        GRANT_RANGING: begin
          ranging_onus.push_back(grant.onu);
          ranging_frames.push_back(frame);
          check(grant.start == cfg.ranging_start + cfg.eqd_max && grant.size == cfg.ranging_size &&
                grant.alloc == 0 &&
                grant.profile == env.setups[0].active.onu[grant.onu].profile &&
                grant.first_of_burst && grant.last_of_burst,
                $sformatf("frame %0d: ranging grant %s", frame, grant_text(grant)));
        end
        GRANT_WINDOW: begin
          if (grant.alloc == MOVED_ALLOC) begin
            int unsigned delay;
            moved_at = first_ranging_frame(MOVED_ONU);
            delay = (moved_at >= 0 && frame > moved_at) ? NEW_DELAY : OLD_DELAY;
            moved_window_grants++;
            check(grant.start == FIXED_START + env.setups[0].overhead(MOVED_ONU) + cfg.eqd_max -
                  delay, $sformatf(
                  "frame %0d: fixed window of ONU %0d starts at %0d with delay %0d",
                  frame,
                  MOVED_ONU,
                  grant.start,
                  delay
                  ));
          end
        end
        default: begin
          int ranged_at;
          ranged_at = first_ranging_frame(grant.onu);
          if (grant.onu == NEW_ONU) new_onu_grants++;
          if (grant.onu == FAR_ONU || grant.onu == MUTE_ONU) begin
            fail($sformatf("frame %0d: unranged ONU %0d granted", frame, grant.onu));
          end
          if ((grant.onu == NEW_ONU || grant.onu == KEPT_ONU) &&
              (ranged_at < 0 || frame <= ranged_at)) begin
            fail($sformatf("frame %0d: ONU %0d granted before its ranging", frame, grant.onu));
          end
        end
      endcase
    end

    // The first cutoff after reset is in frame 1, so the discovery frames are
    // the even ones, whether or not a fallback replaced their list
    if (list.fallback) begin
      check(serial == 0, $sformatf("frame %0d: fallback list with a quiet window", frame));
    end else begin
      check(serial == (frame % PERIOD == 0), $sformatf(
            "frame %0d: %0d serial-number grants", frame, serial));
      if (serial != 0) serial_lists++;
    end
  endfunction

  task wait_outcome(longint outcomes_before, int unsigned frames_most, output bit seen);
    longint frame_limit;
    frame_limit = env.framers[0].frames_started + frames_most;
    while (outcomes() == outcomes_before && env.framers[0].frames_started < frame_limit) begin
      env.wait_cycles(1);
    end
    seen = outcomes() != outcomes_before;
  endtask

  function longint outcomes();
    return env.model.expected_event_total(0, EVENT_RANGING_DONE) +
        env.model.expected_event_total(0, EVENT_RANGING_FAILED);
  endfunction

  // Result register, live state, counters and interrupt after one outcome
  task check_outcome(int unsigned onu, int unsigned outcome, int unsigned delay,
                     onu_live_t previous, string label);
    logic      [31:0] data;
    logic      [31:0] expected;
    onu_live_t        live;
    bit               error;

    // Clear of the frame start, the ranging window and the cutoff
    env.wait_position(0, cutoff - 2000);
    expected = gdb_ref_model::ranging_word(outcome == OUTCOME_TIMEOUT ? 0 : delay, onu, outcome);
    env.regs.read_ok(env.regs.port_base(0) + env.regs.RANGING_RESULT, data);
    check(data == expected && data == env.model.expected_ranging_result(0), $sformatf(
          "%s: RANGING_RESULT %h, %h expected, model %h",
          label,
          data,
          expected,
          env.model.expected_ranging_result(
              0
          )
          ));

    env.regs.read_live(0, onu, live, error);
    check(!error, $sformatf("%s: live read refused", label));
    if (outcome == OUTCOME_DONE) begin
      check(live.ranged && live.eqd == delay, $sformatf(
            "%s: ONU %0d ranged %0d delay %0d, delay %0d expected", label, onu, live.ranged,
            live.eqd, delay));
    end else begin
      check(live.ranged == previous.ranged && live.eqd == previous.eqd, $sformatf(
            "%s: ONU %0d ranged %0d delay %0d, unchanged %0d and %0d expected",
            label,
            onu,
            live.ranged,
            live.eqd,
            previous.ranged,
            previous.eqd
            ));
    end
    check(live.ranged == env.model.port[0].live[onu].ranged &&
          live.eqd == env.model.port[0].live[onu].eqd, $sformatf(
          "%s: live state of ONU %0d differs from the model", label, onu));

    check(env.apb_bus.irq === 1'b1, $sformatf("%s: o_irq low with a ranging event unmasked", label
          ));
    check_port_events(0, RANGING_EVENTS, label);
    env.wait_cycles(4);
    check(env.apb_bus.irq === 1'b0, $sformatf("%s: o_irq high after the clear", label));
  endtask

  task range_one(int unsigned onu, int unsigned outcome, int unsigned delay, string label);
    onu_live_t previous;
    longint    outcomes_before;
    bit        error;
    bit        seen;

    env.wait_position(0, cutoff + 2000);
    previous = env.model.port[0].live[onu];
    outcomes_before = outcomes();
    env.regs.range_onu(0, onu, error);
    check(!error, $sformatf("%s: ranging command refused", label));
    wait_outcome(outcomes_before, 2 * PERIOD + TIMEOUT_FRAMES + 2, seen);
    check(seen, $sformatf("%s: no ranging outcome in the model", label));
    check_outcome(onu, outcome, delay, previous, label);
  endtask

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    onu_live_t      previous;
    longint         outcomes_before;
    longint         fallbacks_before;
    int unsigned    ranged_before;
    bit             error;
    bit             seen;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.discovery_period = PERIOD;
    setup.shadow.cfg.ranging_timeout  = TIMEOUT_FRAMES;
    standard_population(0, 8, 2, 300);

    setup.set_onu(LC_ONU, 1, 40);
    setup.set_alloc(LC_ALLOC, LC_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0,
                    LC_SIZE - profile_overhead(setup.shadow.profile[1]));
    setup.set_window(0, WINDOW_LC, LC_ALLOC, LC_START, LC_SIZE);
    setup.set_onu(MOVED_ONU, 0, OLD_DELAY);
    setup.set_alloc(MOVED_ALLOC, MOVED_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, FIXED_WORDS);
    setup.set_window(1, WINDOW_FIXED, MOVED_ALLOC, FIXED_START,
                     FIXED_WORDS + profile_overhead(setup.shadow.profile[0]));
    for (int unsigned onu = NEW_ONU; onu <= KEPT_ONU; onu++) begin
      int unsigned alloc;
      alloc = FIRST_NEW_ALLOC + onu - NEW_ONU;
      setup.set_onu(onu, 1, 0, 0);
      setup.set_alloc(alloc, onu, 1, TIER_BEST_EFFORT, 10, 0, 0, 500, 8000);
      env.populations[0].set_load(alloc, 300);
    end
    env.receivers[0].ranging_delay[NEW_ONU]   = MEASURED_DELAY;
    env.receivers[0].ranging_delay[MOVED_ONU] = NEW_DELAY;
    env.receivers[0].ranging_delay[FAR_ONU]   = FAR_DELAY;
    env.receivers[0].ranging_delay[KEPT_ONU]  = KEPT_DELAY;
    env.receivers[0].ranging_mute[MUTE_ONU]   = 1;
    env.hints.hints_on = 1;
    env.configure_port(0, result);

    // The serial-number window goes to the first gap behind the LC window
    check(setup.active.cfg.serial_start == LC_START + LC_SIZE &&
          setup.active.cfg.ranging_start == setup.active.cfg.ranging_offset, $sformatf(
          "discovery windows placed at %0d and %0d",
          setup.active.cfg.serial_start,
          setup.active.cfg.ranging_start
          ));
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.regs.write_ok(env.regs.port_base(0) + env.regs.IRQ_MASK, {16'h0, RANGING_EVENTS});

    // One outcome of each kind
    range_one(NEW_ONU, OUTCOME_DONE, MEASURED_DELAY, "new ONU");
    range_one(MOVED_ONU, OUTCOME_DONE, NEW_DELAY, "ranged ONU with a new delay");
    range_one(FAR_ONU, OUTCOME_RANGE, FAR_DELAY, "delay beyond eqd_max");
    range_one(MUTE_ONU, OUTCOME_TIMEOUT, 0, "no answer");

    // A missed deadline in the discovery frame that would take the command
    env.wait_position(0, cutoff + 2000);
    previous = env.model.port[0].live[KEPT_ONU];
    outcomes_before = outcomes();
    env.regs.range_onu(0, KEPT_ONU, error);
    check(!error, "kept command refused");
    while (env.model.port[0].discovery_count != 0 || env.model.port[0].ranging_active) begin
      env.wait_frames(0, 1);
    end
    fallbacks_before = env.scoreboard.fallbacks_seen[0];
    env.scoreboard.fallback_allowed[0] = 1;
    stall_solve(0, deadline - cutoff + 64);
    env.wait_frames(0, 1);
    env.scoreboard.fallback_allowed[0] = 0;
    check(env.scoreboard.fallbacks_seen[0] == fallbacks_before + 1, $sformatf(
          "%0d fallback lists after the stalled discovery solve",
          env.scoreboard.fallbacks_seen[0] - fallbacks_before
          ));
    check(first_ranging_frame(KEPT_ONU) < 0, "command taken by a fallback list");
    wait_outcome(outcomes_before, 2 * PERIOD + 2, seen);
    check(seen, "kept command: no ranging outcome in the model");
    check_outcome(KEPT_ONU, OUTCOME_DONE, KEPT_DELAY, previous, "command kept over a fallback");
    check(fallback_frames.size() == 1 && first_ranging_frame(KEPT_ONU) == fallback_frames[0] +
          PERIOD, $sformatf(
          "kept command ranged in frame %0d, fallback in frame %0d",
          first_ranging_frame(
              KEPT_ONU
          ),
          fallback_frames.size() != 0 ? fallback_frames[0] : -1
          ));

    // A full queue refuses the ninth command and has room again once a
    // discovery list carrying its head is published
    env.wait_position(0, cutoff + 3000);
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      env.regs.range_onu(0, NEW_ONU, error);
      check(!error, $sformatf("command %0d of %0d refused", i + 1, QUEUE_DEPTH));
    end
    env.regs.range_onu(0, NEW_ONU, error);
    check(error, "command accepted into a full queue");
    ranged_before = ranging_onus.size();
    for (int unsigned f = 0; f < 2 * PERIOD + 1 && ranging_onus.size() == ranged_before; f++) begin
      env.wait_frames(0, 1);
    end
    check(ranging_onus.size() == ranged_before + 1, "queued command never taken");
    env.wait_position(0, cutoff - 2000);
    env.regs.range_onu(0, NEW_ONU, error);
    check(!error, "command refused after the head left the queue");
    env.regs.range_onu(0, NEW_ONU, error);
    check(error, "command accepted into a full queue after one left");
    env.wait_frames(0, 2);
    env.wait_position(0, cutoff - 2000);

    check_lists(0, 16);
    check_port_events(0, MODELLED_EVENTS, "end of test");
    check(serial_lists >= 8, $sformatf("%0d lists with a quiet window", serial_lists));
    check(new_onu_grants != 0, "ranged ONU never granted");
    check(moved_window_grants != 0, "fixed window never granted");
    check(ranging_onus.size() >= 6 && ranging_onus[0] == NEW_ONU && ranging_onus[1] == MOVED_ONU &&
          ranging_onus[2] == FAR_ONU && ranging_onus[3] == MUTE_ONU && ranging_onus[4] == KEPT_ONU,
          $sformatf("%0d ranging grants, not in the order of the commands", ranging_onus.size()));
  endtask

endclass
