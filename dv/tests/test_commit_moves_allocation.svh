// =============================================================================
// test_commit_moves_allocation.svh : linked allocation moved to another ONU
// =============================================================================

// The moved allocation is linked under its old ONU when the new bank becomes
// active. The first walk with the new bank finds it under the wrong ONU, so
// that list has no grant for it. The next report links it again under the
// new ONU, and later lists grant it there.
class test_commit_moves_allocation extends gdb_test_base;

  localparam int unsigned MOVED = 3;
  localparam int unsigned OLD_ONU = 1;
  localparam int unsigned NEW_ONU = 6;

  int unsigned lists_old_bank;
  int unsigned grants_old_bank;
  int unsigned lists_new_bank;
  int unsigned grants_new_bank;
  bit          first_new_list_granted;

  function new();
    super.new("test_commit_moves_allocation");
    watchdog_cycles = 16 * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    int unsigned bank_onu;
    bit          granted;
    if (list.port != 0 || list.fallback || expected == null) return;
    bank_onu = expected.view.tables.sla[MOVED].onu;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC && list.grants[i].alloc == MOVED) begin
        granted = 1;
        check(list.grants[i].onu == bank_onu, $sformatf(
              "frame %0d: allocation %0d granted under ONU %0d, its bank names ONU %0d",
              expected.frame_count,
              MOVED,
              list.grants[i].onu,
              bank_onu
              ));
      end
    end
    if (bank_onu == OLD_ONU) begin
      lists_old_bank++;
      grants_old_bank += granted;
    end else begin
      if (lists_new_bank == 0) first_new_list_granted = granted;
      lists_new_bank++;
      grants_new_bank += granted;
    end
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;

    setup = env.setups[0];
    reset_and_wait();
    bring_up(0, 8, 2, 300);
    env.report_each_frame[0] = 1;
    arm_lists(0);
    env.wait_frames(0, 2);

    // Same SLA under another ONU of the port
    setup.shadow.sla[MOVED].onu = ONU_W'(NEW_ONU);
    env.regs.write_sla(0, MOVED);
    env.commit(0, 1, result);
    check(result.passed, $sformatf(
          "commit of the move not passed, code %0d entry %0d", result.code, result.entry));
    env.wait_frames(0, 5);

    check_lists(0, 6);
    check(lists_old_bank >= 2 && grants_old_bank != 0, $sformatf(
          "before the move: %0d lists, %0d with a grant of allocation %0d",
          lists_old_bank,
          grants_old_bank,
          MOVED
          ));
    check(lists_new_bank >= 3, $sformatf("%0d lists solved with the new bank", lists_new_bank));
    check(!first_new_list_granted, $sformatf(
          "first list of the new bank grants allocation %0d, still linked under ONU %0d",
          MOVED,
          OLD_ONU
          ));
    check(grants_new_bank != 0, $sformatf(
          "allocation %0d never granted under ONU %0d after the move", MOVED, NEW_ONU));
  endtask

endclass
