// =============================================================================
// test_malformed_inputs.svh : malformed words dropped and counted
// =============================================================================

class test_malformed_inputs extends gdb_test_base;

  function new();
    super.new("test_malformed_inputs");
    watchdog_cycles = 14 * FRAME_WORDS;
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

    env.wait_frames(0, 1);
    check_lists(0, 4);
  endtask

endclass
