// =============================================================================
// test_ecc_sla_size_column.svh : bad size words never outlast one commit
// =============================================================================

// Port 0 carries six ONUs of three allocations each, all served by the
// solve alone. Double errors go into the size word of one allocation in the
// active bank and of another in the shadow bank. The credit engine ignores
// the size column, so both keep their grants and nothing is counted, and a
// commit of an unrelated change leaves every size word clean. A second
// commit gets a bad size word in its shadow bank after the walk, so the
// background copy reads it as uncorrectable and writes it raw into the new
// shadow bank. The allocation still keeps its grants, and a third commit
// clears both banks. Every list is compared with the model.
class test_ecc_sla_size_column extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned SIZE_COLUMN = 5;
  localparam int unsigned ACTIVE_ALLOC = 0;
  localparam int unsigned SHADOW_ALLOC = 3;
  localparam int unsigned CHANGED_ALLOC = 16;

  // Grants of each allocation in the lists observed while counting is on
  bit          counting;
  int unsigned granted      [ALLOCS_PER_PORT];

  function new();
    super.new("test_ecc_sla_size_column");
    watchdog_cycles = 44 * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (!counting || list.port != PORT) return;
    foreach (list.grants[i]) begin
      if (list.grants[i].kind == GRANT_DYNAMIC) granted[list.grants[i].alloc]++;
    end
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;
    int unsigned    active;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    bring_up(PORT, 6, 3, 300);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 1);

    // One bad size word in each bank
    set_interval(FAST_INTERVAL, "size column: slots");
    active = env.model.ecc.bank[PORT];
    inject(gdb_ref_ecc::sla_instance(PORT, active, SIZE_COLUMN), ACTIVE_ALLOC, 0, 1, 18,
           "size column: double error in the active bank");
    inject(gdb_ref_ecc::sla_instance(PORT, !active, SIZE_COLUMN), SHADOW_ALLOC, 0, 4, 21,
           "size column: double error in the shadow bank");
    set_interval(0, "size column: slots stopped");
    count_grants(3, "size column: both banks bad");
    check_error_registers("size column: both banks bad");

    // An unrelated change, committed
    change_other_allocation(1);
    env.commit(PORT, 1, result);
    check(result.passed, "size column: first commit did not pass");
    check(ecc().latent_errors() == 0, $sformatf(
          "size column: %0d stored errors left in the model after the first commit",
          ecc().latent_errors()));
    check_error_registers("size column: after the first commit");

    // A bad size word read by the background copy
    change_other_allocation(2);
    commit_with_shadow_error(PORT, SIZE_COLUMN, ACTIVE_ALLOC, "size column: second commit",
                             result);
    check(result.passed, "size column: second commit did not pass");
    check(ecc().lane_state(gdb_ref_ecc::sla_instance(PORT, env.model.ecc.bank[PORT], SIZE_COLUMN),
                           ACTIVE_ALLOC, 0) == gdb_ref_ecc::LANE_UNCORRECTABLE &&
              ecc().lane_state(gdb_ref_ecc::sla_instance(PORT, !env.model.ecc.bank[PORT],
                                                         SIZE_COLUMN), ACTIVE_ALLOC, 0) ==
              gdb_ref_ecc::LANE_UNCORRECTABLE,
          "size column: the model does not hold the copied word bad in both banks");
    count_grants(2, "size column: after the second commit");
    check_error_registers("size column: after the second commit");
    check_irq_output("size column");

    change_other_allocation(3);
    env.commit(PORT, 1, result);
    check(result.passed, "size column: third commit did not pass");
    check(ecc().latent_errors() == 0, $sformatf(
          "size column: %0d stored errors left in the model after the third commit",
          ecc().latent_errors()));
    check_error_registers("size column: after the third commit");
    clear_errors("size column");

    env.wait_frames(PORT, 2);
    check_lists(PORT, 10);
  endtask

  // Frames in which the allocations with the bad size words must be granted
  task count_grants(int unsigned frames, string label);
    foreach (granted[a]) granted[a] = 0;
    counting = 1;
    env.wait_frames(PORT, frames);
    counting = 0;
    check(granted[ACTIVE_ALLOC] != 0 && granted[SHADOW_ALLOC] != 0, $sformatf(
          "%s: allocations %0d and %0d got %0d and %0d grants in %0d frames",
          label,
          ACTIVE_ALLOC,
          SHADOW_ALLOC,
          granted[ACTIVE_ALLOC],
          granted[SHADOW_ALLOC],
          frames
          ));
  endtask

  // A new weight for an allocation of another ONU, written to the shadow bank
  task change_other_allocation(int unsigned step);
    env.setups[PORT].shadow.sla[CHANGED_ALLOC].weight = WEIGHT_W'(16 * step + 1);
    env.regs.write_sla(PORT, CHANGED_ALLOC);
  endtask

endclass
