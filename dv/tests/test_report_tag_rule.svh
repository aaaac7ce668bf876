// =============================================================================
// test_report_tag_rule.svh : reports at every tag distance from the in-flight grant
// =============================================================================

class test_report_tag_rule extends gdb_test_base;

  int unsigned frames = 4;

  function new();
    super.new("test_report_tag_rule");
    watchdog_cycles = 14 * FRAME_WORDS;
  endfunction

  // Distance d is taken from the tag of the last published list, the tag of
  // the in-flight grants, once before and once after the cutoff of a frame
  virtual task body();
    reset_and_wait();
    bring_up(0, 16, 2, 300);
    arm_lists(0);
    env.wait_frames(0, 1);

    repeat (frames) begin
      foreach (cutoff_sides[side]) begin
        longint             at_tick;
        logic   [TAG_W-1:0] inflight;
        env.wait_position(0, cutoff_sides[side]);
        at_tick  = env.sys.edges_total + 1;
        inflight = TAG_W'(env.scoreboard.last_tag[0]);
        for (int unsigned d = 0; d < 16; d++) begin
          int unsigned alloc;
          alloc = $urandom_range(env.setups[0].allocs_used - 1);
          env.framers[0].queue_report(alloc, env.populations[0].occupancy(alloc),
                                      inflight - TAG_W'(d), at_tick + d);
        end
      end
      env.wait_frames(0, 1);
    end

    env.wait_frames(0, 1);
    check_lists(0, frames);
  endtask

  int unsigned cutoff_sides[2] = '{cutoff - 400, cutoff + 40};

endclass
