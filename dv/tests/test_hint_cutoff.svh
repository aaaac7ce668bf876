// =============================================================================
// test_hint_cutoff.svh : hints on both sides of the cutoff
// =============================================================================

class test_hint_cutoff extends gdb_test_base;

  localparam int unsigned WINDOW_ONU = 30;

  int unsigned frames = 8;

  function new();
    super.new("test_hint_cutoff");
  endfunction

  virtual function void build();
    watchdog_cycles = (frames + 8) * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    int unsigned    windows;
    gdb_grant_list  lists   [$];

    reset_and_wait();
    for (int unsigned p = 0; p < 2; p++) begin
      standard_settings(p);
      standard_population(p, 12, 2, 400);
      env.setups[p].set_onu(WINDOW_ONU, 3, 120);
      spread_windows(p, 1, 7, WINDOW_ONU, 60, 80);
      env.configure_port(p, result);
      env.seed_reports(p);
    end

    // Three hints per window and frame, the last two within three cycles of
    // the cutoff on either side
    env.hints.hints_on = 1;
    env.hints.hint_pct = 80;
    env.hints.before_cycles_max = 3;
    env.hints.after_cycles_max = 3;
    env.wait_frames(1, 2);
    env.scoreboard.expect_lists[0] = 1;
    env.scoreboard.expect_lists[1] = 1;
    env.wait_frames(1, frames);

    windows = 0;
    for (int unsigned p = 0; p < 2; p++) begin
      check_lists(p, frames - 1);
      lists = env.scoreboard.history[p];
      foreach (lists[l]) begin
        foreach (lists[l].grants[i]) begin
          if (lists[l].grants[i].kind == GRANT_WINDOW) windows++;
        end
      end
    end
    check(env.scoreboard.hints_taken >= 3 * frames, $sformatf(
          "%0d hints taken", env.scoreboard.hints_taken));
    check(windows != 0, "no latency-critical window was granted");
  endtask

endclass
