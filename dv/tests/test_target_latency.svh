// =============================================================================
// test_target_latency.svh : list completion after four coincident cutoffs
// =============================================================================

class test_target_latency extends gdb_test_base;

  localparam int unsigned TARGET_CYCLES = 16000;

  int unsigned frames           = 3;
  longint      worst_cycles;
  longint      solves_measured;

  function new();
    super.new("test_target_latency");
    cutoff   = 18000;
    deadline = 18000 + TARGET_CYCLES;
  endfunction

  // Equal phases put the four cutoffs in one cycle
  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  // Polls solve busy of every port from the cutoff until each has fallen
  task measure_frame();
    longint      cutoff_tick;
    bit          pending     [NUM_PORTS];
    int unsigned remaining;

    env.wait_position(0, cutoff);
    cutoff_tick = env.sys.edges_total;
    remaining   = NUM_PORTS;
    foreach (pending[p]) pending[p] = 1;
    while (remaining != 0 && env.sys.edges_total < cutoff_tick + FRAME_WORDS) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        int unsigned count;
        bit          in_sync;
        bit          busy;
        if (!pending[p]) continue;
        env.regs.read_port_status(p, count, in_sync, busy);
        if (!busy) begin
          longint elapsed;
          elapsed = env.sys.edges_total - cutoff_tick;
          pending[p] = 0;
          remaining--;
          solves_measured++;
          if (elapsed > worst_cycles) worst_cycles = elapsed;
        end
      end
    end
  endtask

  virtual task body();
    commit_result_t result;
    longint         fallbacks;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      standard_population(p, ONUS_PER_PORT, ALLOCS_PER_PORT / ONUS_PER_PORT, 60);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    arm_all();
    env.wait_frames(0, 2);

    repeat (frames) measure_frame();
    env.wait_frames(0, 1);

    fallbacks = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, frames);
      fallbacks += env.scoreboard.fallbacks_seen[p];
    end
    check(fallbacks == 0, $sformatf("%0d fallback lists", fallbacks));
    check(solves_measured == NUM_PORTS * frames, $sformatf(
          "%0d of %0d solves seen to end", solves_measured, NUM_PORTS * frames));
    check(worst_cycles <= TARGET_CYCLES, $sformatf(
          "a list took %0d cycles from the cutoff", worst_cycles));
    report_figure("cycles from report cutoff to the last complete list, 2048 allocations active",
                  worst_cycles, "cycles", "<= 16000",
                  worst_cycles <= TARGET_CYCLES && fallbacks == 0, "test");
  endtask

  task arm_all();
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
  endtask

endclass
