// =============================================================================
// test_stream_stalls.svh : words held through the sweep and a full usage FIFO
// =============================================================================

class test_stream_stalls extends gdb_test_base;

  localparam int unsigned USAGE_FIFO_DEPTH = 32;
  localparam int unsigned SILENT_ONUS = 8;
  localparam int unsigned SILENT_ALLOCS = 16;
  localparam int unsigned REPORTING_ONUS = 100;
  localparam int unsigned BURST_EVENTS = 48;

  // Words held through the sweep
  localparam int unsigned HELD_REPORT = 0;
  localparam int unsigned HELD_EVENT = 1;
  localparam int unsigned HELD_USAGE = 2;
  localparam int unsigned HELD_HINT = 3;

  // Stalled edges of the sweep by stream, and the edge that took each word
  int unsigned sweep_stalls[4];
  longint      taken_edge  [4];

  // Usage burst after the cutoff
  longint      burst_tick;
  int unsigned burst_taken;
  int unsigned taken_before_stall;
  int unsigned usage_stalls;
  bit          stalled;

  function new();
    super.new("test_stream_stalls");
    watchdog_cycles = 12 * FRAME_WORDS;
  endfunction

  // ===========================================================================
  // Words offered through reset and the sweep
  // ===========================================================================

  function void offer_sweep_words();
    report_t      report;
    burst_event_t word;
    hint_t        hint;

    report          = '0;
    report.alloc    = 9'd7;
    report.reserved = 3'd2;
    env.framers[0].queue_report_word(report, 0);

    word       = '0;
    word.kind  = 4'd0;
    word.alloc = 9'd3;
    env.receivers[1].event_queue.push_back(word);

    word         = '0;
    word.kind    = EVENT_USAGE;
    word.alloc   = 9'd4;
    word.value_a = '0;
    env.receivers[2].event_queue.push_back(word);

    hint              = '0;
    hint.alloc        = 9'd5;
    hint.words        = 16'd12;
    hint.reserved_low = 5'd1;
    env.hints.add_word(0, hint);
  endfunction

  function void note_stream(int unsigned stream, logic valid, logic ready, longint edge_index);
    if (valid !== 1'b1) return;
    if (ready !== 1'b1 && edge_index < INIT_SWEEP_CYCLES) sweep_stalls[stream]++;
    if (ready === 1'b1 && taken_edge[stream] < 0) taken_edge[stream] = edge_index;
  endfunction

  // Edge 0 is the first edge that samples reset high
  task watch_sweep();
    longint edge_index;
    foreach (taken_edge[s]) taken_edge[s] = -1;
    forever begin
      @(posedge env.sys.i_clk);
      if (env.sys.rst_n !== 1'b1) continue;
      edge_index = env.sys.edge_now();
      note_stream(HELD_REPORT, env.port_bus[0].report_valid, env.port_bus[0].report_ready,
                  edge_index);
      note_stream(HELD_EVENT, env.port_bus[1].burst_event_valid, env.port_bus[1].burst_event_ready,
                  edge_index);
      note_stream(HELD_USAGE, env.port_bus[2].burst_event_valid, env.port_bus[2].burst_event_ready,
                  edge_index);
      note_stream(HELD_HINT, env.hint_bus.valid, env.hint_bus.ready, edge_index);
      if (edge_index > 2 * INIT_SWEEP_CYCLES) break;
    end
  endtask

  task check_sweep();
    int unsigned   count;
    logic   [31:0] data;
    string         names  [4] = '{"report", "burst-event", "usage", "hint"};

    foreach (sweep_stalls[s]) begin
      $display("sweep: %s word stalled for %0d edges, taken at edge %0d", names[s],
               sweep_stalls[s], taken_edge[s]);
      check(sweep_stalls[s] == INIT_SWEEP_CYCLES, $sformatf(
            "%s word stalled for %0d edges of the %0d-cycle sweep",
            names[s],
            sweep_stalls[s],
            INIT_SWEEP_CYCLES
            ));
      check(taken_edge[s] == INIT_SWEEP_CYCLES, $sformatf(
            "%s word taken at edge %0d, %0d expected", names[s], taken_edge[s], INIT_SWEEP_CYCLES));
    end

    env.regs.read_event_count(0, env.regs.EVENT_MALFORMED_REPORT, count);
    check(count == 1 && env.model.read_event_count(0, env.regs.EVENT_MALFORMED_REPORT) == 1,
          $sformatf("port 0: %0d malformed reports counted, 1 sent", count));
    for (int unsigned p = 1; p <= 2; p++) begin
      env.regs.read_event_count(p, env.regs.EVENT_EVENT_ERROR, count);
      check(count == 1 && env.model.read_event_count(p, env.regs.EVENT_EVENT_ERROR) == 1,
            $sformatf("port %0d: %0d burst-event errors counted, 1 sent", p, count));
    end
    env.regs.read_ok(env.regs.MALFORMED_HINTS, data);
    check(data[15:0] == 1 && env.model.read_malformed_hints() == 1, $sformatf(
          "%0d malformed hints counted, 1 sent", data[15:0]));
  endtask

  // ===========================================================================
  // Usage FIFO filled in the hold after the cutoff
  // ===========================================================================

  function void silent_population();
    gdb_port_setup setup;
    setup = env.setups[0];
    for (int unsigned o = 0; o < SILENT_ONUS; o++) setup.set_onu(o, o % PROFILES_PER_PORT, 20 * o);
    for (int unsigned a = 0; a < SILENT_ALLOCS; a++) begin
      setup.set_alloc(a, a % SILENT_ONUS, 0, TIER_BEST_EFFORT, 4 + a, 0, 0, 2000, 20000);
      env.populations[0].set_load(a, 300);
    end
  endfunction

  function burst_event_t usage_word(int unsigned index);
    burst_event_t word;
    int unsigned  alloc;
    alloc        = index % SILENT_ALLOCS;
    word         = '0;
    word.kind    = EVENT_USAGE;
    word.alloc   = ALLOC_W'(alloc);
    word.onu     = ONU_W'(alloc % SILENT_ONUS);
    word.rx_tag  = TAG_W'(env.model.superframe(0));
    word.value_a = WORD_W'(16 + index);
    word.value_b = 24'(index % 3 == 0 ? (16 + index) / 2 : 16 + index);
    return word;
  endfunction

  task watch_usage();
    forever begin
      @(posedge env.sys.i_clk);
      if (burst_tick < 0 || env.sys.edges_total <= burst_tick) continue;
      if (env.port_bus[0].burst_event_valid !== 1'b1) continue;
      if (env.port_bus[0].burst_event_ready === 1'b1) begin
        burst_taken++;
        if (!stalled) taken_before_stall++;
      end else begin
        usage_stalls++;
        stalled = 1;
      end
    end
  endtask

  task check_estimates();
    for (int unsigned alloc = 0; alloc < SILENT_ALLOCS; alloc++) begin
      logic [31:0] word0;
      env.regs.read_ok(env.regs.port_base(0) + env.regs.ESTIMATE_WINDOW + APB_ADDR_W'(8 * alloc),
                       word0);
      check(env.model.estimate_allowed(0, alloc, word0), $sformatf(
            "allocation %0d estimate %0d, model %0d",
            alloc,
            word0,
            env.model.port[0].estimate[alloc]
            ));
    end
  endtask

  virtual task body();
    commit_result_t result;

    burst_tick = -1;
    offer_sweep_words();
    fork
      watch_sweep();
    join_none
    reset_and_wait();
    env.wait_cycles(INIT_SWEEP_CYCLES);
    check_sweep();

    // The events are held from the cutoff until the Gather phase has read
    // every estimate. The reporting allocations make the walk, and so the
    // hold, last about 300 cycles, so a burst that starts at the cutoff
    // fills the FIFO.
    standard_settings(0);
    silent_population();
    standard_population(0, REPORTING_ONUS, 3, 500, SILENT_ONUS, SILENT_ALLOCS);
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    fork
      watch_usage();
    join_none
    env.wait_position(0, cutoff);
    burst_tick = env.sys.edges_total;
    for (int unsigned i = 0; i < BURST_EVENTS; i++) begin
      env.receivers[0].event_queue.push_back(usage_word(i));
    end
    env.wait_position(0, cutoff + 4000);
    $display("usage burst: %0d events taken, %0d before the first stall, %0d stalled edges",
             burst_taken, taken_before_stall, usage_stalls);
    check(usage_stalls > 0, "the usage burst never found the FIFO full");
    check(taken_before_stall == USAGE_FIFO_DEPTH, $sformatf(
          "ready fell after %0d events of the hold, the FIFO holds %0d",
          taken_before_stall,
          USAGE_FIFO_DEPTH
          ));
    check(burst_taken >= BURST_EVENTS, $sformatf(
          "%0d events taken after the cutoff, %0d sent", burst_taken, BURST_EVENTS));
    check_estimates();
    env.wait_frames(0, 2);
    check_lists(0, 2);
    check_estimates();
  endtask

endclass
