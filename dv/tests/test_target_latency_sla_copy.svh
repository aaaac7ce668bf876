// =============================================================================
// test_target_latency_sla_copy.svh : list latency with the cutoff inside SLA copies
// =============================================================================

// All 2,048 allocations are active and reporting, and the four ports share
// one frame phase and a cutoff early in the frame. A commit of every port
// is requested so that the four walk slots end between 4,000 and 12,000
// cycles before one frame start F, so all four banks swap at F and the four
// SLA copies run one after another from F. Each port's FIFO and poll sweep
// wait from the swap until its own copy ends, at most 2,057 cycles after F,
// and the walk waits for them, so the cutoff of every port falls inside the
// time its copy holds it.
//
// The cycles from the cutoff until each port's solve busy falls, which is
// the cycle after the placer reports its list complete, are measured in the
// swap frame and in plain frames, and the latest list of the swap frame must
// be complete within the requirements' 16,000 cycles. Every list is compared
// with the model.
class test_target_latency_sla_copy extends gdb_test_base;

  localparam int unsigned TARGET_CYCLES = 16000;
  localparam int unsigned COPY_CUTOFF = 300;
  localparam int unsigned SLOT_CYCLES = 10000;

  // Request position in the frame two before F, so the first walk starts
  // 44,000 cycles before F and the fourth slot ends 4,000 cycles before it
  localparam int unsigned REQUEST_POSITION = 2 * FRAME_WORDS - 44000;

  longint worst_plain;
  longint worst_swap;
  bit     commits_done;
  longint swap_cycles [NUM_PORTS];

  function new();
    super.new("test_target_latency_sla_copy");
    cutoff   = COPY_CUTOFF;
    deadline = COPY_CUTOFF + TARGET_CYCLES;
  endfunction

  virtual function void build();
    watchdog_cycles = 26 * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  // Polls solve busy of every port from the cutoff until each has fallen
  task measure_frame(output longint elapsed[NUM_PORTS]);
    longint      cutoff_tick;
    bit          pending     [NUM_PORTS];
    int unsigned remaining;

    env.wait_position(0, cutoff);
    cutoff_tick = env.sys.edges_total;
    remaining   = NUM_PORTS;
    foreach (pending[p]) begin
      pending[p] = 1;
      elapsed[p] = -1;
    end
    while (remaining != 0 && env.sys.edges_total < cutoff_tick + FRAME_WORDS / 2) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        int unsigned count;
        bit          in_sync;
        bit          busy;
        if (!pending[p]) continue;
        env.regs.read_port_status(p, count, in_sync, busy);
        if (!busy) begin
          elapsed[p] = env.sys.edges_total - cutoff_tick;
          pending[p] = 0;
          remaining--;
        end
      end
    end
    check(remaining == 0, $sformatf("%0d solves still busy half a frame after the cutoff",
                                    remaining));
  endtask

  function longint latest(longint elapsed[NUM_PORTS]);
    latest = 0;
    foreach (elapsed[p]) if (elapsed[p] > latest) latest = elapsed[p];
  endfunction

  // The four requests follow each other within a few cycles, so the walks
  // run in port order, one slot each. Every shadow bank already holds the
  // active tables, which the copy of the last commit wrote into it.
  task request_commits();
    bit error;
    env.wait_position(0, REQUEST_POSITION);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      env.regs.write(env.regs.port_base(p) + env.regs.COMMIT, 32'h1, error);
      check(!error, $sformatf("port %0d: commit request refused", p));
      env.regs.post_commit(p, env.apb.last_edge);
    end
  endtask

  task wait_commits();
    commit_result_t result;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      result = '{default: 0};
      env.regs.wait_commit(p, result);
      check(result.done && result.passed, $sformatf(
            "port %0d: commit done %0d passed %0d code %0d entry %0d", p, result.done,
            result.passed, result.code, result.entry));
      if (result.passed) env.regs.commit_passed(p);
    end
    commits_done = 1;
  endtask

  virtual task body();
    commit_result_t result;
    longint         elapsed   [NUM_PORTS];
    longint         fallbacks;
    longint         swap_tick;
    int unsigned    counts    [NUM_PORTS];

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      standard_population(p, ONUS_PER_PORT, ALLOCS_PER_PORT / ONUS_PER_PORT, 60);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(0, 1);

    // Plain frames
    repeat (2) begin
      measure_frame(elapsed);
      if (latest(elapsed) > worst_plain) worst_plain = latest(elapsed);
    end

    // The swap frame
    request_commits();
    fork
      wait_commits();
    join_none
    while (env.model.port[NUM_PORTS-1].copying == 0) env.wait_cycles(1);
    swap_tick = env.framers[0].frame_of(env.sys.edges_total);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      counts[p] = env.model.superframe(p);
      check(env.model.port[p].copying && env.model.port[p].pending == null, $sformatf(
            "port %0d: bank not swapped at the frame start of tick %0d", p, swap_tick));
      swap_cycles[p] = env.model.copy_end(p) - env.sys.edge_now();
      check(env.model.copy_end(p) > env.sys.edge_now() + cutoff - 2, $sformatf(
            "port %0d: SLA copy ends %0d cycles after the frame start, before the cutoff", p,
            swap_cycles[p]));
    end
    measure_frame(elapsed);
    worst_swap = latest(elapsed);
    foreach (elapsed[p]) begin
      $display("swap frame: port %0d list complete %0d cycles after the cutoff", p, elapsed[p]);
    end
    wait (commits_done);

    // A plain frame after the copies
    measure_frame(elapsed);
    if (latest(elapsed) > worst_plain) worst_plain = latest(elapsed);
    env.wait_frames(0, 1);

    fallbacks = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, 5);
      fallbacks += env.scoreboard.fallbacks_seen[p];
    end
    check(fallbacks == 0, $sformatf("%0d fallback lists", fallbacks));
    check(worst_swap > 0 && worst_swap <= TARGET_CYCLES, $sformatf(
          "the last list of the swap frame took %0d cycles from the cutoff", worst_swap));
    $display("latest list: %0d cycles after the cutoff in plain frames, %0d in the swap frame",
             worst_plain, worst_swap);
    report_figure({"cycles from report cutoff to the last complete list, 2048 allocations ",
                   "active, cutoff inside the SLA copy of every port"}, worst_swap, "cycles",
                  "<= 16000", worst_swap <= TARGET_CYCLES && fallbacks == 0, "test");
  endtask

endclass
