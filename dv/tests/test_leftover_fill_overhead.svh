// =============================================================================
// test_leftover_fill_overhead.svh : leftover fill charges an ONU's overhead
// =============================================================================

// Half of the ONUs carry one allocation of weight 255 and the other half one
// of weight 1, with management requests on every fourth ONU. Light ONUs that
// get no share can only be reached by the leftover fill, which must first
// take their overhead and management words from the leftover.
class test_leftover_fill_overhead extends gdb_test_base;

  localparam int unsigned ONUS = 80;

  int unsigned frames = 8;
  int unsigned light_grants;

  function new();
    super.new("test_leftover_fill_overhead");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0 || list.fallback) return;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].onu % 2 == 1) light_grants++;
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, ONUS, 1, 1200);
    for (int unsigned o = 0; o < ONUS; o++) begin
      setup.set_alloc(o, o, 1, TIER_BEST_EFFORT, o % 2 == 0 ? 255 : 1, 0, 0, 2000, 30000);
      setup.live[o].mgmt_req = o % 4 == 1;
    end
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(light_grants != 0, "no ONU of weight 1 was granted");
  endtask

endclass
