// =============================================================================
// test_list_entries_exhausted.svh : every list entry taken by a work entry
// =============================================================================

// With no window, no discovery, no assured allocation and no poll slot, the
// extra-only limit X is the whole list of 256 entries. 300 backlogged
// non-assured allocations then take all 256 work entries, and the rest are
// left out.
class test_list_entries_exhausted extends gdb_test_base;

  localparam int unsigned ONUS = 100;
  localparam int unsigned ALLOCS_PER_ONU = 3;

  int unsigned frames = 3;
  int unsigned solves_full;
  int unsigned most_entries;

  function new();
    super.new("test_list_entries_exhausted");
    watchdog_cycles = (frames + 8) * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    gdb_ref_build item;
    int unsigned  work_entries;
    int unsigned  left_out;
    if (list.port != 0 || list.fallback || expected == null) return;
    if (list.grants.size() > most_entries) most_entries = list.grants.size();
    check(list.grants.size() <= GRANTS_PER_LIST, $sformatf(
          "list of %0d entries streamed", list.grants.size()));
    item = env.model.build[0];
    if (item == null || !item.has_solve || item.frame_count != expected.frame_count) return;
    foreach (item.solver.entry[i]) begin
      if (item.solver.entry[i].work) work_entries++;
      if (item.solver.entry[i].left_out) left_out++;
    end
    if (work_entries == GRANTS_PER_LIST && item.solver.left_out) solves_full++;
    $display("frame %0d: %0d work entries, %0d left out, %0d entries streamed",
             expected.frame_count, work_entries, left_out, list.grants.size());
  endfunction

  virtual task body();
    commit_result_t result;
    int unsigned    faults;

    reset_and_wait();
    standard_settings(0);
    env.setups[0].shadow.cfg.poll_slots = 0;
    standard_population(0, ONUS, ALLOCS_PER_ONU, 2000);
    for (int unsigned a = 0; a < env.setups[0].allocs_used; a++) begin
      env.setups[0].shadow.sla[a].assured_rate = 0;
      env.setups[0].shadow.sla[a].tier = TIER_NON_ASSURED;
    end
    env.configure_port(0, result);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, frames);

    check_lists(0, frames - 1);
    check(solves_full >= frames, $sformatf(
          "%0d solves took all %0d work entries and left allocations out",
          solves_full,
          GRANTS_PER_LIST
          ));
    env.regs.read_event_count(0, env.regs.EVENT_PLACER_FAULT, faults);
    check(faults == 0, $sformatf("%0d placer faults counted", faults));
    $display("most list entries streamed: %0d of %0d", most_entries, GRANTS_PER_LIST);
  endtask

endclass
