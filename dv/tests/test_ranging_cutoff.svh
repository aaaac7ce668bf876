// =============================================================================
// test_ranging_cutoff.svh : live-state writes on both sides of the cutoff
// =============================================================================

// Four aligned ports each carry one ranged ONU with a steady backlog and a
// fixed window, so the ONU has grants in every list. Every port ranges the
// ONU and port p takes its result p + 1 cycles before the cutoff, which
// the list of that cutoff must use. Ports 0 and 1 range it again with the
// result in the cutoff cycle and the cycle after, which only the next list
// may use. Ports 2 and 3 queue one more command ahead of their first
// results. Port 2's result is written before the cutoff, which takes the
// command, and port 3's in the cutoff cycle, which takes none, so only the
// next cutoff does. Ports 2 and 3 then take host writes of the delay whose
// PREADY comes in the cycle before the cutoff and whose setup phase is the
// cutoff cycle.
class test_ranging_cutoff extends gdb_test_base;

  localparam int unsigned ONU = 5;
  localparam int unsigned REPORT_ALLOC = 10;
  localparam int unsigned FIXED_ALLOC = 11;
  localparam int unsigned FIXED_START = 20000;
  localparam int unsigned FIXED_WORDS = 60;
  localparam int unsigned PROFILE = 1;

  localparam int unsigned OUTCOME_DONE = 1;
  localparam int unsigned RANGING_DONE = 6;
  localparam int unsigned RANGING_FAILED = 7;
  localparam logic [15:0] RANGING_EVENTS = 16'h00C0;
  localparam logic [15:0] MODELLED_EVENTS = 16'hFFF0;

  // Live-state hold after a list completion (specification, section 14.2)
  localparam int unsigned LIVE_HOLD_MOST = 650;

  // Delays: the committed one, the two rangings and the host writes
  int unsigned first_delay      [NUM_PORTS]                    = '{20, 31, 42, 53};
  int unsigned ranged_delay     [NUM_PORTS]                    = '{101, 117, 133, 149};
  int unsigned second_delay     [        2]                    = '{181, 197};
  int unsigned repeat_delay                                    = 140;
  int unsigned before_delay                                    = 64;
  int unsigned held_delay                                      = 75;

  // Expected delay and ranging window of every checked list, by frame count
  int unsigned delay_of         [NUM_PORTS][int unsigned];
  bit          ranging_of       [NUM_PORTS][int unsigned];

  // Host image of the delay to take once the list of a frame has been played
  int unsigned image_after      [NUM_PORTS][int unsigned];

  int unsigned lists_checked    [NUM_PORTS];
  longint      ranging_positions[NUM_PORTS]               [$];

  function new();
    super.new("test_ranging_cutoff");
    cutoff   = 4000;
    deadline = 12000;
  endfunction

  virtual function void build();
    watchdog_cycles = 24 * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  // ===========================================================================
  // Lists
  // ===========================================================================

  // Every grant of the ONU starts at r + eqd_max - eqd (section 10.1). The
  // window is received at its start plus the overhead, and the ONU's one
  // dynamic burst opens at receive position 0, its grants back to back.
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    port_cfg_t   cfg;
    int unsigned p;
    int unsigned frame;
    int unsigned delay;
    int unsigned overhead;
    int unsigned dynamic;
    int unsigned windows;
    int unsigned ranging;
    longint      next_rx;

    p = list.port;
    if (expected == null || list.fallback) return;
    frame = expected.frame_count;
    if (image_after[p].exists(frame)) env.setups[p].live[ONU].eqd = EQD_W'(image_after[p][frame]);
    if (!delay_of[p].exists(frame)) return;

    cfg = env.setups[p].active.cfg;
    delay = delay_of[p][frame];
    overhead = env.setups[p].overhead(ONU);
    dynamic = 0;
    windows = 0;
    ranging = 0;
    next_rx = -1;
    lists_checked[p]++;

    foreach (list.grants[i]) begin
      grant_t grant;
      longint rx;
      grant = list.grants[i];
      if (grant.onu != ONU) continue;
      case (grant.kind)
        GRANT_RANGING: begin
          ranging++;
          continue;
        end
        GRANT_SERIAL: continue;
        GRANT_WINDOW: begin
          rx = FIXED_START + overhead;
          windows++;
        end
        default: begin
          if (grant.first_of_burst) begin
            rx = dynamic == 0 ? overhead + (grant.mgmt ? cfg.mgmt_words : 0) : -1;
          end else begin
            rx = next_rx;
          end
          next_rx = rx < 0 ? -1 : rx + grant.size;
          dynamic++;
        end
      endcase
      check(rx >= 0 && longint'(grant.start) == rx + longint'(cfg.eqd_max) - longint'(delay),
            $sformatf(
            "port %0d frame %0d: grant starts at %0d, receive position %0d with delay %0d expected",
            p,
            frame,
            grant.start,
            rx,
            delay
            ));
    end

    check(dynamic != 0 && windows == 1, $sformatf(
          "port %0d frame %0d: %0d dynamic and %0d window grants of ONU %0d",
          p,
          frame,
          dynamic,
          windows,
          ONU
          ));
    check(ranging == int'(ranging_of[p][frame]), $sformatf(
          "port %0d frame %0d: %0d ranging grants, %0d expected",
          p,
          frame,
          ranging,
          ranging_of[p][frame]
          ));
  endfunction

  // Frame count of the list of this frame's cutoff, or of a later one
  function int unsigned scheduled_frame(int unsigned p, int unsigned frames_after = 0);
    return (env.model.port[p].count + 1 + frames_after) & 16'hFFFF;
  endfunction

  // Expectations of the list of this frame's cutoff, or of a later one
  function void expect_delay(int unsigned p, int unsigned frames_after, int unsigned delay,
                             bit ranging = 0);
    int unsigned frame;
    frame = scheduled_frame(p, frames_after);
    delay_of[p][frame] = delay;
    ranging_of[p][frame] = ranging;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Acceptance positions of every ranging event, from the port buses
  task watch_ranging_events();
    forever begin
      @(posedge env.sys.i_clk);
      foreach (env.port_bus[p]) begin
        burst_event_t word;
        word = env.port_bus[p].burst_event_data;
        if (env.sys.rst_n && env.port_bus[p].burst_event_valid === 1'b1 &&
            env.port_bus[p].burst_event_ready === 1'b1 && word.kind == EVENT_RANGING) begin
          ranging_positions[p].push_back(env.framers[p].position_at(env.sys.edges_total));
        end
      end
    end
  endtask

  // The receiver offers the result one cycle ahead of its acceptance
  function void send_result(int unsigned p, int unsigned position, int unsigned delay);
    gdb_burst_action action;
    grant_t          blank;
    blank           = '0;
    blank.onu       = ONU_W'(ONU);
    blank.frame_tag = TAG_W'(env.model.port[p].count);
    action          = new();
    action.kind     = ACTION_EVENT;
    action.tick     = env.position_tick(p, position) - 1;
    action.word     = env.receivers[p].event_word(EVENT_RANGING, blank, 0, delay);
    env.receivers[p].schedule(action);
  endfunction

  task wait_tick(longint tick);
    while (env.sys.edges_total < tick) @(posedge env.sys.i_clk);
  endtask

  // Write of live word 0 whose setup phase is the cycle after this edge. The
  // host image follows at once unless the test moves it with a list.
  task timed_delay_write(int unsigned p, int unsigned delay, bit image, output longint ready_tick,
                         output int unsigned waits);
    logic [31:0] data;
    logic [31:0] unused;
    bit          error;
    data = {7'h0, 1'b1, 7'h0, 17'(delay)};
    env.apb.transfer(1, env.regs.live_address(p, ONU, 0), data, unused, error, 4'hF, 1);
    ready_tick = env.sys.edges_total;
    waits = env.apb.last_wait_states;
    check(!error && !env.apb.timed_out, $sformatf(
          "port %0d: live write of delay %0d refused or never completed", p, delay));
    if (error) return;
    env.regs.post_live(p, ONU, 0, data, env.apb.last_edge);
    if (image) env.setups[p].live[ONU].eqd = EQD_W'(delay);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Result register, ONU delay and ranging events against the
  // specification's values and the model
  task check_ranging(int unsigned p, int unsigned delay, int unsigned done, string label);
    logic        [31:0] data;
    logic        [31:0] expected;
    logic        [31:0] word0;
    logic        [15:0] status;
    logic        [15:0] modelled;
    int unsigned        count;
    bit                 error;

    expected = gdb_ref_model::ranging_word(delay, ONU, OUTCOME_DONE);
    env.regs.read_ok(env.regs.port_base(p) + env.regs.RANGING_RESULT, data);
    check(data == expected && data == env.model.expected_ranging_result(p), $sformatf(
          "%s: port %0d RANGING_RESULT %h, %h expected, model %h",
          label,
          p,
          data,
          expected,
          env.model.expected_ranging_result(
              p
          )
          ));

    env.regs.read(env.regs.live_address(p, ONU, 0), word0, error);
    check(!error && word0[16:0] == delay && word0[24] && env.model.port[p].live[ONU].eqd == delay,
          $sformatf(
          "%s: port %0d ONU %0d delay %0d ranged %0d, %0d expected, model %0d",
          label,
          p,
          ONU,
          word0[16:0],
          word0[24],
          delay,
          env.model.port[p].live[ONU].eqd
          ));

    env.regs.read_event_count(p, RANGING_DONE, count);
    check(count == done && env.model.read_event_count(p, RANGING_DONE) == done, $sformatf(
          "%s: port %0d %0d ranging done events, %0d expected", label, p, count, done));
    env.regs.read_event_count(p, RANGING_FAILED, count);
    check(count == 0 && env.model.read_event_count(p, RANGING_FAILED) == 0, $sformatf(
          "%s: port %0d %0d ranging failed events", label, p, count));

    env.regs.read_irq_status(p, status);
    modelled = env.model.expected_irq_status(p);
    check(
        status[RANGING_DONE] && !status[RANGING_FAILED] &&
          (status & RANGING_EVENTS) == (modelled & RANGING_EVENTS),
        $sformatf("%s: port %0d IRQ_STATUS %h, model %h", label, p, status, modelled));
    env.regs.clear_irq(p, RANGING_EVENTS);
    env.model.irq_status_written(p, RANGING_EVENTS);
  endtask

  // Result register of a result still held, read in the first cycles after
  // the cutoff
  task check_held(int unsigned p, int unsigned old_delay, string label);
    logic        [31:0] data;
    logic        [31:0] expected;
    int unsigned        count;
    expected = gdb_ref_model::ranging_word(old_delay, ONU, OUTCOME_DONE);
    env.regs.read_ok(env.regs.port_base(p) + env.regs.RANGING_RESULT, data);
    check(data == expected && data == env.model.expected_ranging_result(p), $sformatf(
          "%s: port %0d RANGING_RESULT %h, %h expected while held, model %h",
          label,
          p,
          data,
          expected,
          env.model.expected_ranging_result(
              p
          )
          ));
    env.regs.read_event_count(p, RANGING_DONE, count);
    check(count == 0 && env.model.read_event_count(p, RANGING_DONE) == 0, $sformatf(
          "%s: port %0d %0d ranging done events while held", label, p, count));
  endtask

  function void check_positions(int unsigned p, longint expected[$]);
    string text;
    bit    same;
    text = "";
    foreach (ranging_positions[p][i]) text = {text, $sformatf(" %0d", ranging_positions[p][i])};
    same = ranging_positions[p].size() == expected.size();
    foreach (expected[i]) if (same && ranging_positions[p][i] != expected[i]) same = 0;
    check(same, $sformatf("port %0d: ranging events accepted at positions%s", p, text));
  endfunction

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    commit_result_t result;
    longint         cutoff_tick;
    longint         latest_tick;
    longint         ready_tick;
    int unsigned    waits;
    bit             error;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      gdb_port_setup setup;
      int unsigned   window_size;
      setup = env.setups[p];
      standard_settings(p);
      setup.shadow.cfg.discovery_period = 1;
      setup.shadow.cfg.ranging_timeout  = 2;
      setup.set_onu(ONU, PROFILE, first_delay[p]);
      setup.set_alloc(REPORT_ALLOC, ONU, 1, TIER_BEST_EFFORT, 10, 0, 0, 400, 600);
      setup.set_alloc(FIXED_ALLOC, ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, FIXED_WORDS);
      window_size = FIXED_WORDS + profile_overhead(setup.shadow.profile[PROFILE]);
      setup.set_window(0, WINDOW_FIXED, FIXED_ALLOC, FIXED_START, window_size);
      env.populations[p].set_load(REPORT_ALLOC, 2000);
      env.receivers[p].ranging_answer = 0;
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    fork
      watch_ranging_events();
    join_none
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;

    // Frame N: every port takes a command at its cutoff
    env.wait_frames(0, 1);
    env.wait_position(0, 1000);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.range_onu(p, ONU, error);
      check(!error, $sformatf("port %0d: ranging command refused", p));
      expect_delay(p, 0, first_delay[p], 1);
      expect_delay(p, 1, ranged_delay[p], p == 2);
    end
    expect_delay(0, 2, ranged_delay[0], 1);
    expect_delay(1, 2, ranged_delay[1], 1);
    expect_delay(2, 2, before_delay);
    expect_delay(3, 2, ranged_delay[3], 1);
    expect_delay(0, 3, ranged_delay[0]);
    expect_delay(1, 3, ranged_delay[1]);
    expect_delay(2, 3, before_delay);
    expect_delay(3, 3, held_delay);
    expect_delay(0, 4, second_delay[0]);
    expect_delay(1, 4, second_delay[1]);
    expect_delay(2, 4, before_delay);
    expect_delay(3, 4, held_delay);
    image_after[3][scheduled_frame(3, 2)] = held_delay;
    image_after[0][scheduled_frame(0, 3)] = second_delay[0];
    image_after[1][scheduled_frame(1, 3)] = second_delay[1];

    // Frame N+1: results in the last four cycles before the cutoff
    env.wait_frames(0, 1);
    env.wait_position(0, 1000);
    for (int unsigned p = 2; p < NUM_PORTS; p++) begin
      env.regs.range_onu(p, ONU, error);
      check(!error, $sformatf("port %0d: queued ranging command refused", p));
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) send_result(p, cutoff - 4 + p, ranged_delay[p]);
    env.wait_position(0, cutoff);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_ranging(p, ranged_delay[p], 1, "result before the cutoff");
    end

    // Ports 0 and 1 range the ONU again
    env.wait_position(0, cutoff + 3000);
    for (int unsigned p = 0; p < 2; p++) begin
      env.regs.range_onu(p, ONU, error);
      check(!error, $sformatf("port %0d: second ranging command refused", p));
    end

    // Frame N+2: host writes on ports 2 and 3 on both sides of the cutoff,
    // after the result of port 2's queued command
    env.wait_frames(0, 1);
    env.wait_position(0, 500);
    send_result(2, 1000, repeat_delay);
    env.wait_position(0, 2000);
    cutoff_tick = env.position_tick(2, cutoff);
    wait_tick(cutoff_tick - 4);
    timed_delay_write(2, before_delay, 1, ready_tick, waits);
    check(env.framers[2].position_at(ready_tick) == cutoff - 1 && waits == 1, $sformatf(
          "port 2: PREADY at position %0d after %0d wait states, position %0d after 1 expected",
          env.framers[2].position_at(
              ready_tick
          ),
          waits,
          cutoff - 1
          ));
    check(env.framers[3].position_at(env.sys.edges_total + 1) == cutoff,
          "port 3: the write does not start in the cutoff cycle");
    timed_delay_write(3, held_delay, 0, ready_tick, waits);
    latest_tick = env.position_tick(3, deadline) + LIVE_HOLD_MOST + 2;
    check(waits > 1 && ready_tick > cutoff_tick + 2 && ready_tick <= latest_tick, $sformatf(
          "port 3: write issued in the cutoff cycle ends at position %0d after %0d wait states",
          env.framers[3].position_at(
              ready_tick
          ),
          waits
          ));

    // Frame N+3: results in the cutoff cycle and the cycle after it
    env.wait_frames(0, 1);
    env.wait_position(0, 1000);
    send_result(0, cutoff, second_delay[0]);
    send_result(1, cutoff + 1, second_delay[1]);
    env.wait_position(0, cutoff + 1);
    for (int unsigned p = 0; p < 2; p++) env.setups[p].live[ONU].eqd = EQD_W'(ranged_delay[p]);
    check_held(0, ranged_delay[0], "result in the cutoff cycle");
    check_held(1, ranged_delay[1], "result after the cutoff cycle");
    env.wait_position(0, deadline + 1000);
    for (int unsigned p = 0; p < 2; p++) begin
      check_ranging(p, second_delay[p], 1, "result at or after the cutoff");
    end
    for (int unsigned p = 2; p < NUM_PORTS; p++) begin
      logic [31:0] word0;
      logic [31:0] data;
      logic [31:0] expected;
      env.regs.read(env.regs.live_address(p, ONU, 0), word0, error);
      check(!error && word0[16:0] == (p == 2 ? before_delay : held_delay), $sformatf(
            "port %0d: ONU %0d delay %0d after the host write", p, ONU, word0[16:0]));
      expected =
          gdb_ref_model::ranging_word(p == 2 ? repeat_delay : ranged_delay[p], ONU, OUTCOME_DONE);
      env.regs.read_ok(env.regs.port_base(p) + env.regs.RANGING_RESULT, data);
      check(data == expected && data == env.model.expected_ranging_result(p), $sformatf(
            "port %0d: RANGING_RESULT %h after the queued command, %h expected", p, data, expected
            ));
    end

    // Frame N+4: the lists of the held writes
    env.wait_frames(0, 1);
    env.wait_position(0, deadline + 1000);

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      longint positions[$];
      positions.push_back(cutoff - 4 + p);
      if (p < 2) positions.push_back(cutoff + p);
      if (p == 2) positions.push_back(1000);
      check_positions(p, positions);
      check(lists_checked[p] == 5, $sformatf(
            "port %0d: %0d of 5 lists checked for the ONU's delay", p, lists_checked[p]));
      check_lists(p, 6);
      check(env.scoreboard.fallbacks_seen[p] == 0, $sformatf(
            "port %0d: %0d fallback lists", p, env.scoreboard.fallbacks_seen[p]));
      check_port_events(p, MODELLED_EVENTS, "end of test");
    end
  endtask

endclass
