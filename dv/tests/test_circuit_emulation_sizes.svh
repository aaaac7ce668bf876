// =============================================================================
// test_circuit_emulation_sizes.svh : fixed window sizes of E1 circuits
// =============================================================================

// Window w carries E1 circuits with a period of 2^w frames. Its payload is
// n * (8 * P + ceil(H / 4)) words. A window one word short of that fails the
// window size check, and the exact size passes and is granted as sized.
class test_circuit_emulation_sizes extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 100;
  localparam int unsigned FIRST_ALLOC = 400;
  localparam int unsigned PERIODS = 8;
  localparam int unsigned SHORT_WINDOW = 3;

  int unsigned frames = 10;
  int unsigned ce_words[PERIODS];
  int unsigned window_grants;

  function new();
    super.new("test_circuit_emulation_sizes");
    watchdog_cycles = (frames + 14) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (list.port != 0 || list.fallback) return;
    foreach (list.grants[i]) begin
      int unsigned w;
      if (list.grants[i].kind != GRANT_WINDOW || list.grants[i].alloc < FIRST_ALLOC ||
          list.grants[i].alloc >= FIRST_ALLOC + PERIODS)
        continue;
      w = list.grants[i].alloc - FIRST_ALLOC;
      window_grants++;
      check(list.grants[i].size == ce_words[w], $sformatf(
            "window %0d (period %0d) granted %0d words, circuits need %0d",
            w,
            1 << w,
            list.grants[i].size,
            ce_words[w]
            ));
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    int unsigned    overhead;
    int unsigned    start;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, 32, 2, 400);
    setup.set_onu(WINDOW_ONU, 1, 60);
    overhead = profile_overhead(setup.shadow.profile[1]);
    start = 1500;
    for (int unsigned w = 0; w < PERIODS; w++) begin
      int unsigned per_circuit;
      int unsigned circuits;
      int unsigned encapsulation;
      encapsulation = $urandom_range(255);
      per_circuit = 8 * (1 << w) + (encapsulation + 3) / 4;
      circuits = 2000 / per_circuit;
      if (circuits > 8) circuits = 8;
      if (circuits == 0) circuits = 1;
      circuits = $urandom_range(circuits, 1);
      ce_words[w] = circuits * per_circuit;
      setup.set_alloc(FIRST_ALLOC + w, WINDOW_ONU, 1, TIER_NONE);
      setup.shadow.sla[FIRST_ALLOC+w].ce_circuits = 8'(circuits);
      setup.shadow.sla[FIRST_ALLOC+w].ce_overhead = 8'(encapsulation);
      setup.shadow.sla[FIRST_ALLOC+w].ce_words = 16'(ce_words[w]);
      setup.set_window(w, WINDOW_FIXED, FIRST_ALLOC + w, start, ce_words[w] + overhead, w, 0);
      start += ce_words[w] + overhead + 2500;
    end

    // One word short of the circuits' payload
    setup.shadow.window[SHORT_WINDOW].size -= 1;
    env.regs.write_tables(0);
    env.commit(0, 0, result);
    check(result.done && !result.passed && result.code == 18 && result.entry == SHORT_WINDOW,
          $sformatf(
          "short window: commit passed %0d, code %0d entry %0d, check 18 entry %0d expected",
          result.passed,
          result.code,
          result.entry,
          SHORT_WINDOW
          ));

    setup.shadow.window[SHORT_WINDOW].size += 1;
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(window_grants >= frames, $sformatf("%0d circuit windows granted", window_grants));
  endtask

endclass
