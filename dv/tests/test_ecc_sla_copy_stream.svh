// =============================================================================
// test_ecc_sla_copy_stream.svh : a bad SLA word 0 is copied as disabled
// =============================================================================

// Port 0 carries six ONUs of three allocations each, and ONU 2 dozes with a
// wake window every fourth frame. A commit of unchanged tables passes its
// walk, and before its swap word 0 of the first allocation of ONU 2 goes
// bad in the shadow bank. The background copy reads the word as
// uncorrectable and sends the allocation's copy word with enable, onu and
// reporting at 0, so reports far above the wake threshold wake no ONU, and
// the credit engine gives the allocation no grant. The next commit is
// rejected with code 23 until the host writes the entry again. Every list
// is compared with the model, and the invariant checkers see no grant to
// the dozing ONU outside its wake windows.
class test_ecc_sla_copy_stream extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned DOZING_ONU = 2;
  localparam int unsigned ALLOC = 6;
  localparam int unsigned BACKLOG = 20000;

  function new();
    super.new("test_ecc_sla_copy_stream");
    watchdog_cycles = 36 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;
    longint         wakes;
    int unsigned    code;
    int unsigned    entry;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    standard_settings(PORT);
    standard_population(PORT, 6, 3, 100);
    env.setups[PORT].set_onu(DOZING_ONU, 1, 40, 1, POWER_DOZE, 2, 1);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);
    env.wait_frames(PORT, 1);
    set_interval(0, "copy stream: slots stopped");

    commit_with_shadow_error(PORT, 0, ALLOC, "copy stream", result);
    check(result.passed, "copy stream: commit of the unchanged tables did not pass");
    check(ecc().lane_state(gdb_ref_ecc::sla_instance(PORT, env.model.ecc.bank[PORT], 0), ALLOC, 0)
          == gdb_ref_ecc::LANE_UNCORRECTABLE, "copy stream: the active word is not bad");

    // Reports well above the wake threshold, early in each frame
    wakes = env.model.report_wakes;
    repeat (4) begin
      env.wait_position(PORT, 1000);
      env.framers[PORT].queue_report(ALLOC, BACKLOG, TAG_W'(env.model.superframe(PORT)),
                                     env.sys.edges_total + 1);
    end
    env.wait_frames(PORT, 1);
    check(env.model.report_wakes == wakes, $sformatf(
          "copy stream: the model woke %0d ONUs on reports of allocation %0d",
          env.model.report_wakes - wakes,
          ALLOC
          ));
    check_dozing_onu("copy stream: after the reports");
    check(!env.model.port[PORT].live[DOZING_ONU].awake, "copy stream: the model woke the dozing ONU");
    check_error_registers("copy stream: after the reports");
    check_irq_output("copy stream");

    // The new shadow bank holds the raw word, so the next commit is rejected
    env.align_commit(PORT);
    code = ecc().walk_check(PORT, env.sys.edge_now(), entry);
    check(code == 23 && entry == ALLOC, $sformatf(
          "copy stream: the model's walk gives code %0d entry %0d", code, entry));
    env.regs.commit(PORT, code == 0, result);
    check(result.done && !result.passed && result.code == code && result.entry == entry,
          $sformatf(
          "copy stream: commit over the bad shadow word gives done %0d passed %0d code %0d entry %0d, model rejects with %0d at %0d",
          result.done,
          result.passed,
          result.code,
          result.entry,
          code,
          entry
          ));

    // Written again by the host, the entry passes and the copy clears the rest
    env.regs.write_sla(PORT, ALLOC);
    env.commit(PORT, 1, result);
    check(result.passed, "copy stream: commit after the host write did not pass");
    check(ecc().latent_errors() == 0, $sformatf(
          "copy stream: %0d stored errors left in the model after the copy", ecc().latent_errors()));
    check_error_registers("copy stream: after the repair");
    clear_errors("copy stream");

    env.wait_frames(PORT, 3);
    check_dozing_onu("copy stream: at the end");
    check_lists(PORT, 10);
  endtask

  // The dozing ONU is awake in neither the block nor the model
  task check_dozing_onu(string label);
    onu_live_t live;
    bit        error;
    env.regs.read_live(PORT, DOZING_ONU, live, error);
    check(!error && live.awake == env.model.port[PORT].live[DOZING_ONU].awake,
          $sformatf(
          "%s: ONU %0d reads awake %0d, model %0d",
          label,
          DOZING_ONU,
          live.awake,
          env.model.port[PORT].live[DOZING_ONU].awake
          ));
  endtask

endclass
