// =============================================================================
// test_poll_drained_allocation.svh : drained allocations are polled each period
// =============================================================================

// Traffic stops after a few frames. From then on only polls link the
// allocations, so every enabled one, reporting or not, must be granted
// again within every poll period of 2^poll_log2 lists.
class test_poll_drained_allocation extends gdb_test_base;

  localparam int unsigned ONUS = 8;
  localparam int unsigned ALLOCS = 16;
  localparam int unsigned POLL_LOG2 = 2;

  int unsigned frames                = 14;
  bit          measuring;
  int unsigned list_index;
  int          last_granted[ALLOCS];
  int unsigned longest_gap [ALLOCS];

  function new();
    super.new("test_poll_drained_allocation");
    watchdog_cycles = (frames + 14) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    bit granted[ALLOCS];
    if (list.port != 0 || !measuring) return;
    list_index++;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].alloc < ALLOCS) begin
        granted[list.grants[i].alloc] = 1;
      end
    end
    foreach (granted[a]) begin
      if (granted[a]) last_granted[a] = list_index;
      if (list_index - last_granted[a] > longest_gap[a])
        longest_gap[a] = list_index - last_granted[a];
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    setup.shadow.cfg.poll_log2 = POLL_LOG2;
    standard_population(0, ONUS, ALLOCS / ONUS, 300);
    for (int unsigned a = 1; a < ALLOCS; a += 2) setup.shadow.sla[a].reporting = 0;
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, 3);

    // Drain and let the last demand leave the lists
    for (int unsigned a = 0; a < ALLOCS; a++) env.populations[0].set_load(a, 0);
    env.populations[0].drain_all();
    env.wait_frames(0, 3);
    measuring = 1;
    env.wait_frames(0, frames);

    check_lists(0, frames + 5);
    foreach (longest_gap[a]) begin
      check(longest_gap[a] < (1 << POLL_LOG2) && last_granted[a] != 0, $sformatf(
            "allocation %0d (reporting %0d): longest gap %0d lists, poll period %0d",
            a,
            setup.active.sla[a].reporting,
            longest_gap[a],
            1 << POLL_LOG2
            ));
    end
  endtask

endclass
