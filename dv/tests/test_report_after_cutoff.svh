// =============================================================================
// test_report_after_cutoff.svh : reports on both sides of the cutoff
// =============================================================================

class test_report_after_cutoff extends gdb_test_base;

  int unsigned frames = 6;

  function new();
    super.new("test_report_after_cutoff");
    watchdog_cycles = 16 * FRAME_WORDS;
  endfunction

  virtual task body();
    reset_and_wait();
    bring_up(0, 16, 2, 300);
    arm_lists(0);
    env.wait_frames(0, 1);

    // Sixteen reports land from eight cycles before the cutoff to seven
    // after it, half with the tag of the frame now received and half with
    // the tag before it.
    repeat (frames) begin
      longint             cutoff_tick;
      logic   [TAG_W-1:0] tag;
      env.wait_position(0, cutoff - 300);
      cutoff_tick = env.position_tick(0, cutoff);
      tag = TAG_W'(env.model.superframe(0));
      for (int unsigned k = 0; k < 16; k++) begin
        int unsigned alloc;
        alloc = $urandom_range(env.setups[0].allocs_used - 1);
        env.framers[0].queue_report(alloc, env.populations[0].occupancy(alloc),
                                    k % 2 ? tag - 1 : tag, cutoff_tick - 8 + k);
      end
      env.wait_frames(0, 1);
    end

    env.wait_frames(0, 1);
    check_lists(0, frames);
  endtask

endclass
