// =============================================================================
// test_rotation_left_out_allocation.svh : walk restarts at the first left out
// =============================================================================

// No allocation has an assured rate, so at overload most entries are
// extra-only and some are left out in every walk. Lists are placed in walk
// order, so the first dynamic grant of a list names where its walk began,
// and that allocation had no grant in the list before.
class test_rotation_left_out_allocation extends gdb_test_base;

  localparam int unsigned ONUS = 120;

  int unsigned frames                           = 8;
  bit          granted_before[ALLOCS_PER_PORT];
  bit          have_previous;
  int unsigned lists_checked;

  function new();
    super.new("test_rotation_left_out_allocation");
    watchdog_cycles = (frames + 10) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    bit first_found;
    if (list.port != 0) return;
    if (list.fallback) begin
      have_previous = 0;
      return;
    end
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC && !first_found) begin
        first_found = 1;
        if (have_previous) begin
          lists_checked++;
          check(!granted_before[list.grants[i].alloc], $sformatf(
                "walk of frame %0d begins at allocation %0d, which was granted in the list before",
                expected == null ? 0 : expected.frame_count,
                list.grants[i].alloc
                ));
        end
      end
    end
    foreach (granted_before[a]) granted_before[a] = 0;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC) granted_before[list.grants[i].alloc] = 1;
    end
    have_previous = 1;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, ONUS, ALLOCS_PER_PORT / ONUS_PER_PORT, 2000);
    for (int unsigned a = 0; a < setup.allocs_used; a++) setup.shadow.sla[a].assured_rate = 0;
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(lists_checked >= frames - 2, $sformatf("%0d walk starts checked", lists_checked));
  endtask

endclass
