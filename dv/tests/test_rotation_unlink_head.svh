// =============================================================================
// test_rotation_unlink_head.svh : ring churn at the head and the tail
// =============================================================================

// In every frame a random half of the ONUs drains and the other half gets
// new traffic. Walks unlink ONUs at the head of the ring while reports link
// others at its tail, and every solve must still finish by its deadline.
class test_rotation_unlink_head extends gdb_test_base;

  localparam int unsigned ONUS = 12;
  localparam int unsigned ALLOCS_PER_ONU = 2;

  int unsigned frames = 12;

  function new();
    super.new("test_rotation_unlink_head");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t    result;
    gdb_onu_population population;
    int unsigned       busy_lists;

    population = env.populations[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, ONUS, ALLOCS_PER_ONU, 400);
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);

    // Traffic changes just after the frame start, before the reports
    repeat (frames) begin
      env.wait_position(0, 100);
      for (int unsigned o = 0; o < ONUS; o++) begin
        bit on;
        on = $urandom_range(1);
        for (int unsigned k = 0; k < ALLOCS_PER_ONU; k++) begin
          int unsigned alloc;
          alloc = o * ALLOCS_PER_ONU + k;
          population.set_load(alloc, on ? 400 : 0);
          if (!on) population.backlog[alloc] = 0;
        end
      end
      env.wait_frames(0, 1);
    end
    env.wait_frames(0, 1);

    check_lists(0, frames);
    check(
        env.scoreboard.fallbacks_seen[0] == 0, $sformatf(
        "%0d fallback lists, every walk must end by the deadline", env.scoreboard.fallbacks_seen[0]
        ));
  endtask

endclass
