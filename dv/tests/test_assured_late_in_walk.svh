// =============================================================================
// test_assured_late_in_walk.svh : assured rates of allocations late in the walk
// =============================================================================

// The port is overloaded and the allocations with the largest assured rates
// belong to the last ONUs, which report last and so are linked at the end
// of the walk. They must still receive their rate over every eight frames.
class test_assured_late_in_walk extends gdb_test_base;

  localparam int unsigned ONUS = 120;
  localparam int unsigned LATE_ONUS = 10;
  localparam int unsigned LATE_RATE = 200;

  int unsigned frames                   = 12;
  longint      margin           [ONUS];
  int unsigned backlogged_frames[ONUS];

  function new();
    super.new("test_assured_late_in_walk");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0 || list.fallback || expected == null) return;
    for (int unsigned o = ONUS - LATE_ONUS; o < ONUS; o++) begin
      int unsigned alloc;
      longint      words;
      alloc = o * 4;
      if (!expected.view.backlogged[alloc]) continue;
      foreach (list.grants[i]) begin
        if (list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].alloc == alloc) begin
          words += list.grants[i].size;
        end
      end
      margin[o] += words - expected.view.assured_due[alloc];
      backlogged_frames[o]++;
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, ONUS, 4, 2000);
    for (int unsigned o = ONUS - LATE_ONUS; o < ONUS; o++) begin
      setup.set_alloc(o * 4, o, 1, TIER_NON_ASSURED, 1, LATE_RATE, 2 * LATE_RATE, 256, 4096);
    end
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    for (int unsigned o = ONUS - LATE_ONUS; o < ONUS; o++) begin
      check(backlogged_frames[o] >= 8, $sformatf(
            "allocation %0d backlogged in %0d complete frames", o * 4, backlogged_frames[o]));
      check(margin[o] >= 0, $sformatf(
            "allocation %0d got %0d words less than its assured rate over %0d frames",
            o * 4,
            -margin[o],
            backlogged_frames[o]
            ));
    end
  endtask

endclass
