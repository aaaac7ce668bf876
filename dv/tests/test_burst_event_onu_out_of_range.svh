// =============================================================================
// test_burst_event_onu_out_of_range.svh : ONU field past the build's ONUs
// =============================================================================

// Runs on a build with fewer ONUs per port than the package gives (Makefile,
// TEST_ARGS). Events of every known kind whose ONU field is the first ONU
// past the build's last, or 127, are dropped and counted as one burst-event
// error each, with no other effect. The same kinds naming the last ONU of
// the build, which has no burst, take their usual course: idle energy and
// the start are rogue, the end closes the start's burst, and the usage event
// moves the estimate. A loss or ranging result that names an ONU in range
// is also counted as an error here, so those two kinds are checked only for
// the count.
class test_burst_event_onu_out_of_range extends gdb_test_base;

  localparam int unsigned SILENT_ONU = 5;
  localparam int unsigned SILENT_ALLOC = 5;
  localparam int unsigned GRANTED = 16;
  localparam logic [15:0] SUPERVISOR_EVENTS = 16'h1700;

  event_kind_e kinds[6] = '{
      EVENT_START, EVENT_END, EVENT_LOSS, EVENT_IDLE_ENERGY, EVENT_USAGE, EVENT_RANGING
  };

  function new();
    super.new("test_burst_event_onu_out_of_range");
    watchdog_cycles = 16 * FRAME_WORDS;
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned onu);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.rx_tag  = TAG_W'(env.model.superframe(0));
    word.onu     = ONU_W'(onu);
    word.alloc   = ALLOC_W'(kind == EVENT_USAGE ? SILENT_ALLOC : 0);
    word.value_a = WORD_W'(kind == EVENT_USAGE ? GRANTED : 0);
    word.value_b = 24'(kind == EVENT_USAGE ? GRANTED : 0);
    return word;
  endfunction

  task read_estimate(output longint estimate);
    logic [31:0] data;
    env.regs.read_ok(env.regs.port_base(0) + env.regs.ESTIMATE_WINDOW +
                     APB_ADDR_W'(8 * SILENT_ALLOC), data);
    estimate = data[23:0];
  endtask

  virtual task body();
    commit_result_t              result;
    gdb_port_setup               setup;
    int unsigned                 last_onu;
    int unsigned                 outside      [2];
    int unsigned                 count;
    int unsigned                 expected     [16];
    longint                      estimate;
    longint                      now_estimate;
    logic                 [31:0] data;

    if (dut_onus >= ONUS_PER_PORT) begin
      fail($sformatf("the block has %0d ONUs per port, so no ONU field is out of range", dut_onus));
      return;
    end
    last_onu = dut_onus - 1;
    outside  = '{dut_onus, ONUS_PER_PORT - 1};

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, 8, 1, 200);
    setup.set_alloc(SILENT_ALLOC, SILENT_ONU, 0, TIER_BEST_EFFORT, 10, 0, 0, 400, 4000);
    env.populations[0].behaviour[SILENT_ONU] = ONU_SILENT;
    env.populations[0].set_load(SILENT_ALLOC, 0);
    env.receivers[0].rogue_pct = 0;
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);
    env.wait_frames(0, 2);
    check_port_events(0, SUPERVISOR_EVENTS, "before the events");
    for (int unsigned word = 0; word < 2; word++) begin
      env.regs.read_ok(env.regs.port_base(0) + env.regs.SUPERVISOR_WINDOW +
                       APB_ADDR_W'(8 * last_onu + 4 * word), data);
      void'(env.model.read_supervisor_word(0, last_onu, word));
    end

    // Far from the bursts and the cutoff of the frame, every kind with both
    // ONUs out of range, then the controls in range
    env.wait_position(0, cutoff + 6000);
    read_estimate(estimate);
    foreach (outside[k]) begin
      foreach (kinds[i]) env.receivers[0].event_queue.push_back(event_word(kinds[i], outside[k]));
    end
    env.receivers[0].event_queue.push_back(event_word(EVENT_IDLE_ENERGY, last_onu));
    env.receivers[0].event_queue.push_back(event_word(EVENT_START, last_onu));
    env.receivers[0].event_queue.push_back(event_word(EVENT_END, last_onu));
    env.receivers[0].event_queue.push_back(event_word(EVENT_USAGE, last_onu));
    estimate += (32 * GRANTED > estimate) ? (32 * GRANTED - estimate) >> 1 : 0;
    env.wait_cycles(200);

    foreach (expected[e]) expected[e] = 0;
    expected[EVENT_BURST_ERROR] = 2 * $size(kinds);
    expected[EVENT_ROGUE] = 2;
    for (int unsigned e = 0; e < 16; e++) begin
      if (!SUPERVISOR_EVENTS[e]) continue;
      env.regs.read_event_count(0, e, count);
      check(count == expected[e], $sformatf("EVENT_COUNT[%0d] reads %0d, %0d expected", e, count,
                                            expected[e]));
      check(env.model.read_event_count(0, e) == expected[e], $sformatf(
            "model counts other than %0d for EVENT_COUNT[%0d]", expected[e], e));
    end
    for (int unsigned word = 0; word < 2; word++) begin
      logic [31:0] expected_data;
      expected_data = word == 0 ? 32'h0 : 32'h1;
      env.regs.read_ok(env.regs.port_base(0) + env.regs.SUPERVISOR_WINDOW +
                       APB_ADDR_W'(8 * last_onu + 4 * word), data);
      check(data == expected_data && env.model.read_supervisor_word(0, last_onu, word) ==
            expected_data, $sformatf("ONU %0d supervisor word %0d reads %h, %h expected",
                                     last_onu, word, data, expected_data));
    end
    read_estimate(now_estimate);
    check(now_estimate == estimate && now_estimate == env.model.port[0].estimate[SILENT_ALLOC],
          $sformatf("estimate %0d after the usage events, %0d expected, model %0d", now_estimate,
                    estimate, env.model.port[0].estimate[SILENT_ALLOC]));
    env.wait_frames(0, 2);
    check_port_events(0, SUPERVISOR_EVENTS, "after the events");
    check_lists(0, 3);
  endtask

endclass
