// =============================================================================
// test_malformed_inputs.svh : malformed words dropped and counted
// =============================================================================

class test_malformed_inputs extends gdb_test_base;

  function new();
    super.new("test_malformed_inputs");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned alloc, int unsigned value_a,
                                    int unsigned value_b);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.alloc   = ALLOC_W'(alloc);
    word.onu     = env.setups[0].active.sla[alloc].onu;
    word.rx_tag  = TAG_W'(env.model.superframe(0));
    word.value_a = WORD_W'(value_a);
    word.value_b = 24'(value_b);
    return word;
  endfunction

  virtual task body();
    int unsigned         count;
    logic         [31:0] data;
    logic         [15:0] status;
    report_t             report;
    hint_t               hint;
    burst_event_t        word;
    longint              now;
    gdb_ref_supervisor   supervisor;
    int unsigned         tag;
    int unsigned         errors;
    longint              expected_start;
    int unsigned         expected_onu;
    longint              tolerance;

    reset_and_wait();
    env.receivers[0].events_on = 0;
    bring_up(0, 6, 2, 150);
    arm_lists(0);
    env.wait_frames(0, 1);

    // Counters and interrupts start from zero
    env.regs.read_event_count(0, env.regs.EVENT_MALFORMED_REPORT, count);
    env.regs.read_event_count(0, env.regs.EVENT_EVENT_ERROR, count);
    env.regs.read_ok(env.regs.MALFORMED_HINTS, data);
    env.regs.clear_irq(0, 16'hFFFF);
    env.regs.write_ok(env.regs.GLOBAL_IRQ, 32'h1);

    // Five reports with reserved bits set
    env.wait_position(0, 3000);
    now = env.sys.edges_total + 1;
    for (int unsigned k = 0; k < 5; k++) begin
      report           = '0;
      report.alloc     = ALLOC_W'(k);
      report.reserved  = 3'(k % 7 + 1);
      report.rx_tag    = TAG_W'(env.model.superframe(0));
      report.occupancy = 24'(5000 + k);
      env.framers[0].queue_report_word(report, now + k);
    end

    // Five hints with reserved bits set
    for (int unsigned k = 0; k < 5; k++) begin
      hint       = '0;
      hint.alloc = ALLOC_W'(k);
      hint.words = 16'(10);
      if (k < 3) hint.reserved_low = 5'(1 << k);
      else hint.reserved_high = 32'(1 << (8 * k - 20));
      env.hints.add_word(now + k, hint);
    end

    // Four burst events of reserved kinds and two malformed usage events,
    // then a usage event of a reporting allocation, dropped without a count
    foreach (env.setups[0].active.sla[a]) begin
      if (a >= 4) break;
      word = event_word(EVENT_START, a, 100, 0);
      word.kind = a < 2 ? 4'd0 : 4'd7 + 4'(a);
      env.receivers[0].event_queue.push_back(word);
    end
    env.receivers[0].event_queue.push_back(event_word(EVENT_USAGE, 0, 0, 0));
    env.receivers[0].event_queue.push_back(event_word(EVENT_USAGE, 1, 20, 21));
    env.receivers[0].event_queue.push_back(event_word(EVENT_USAGE, 2, 20, 20));

    env.wait_frames(0, 2);
    env.regs.read_event_count(0, env.regs.EVENT_MALFORMED_REPORT, count);
    check(count == 5, $sformatf("%0d malformed reports counted, 5 sent", count));
    env.regs.read_event_count(0, env.regs.EVENT_EVENT_ERROR, count);
    check(count == 6, $sformatf("%0d burst-event errors counted, 6 sent", count));
    env.regs.read_ok(env.regs.MALFORMED_HINTS, data);
    check(data[15:0] == 5, $sformatf("%0d malformed hints counted, 5 sent", data[15:0]));
    env.regs.read_irq_status(0, status);
    check(status[env.regs.EVENT_MALFORMED_REPORT] && status[env.regs.EVENT_EVENT_ERROR], $sformatf(
          "IRQ_STATUS %h after malformed reports and events", status));
    env.regs.read_ok(env.regs.GLOBAL_IRQ, data);
    check(data[0], "malformed hint interrupt not set");

    // A masked interrupt raises o_irq, a clear drops it again
    env.regs.write_ok(env.regs.port_base(0) + env.regs.IRQ_MASK,
                      32'(1 << env.regs.EVENT_MALFORMED_REPORT));
    repeat (4) @(posedge env.sys.i_clk);
    check(env.apb_bus.irq === 1'b1, "irq low with a masked status bit set");
    env.regs.write_ok(env.regs.port_base(0) + env.regs.IRQ_MASK, 32'h0);
    repeat (4) @(posedge env.sys.i_clk);
    check(env.apb_bus.irq === 1'b0, "irq high with every bit masked");

    // ===========================================================================
    // Ranging, supervisor and frame sync rows
    // ===========================================================================

    // The model's counts are cleared to match the reads above
    void'(env.model.read_event_count(0, env.regs.EVENT_EVENT_ERROR));
    void'(env.model.read_event_count(0, env.regs.EVENT_SYNC_ERROR));
    check_port_events(0, 16'h1010, "before the supervisor rows");

    // The cutoff has closed the frame before, so the supervisor checks this
    // frame from its first burst
    env.wait_position(0, cutoff + 4000);
    supervisor = env.model.port[0].supervisor;
    tag = env.model.superframe(0);
    check(supervisor.started && supervisor.check_frame == tag,
          $sformatf("model supervisor on frame %0d, frame %0d expected", supervisor.check_frame, tag
          ));

    // A ranging result with no ranging in progress
    env.receivers[0].event_queue.push_back(event_word(EVENT_RANGING, 0, 0, 40));

    // Starts tagged four frames ahead and for the closed frame before
    word = event_word(EVENT_START, 1, 30000, 0);
    word.rx_tag = TAG_W'(tag + 4);
    env.receivers[0].event_queue.push_back(word);
    word.rx_tag = TAG_W'(tag - 1);
    env.receivers[0].event_queue.push_back(word);

    // A loss one word beyond the tolerance behind the first expected burst
    // matches nothing, because that burst can still be the loss. The same
    // loss in place loses the burst.
    tolerance = env.setups[0].active.cfg.burst_tolerance;
    check(supervisor.burst_onu.size() != 0, "the frame has no burst to lose");
    if (supervisor.burst_onu.size() != 0) begin
      expected_start = supervisor.burst_start[0];
      expected_onu   = supervisor.burst_onu[0];
    end else begin
      expected_start = 0;
      expected_onu   = ONUS_PER_PORT - 1;
    end
    word         = event_word(EVENT_LOSS, 0, expected_start + tolerance + 1, 0);
    word.onu     = ONU_W'(expected_onu);
    env.receivers[0].event_queue.push_back(word);
    word.value_a = WORD_W'(expected_start);
    env.receivers[0].event_queue.push_back(word);
    env.wait_cycles(100);
    check(env.receivers[0].event_queue.size() == 0, "burst events still queued");
    env.regs.read_event_count(0, env.regs.EVENT_EVENT_ERROR, errors);
    check(errors == 4, $sformatf(
          "%0d burst-event errors counted for a ranging result, two stale starts and a loss, 4 expected",
          errors));
    check(env.model.read_event_count(0, env.regs.EVENT_EVENT_ERROR) == 4,
          "model counts other than 4 burst-event errors");

    // A single pulse in mid-frame and a long one at the frame end. The long
    // one starts a cycle early, so it is misplaced and the wrap under it has
    // no pulse. The frame list check pauses over the pulse in mid-frame.
    env.scoreboard.expect_lists[0] = 0;
    env.framers[0].extra_pulses.push_back(env.position_tick(0, cutoff + 8000));
    env.wait_position(0, cutoff + 8100);
    env.scoreboard.expect_lists[0] = 1;
    env.regs.read_event_count(0, env.regs.EVENT_SYNC_ERROR, count);
    check(count == 1, $sformatf("%0d sync errors after a pulse in mid-frame, 1 expected", count));
    check(env.model.read_event_count(0, env.regs.EVENT_SYNC_ERROR) == 1,
          "model counts other than 1 sync error");
    env.framers[0].pulse_cycles = 2;
    env.framers[0].extra_pulses.push_back(env.framers[0].frame_of(env.sys.edges_total) +
                                          FRAME_WORDS - 1);
    env.wait_frames(0, 1);
    env.wait_cycles(10);
    env.framers[0].pulse_cycles = 1;
    env.regs.read_event_count(0, env.regs.EVENT_SYNC_ERROR, count);
    check(count == 2, $sformatf("%0d sync errors after an early long pulse, 2 expected", count));
    check(env.model.read_event_count(0, env.regs.EVENT_SYNC_ERROR) == 2,
          "model counts other than 2 sync errors");
    check_port_events(0, 16'h1030, "after an early long pulse");
    check(env.model.port[0].in_sync, "model lost sync after two pulses out of place");
    check_lists(0, 5);
  endtask

endclass
