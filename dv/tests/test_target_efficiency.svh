// =============================================================================
// test_target_efficiency.svh : granted payload under overload, 64 ONUs per port
// =============================================================================

class test_target_efficiency extends gdb_test_base;

  localparam int unsigned ONUS = 64;
  localparam int unsigned WINDOW_ONU = 100;
  localparam real TARGET = 0.95;

  int unsigned frames          = 6;
  bit          measuring;
  real         worst           = 1.0;
  real         total;
  int unsigned lists_measured;

  function new();
    super.new("test_target_efficiency");
  endfunction

  virtual function void build();
    void'($value$plusargs("FRAMES=%d", frames));
    watchdog_cycles = (frames + 12) * FRAME_WORDS;
  endfunction

  // Payload over the words left after burst overhead, the latency-critical
  // windows and the open quiet windows. Report words are part of a grant's
  // size, so they count as payload, and management words as overhead.
  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    gdb_port_setup setup;
    longint        payload;
    longint        overhead;
    longint        reserved;
    real           ratio;

    if (!measuring || list.fallback) return;
    setup = env.setups[list.port];
    payload = 0;
    overhead = 0;
    reserved = 0;
    foreach (setup.active.window[w]) begin
      if (setup.active.window[w].enable && setup.active.window[w].kind == WINDOW_LC)
        reserved += setup.active.window[w].size;
    end
    foreach (list.grants[i]) begin
      grant_t grant;
      grant = list.grants[i];
      case (grant.kind)
        GRANT_DYNAMIC: begin
          payload += grant.size;
          if (grant.first_of_burst)
            overhead += profile_overhead(setup.active.profile[grant.profile]);
          if (grant.mgmt) overhead += setup.active.cfg.mgmt_words;
        end
        GRANT_SERIAL: reserved += setup.active.cfg.serial_size;
        GRANT_RANGING: reserved += setup.active.cfg.ranging_size;
        default: ;
      endcase
    end
    ratio = real'(payload) / real'(FRAME_WORDS - reserved - overhead);
    total += ratio;
    lists_measured++;
    if (ratio < worst) worst = ratio;
    if (ratio < TARGET) begin
      fail($sformatf(
           "port %0d list at cycle %0d: payload %0d of %0d free words (%0.4f)",
           list.port,
           list.first_cycle,
           payload,
           FRAME_WORDS - reserved - overhead,
           ratio
           ));
    end
  endfunction

  virtual task body();
    commit_result_t result;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      standard_settings(p);
      env.setups[p].shadow.cfg.discovery_period = 4;
      standard_population(p, ONUS, 2, 4000);
      env.setups[p].set_onu(WINDOW_ONU, 1, 64);
      spread_windows(p, 0, 4, WINDOW_ONU, 300, 64);
      env.configure_port(p, result);
      env.report_each_frame[p] = 1;
    end
    env.hints.hints_on = 1;
    env.wait_frames(0, 2);
    foreach (env.scoreboard.expect_lists[p]) env.scoreboard.expect_lists[p] = 1;
    env.wait_frames(0, 3);

    measuring = 1;
    env.wait_frames(0, frames);
    measuring = 0;

    for (int unsigned p = 0; p < NUM_PORTS; p++) check_lists(p, frames + 3);
    check(lists_measured >= NUM_PORTS * (frames - 1), $sformatf("%0d lists measured", lists_measured
          ));
    report_figure("granted payload over free words, worst list, 64 ONUs per port overloaded",
                  100.0 * worst, "%", ">= 95", worst >= TARGET, "test");
    if (lists_measured != 0) begin
      report_figure("granted payload over free words, mean", 100.0 * total / lists_measured, "%",
                    ">= 95", total / lists_measured >= TARGET, "test");
    end
  endtask

endclass
