// =============================================================================
// test_target_latency_swap_frame.svh : list latency in a frame of four bank swaps
// =============================================================================

// All 2,048 allocations are active and reporting, and the four ports share
// one frame phase and the earliest cutoff that the commit checks allow. A
// commit of every port is requested so that the four walk slots end between
// 4,000 and 12,000 cycles before one frame start F, so all four banks swap
// at F and the four SLA copies run one after another from F. Each port's
// FIFO and poll sweep wait until its own copy ends, at most 2,057 cycles
// after F, which must come before the cutoff, so the walks of the swap frame
// find only the words of their FIFOs still to apply.
//
// The cycles from the cutoff until each port's solve busy falls, which is
// the cycle after the placer reports its list complete, are measured in the
// swap frame and in plain frames. The latest list of the swap frame must be
// complete within the 6,000 cycles that the cutoff rule leaves before the
// earliest deadline, and so within the requirements' 16,000 cycles. Every
// list is compared with the model.
class test_target_latency_swap_frame extends gdb_test_base;

  localparam int unsigned TARGET_CYCLES = 16000;
  localparam int unsigned SOLVE_BUDGET = 6000;
  localparam int unsigned SWAP_CUTOFF = 4000;

  // Request position in the frame two before F, so the first walk starts
  // 44,000 cycles before F and the fourth slot ends 4,000 cycles before it
  localparam int unsigned REQUEST_POSITION = 2 * FRAME_WORDS - 44000;

  longint worst_plain;
  longint worst_swap;
  bit     commits_done;
  longint done_cycles [NUM_PORTS];

  function new();
    super.new("test_target_latency_swap_frame");
    cutoff   = SWAP_CUTOFF;
    deadline = SWAP_CUTOFF + TARGET_CYCLES;
  endfunction

  virtual function void build();
    watchdog_cycles = 26 * FRAME_WORDS;
    foreach (env.framers[p]) env.framers[p].phase = 64;
  endfunction

  // Polls solve busy of every port from the cutoff until each has fallen
  task measure_frame(output longint elapsed[NUM_PORTS], output longint cutoff_cycle);
    longint      cutoff_tick;
    bit          pending     [NUM_PORTS];
    int unsigned remaining;

    env.wait_position(0, cutoff);
    cutoff_tick  = env.sys.edges_total;
    cutoff_cycle = env.sys.edge_now();
    remaining    = NUM_PORTS;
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

  // The status is polled every 32 cycles, so a done is seen at most a poll
  // and one read after the copy ends
  task wait_commits();
    commit_result_t result;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      result = '{default: 0};
      env.regs.wait_commit(p, result);
      check(result.done && result.passed, $sformatf(
            "port %0d: commit done %0d passed %0d code %0d entry %0d", p, result.done,
            result.passed, result.code, result.entry));
      if (result.passed) env.regs.commit_passed(p);
      done_cycles[p] = result.done ? result.done_cycle : -1;
    end
    commits_done = 1;
  endtask

  virtual task body();
    commit_result_t result;
    longint         elapsed     [NUM_PORTS];
    longint         fallbacks;
    longint         swap_tick;
    longint         swap_cycle;
    longint         cutoff_cycle;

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
      measure_frame(elapsed, cutoff_cycle);
      if (latest(elapsed) > worst_plain) worst_plain = latest(elapsed);
    end

    // The swap frame
    request_commits();
    fork
      wait_commits();
    join_none
    while (env.model.port[NUM_PORTS-1].copying == 0) env.wait_cycles(1);
    swap_tick  = env.framers[0].frame_of(env.sys.edges_total);
    swap_cycle = env.sys.edge_now();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check(env.model.port[p].copying && env.model.port[p].pending == null, $sformatf(
            "port %0d: bank not swapped at the frame start of tick %0d", p, swap_tick));
    end
    measure_frame(elapsed, cutoff_cycle);
    worst_swap = latest(elapsed);
    foreach (elapsed[p]) begin
      $display("swap frame: port %0d list complete %0d cycles after the cutoff", p, elapsed[p]);
    end
    wait (commits_done);

    // Every copy has ended before the cutoff of the swap frame
    foreach (done_cycles[p]) begin
      $display("swap frame: port %0d commit seen done %0d cycles after the swap", p,
               done_cycles[p] - swap_cycle);
      check(done_cycles[p] > swap_cycle && done_cycles[p] < cutoff_cycle, $sformatf(
            "port %0d: commit seen done %0d cycles after the swap, the cutoff is %0d after it", p,
            done_cycles[p] - swap_cycle, cutoff_cycle - swap_cycle));
    end

    // A plain frame after the copies
    measure_frame(elapsed, cutoff_cycle);
    if (latest(elapsed) > worst_plain) worst_plain = latest(elapsed);
    env.wait_frames(0, 1);

    fallbacks = 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, 5);
      fallbacks += env.scoreboard.fallbacks_seen[p];
    end
    check(fallbacks == 0, $sformatf("%0d fallback lists", fallbacks));
    check(worst_swap > 0 && worst_swap <= SOLVE_BUDGET, $sformatf(
          "the last list of the swap frame took %0d cycles from the cutoff, the budget is %0d",
          worst_swap, SOLVE_BUDGET));
    $display("latest list: %0d cycles after the cutoff in plain frames, %0d in the swap frame",
             worst_plain, worst_swap);
    report_figure({"cycles from report cutoff to the last complete list, 2048 allocations ",
                   "active, all four banks swapped at the frame start, cutoff at 4000"},
                  worst_swap, "cycles", "<= 16000",
                  worst_swap > 0 && worst_swap <= TARGET_CYCLES && fallbacks == 0, "test");
  endtask

endclass
