// =============================================================================
// test_fill_charge_without_grant.svh : leftover fill reaches ONUs with no grant
// =============================================================================

// Twenty heavy ONUs of eight allocations at weight 255 hold more weight than
// the frame has words, so the level gives less than a word per unit of
// weight and the twenty light ONUs of weight 1 get no share. Their charges
// come back into the leftover. The heavy peak buckets leave a few words of
// room each, and the two kinds alternate in the walk, so the fill reaches a
// light ONU in every solve and must first take its overhead.
class test_fill_charge_without_grant extends gdb_test_base;

  localparam int unsigned PAIRS = 20;
  localparam int unsigned HEAVY_ALLOCS = 8;
  localparam int unsigned LIGHT_PEAK = 20;
  localparam int unsigned HEAVY_PEAK = 240;

  int unsigned frames = 10;
  int unsigned light_grants;
  int unsigned light_grant_lists;
  int unsigned lists_compared;

  function new();
    super.new("test_fill_charge_without_grant");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    int unsigned found;
    if (list.port != 0 || list.fallback || expected == null) return;
    lists_compared++;
    found = 0;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind != GRANT_DYNAMIC || list.grants[i].onu % 2 != 0) continue;
      found++;
      check(list.grants[i].first_of_burst && list.grants[i].last_of_burst &&
            list.grants[i].size <= LIGHT_PEAK, $sformatf(
            "frame %0d: light ONU grant %s", expected.frame_count, grant_text(list.grants[i])));
    end
    light_grants += found;
    if (found != 0) light_grant_lists++;
  endfunction

  virtual task body();
    commit_result_t    result;
    gdb_port_setup     setup;
    gdb_onu_population population;
    longint            charged_before;

    setup = env.setups[0];
    population = env.populations[0];
    reset_and_wait();
    standard_settings(0);

    // Light ONU 2k owns allocation 9k and heavy ONU 2k + 1 the next eight,
    // so the first reports link the ONUs in alternating order
    for (int unsigned k = 0; k < PAIRS; k++) begin
      int unsigned light;
      int unsigned heavy;
      light = 2 * k;
      heavy = 2 * k + 1;
      setup.set_onu(light, k % PROFILES_PER_PORT, $urandom_range(eqd_max));
      setup.set_onu(heavy, (k + 1) % PROFILES_PER_PORT, $urandom_range(eqd_max));
      setup.set_alloc(9 * k, light, 1, TIER_BEST_EFFORT, 1, 0, 0, LIGHT_PEAK, LIGHT_PEAK);
      population.backlog[9*k] = 1_000_000;
      population.set_load(9 * k, 30);
      for (int unsigned j = 1; j <= HEAVY_ALLOCS; j++) begin
        setup.set_alloc(9 * k + j, heavy, 1, TIER_BEST_EFFORT, 255, 0, 0, HEAVY_PEAK, HEAVY_PEAK);
        population.backlog[9*k+j] = 1_000_000;
        population.set_load(9 * k + j, 300);
      end
    end
    env.configure_port(0, result);
    env.seed_reports(0);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    charged_before = env.model.port[0].fill_charged_onus;
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(env.model.port[0].fill_charged_onus - charged_before >= lists_compared, $sformatf(
          "the model's fill charged %0d ONUs without a grant of their own over %0d lists",
          env.model.port[0].fill_charged_onus - charged_before,
          lists_compared
          ));
    check(light_grant_lists == lists_compared && light_grants != 0, $sformatf(
          "%0d of %0d lists granted a light ONU, %0d grants in all",
          light_grant_lists,
          lists_compared,
          light_grants
          ));
    $display("fill charged %0d ONUs without a grant of their own over %0d lists",
             env.model.port[0].fill_charged_onus - charged_before, lists_compared);
  endtask

endclass
