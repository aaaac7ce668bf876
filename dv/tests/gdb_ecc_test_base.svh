// =============================================================================
// gdb_ecc_test_base.svh : common steps of the RAM error correction tests
// =============================================================================

virtual class gdb_ecc_test_base extends gdb_test_base;

  // Scrub slots every SCRUB_SLOT_CYCLES while errors are placed and found
  localparam int unsigned FAST_INTERVAL = 4;

  // Slots ahead of a RAM's scrub address at which an error is placed, so
  // that the injection lands before the scrub reaches the word
  int unsigned ahead_slots = 24;

  function new(string test_name);
    super.new(test_name);
  endfunction

  function gdb_ref_ecc ecc();
    return env.model.ecc;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  // VERSION and the reset value of every error correction register. Returns
  // 0 when the block does not have them, so that a test stops at once.
  task check_reset_registers(output bit present);
    logic [31:0] data;
    int unsigned failed_before;

    failed_before = tally.failed;
    env.regs.read_ok(env.regs.VERSION, data);
    check(data == env.regs.VERSION_VALUE, $sformatf(
          "VERSION reads %h, the SECDED build gives %h", data, env.regs.VERSION_VALUE));
    env.regs.ecc_read(env.regs.GLOBAL_IRQ, "reset", data);
    env.regs.ecc_read(env.regs.GLOBAL_IRQ_MASK, "reset", data);
    env.regs.ecc_read(env.regs.SCRUB_INTERVAL, "reset", data);
    env.regs.ecc_read(env.regs.ECC_CLEAR, "reset", data);
    env.regs.ecc_read(env.regs.ECC_FIRST, "reset", data);
    env.regs.ecc_read(env.regs.SCRUB_WRITES, "reset", data);
    env.regs.ecc_read(env.regs.ECC_TARGET, "reset", data);
    env.regs.ecc_read(env.regs.ECC_INJECT, "reset", data);
    for (int unsigned g = 0; g < gdb_ref_ecc::GROUPS; g++) begin
      env.regs.ecc_read(env.regs.ECC_COUNT + APB_ADDR_W'(4 * g), "reset", data);
    end
    present = tally.failed == failed_before;
    if (!present) begin
      fail("the block lacks the SECDED registers of the specification (section 18)");
    end

    // +ECC_FULL runs the other steps all the same, to see how they end
    if (!present && $test$plusargs("ECC_FULL")) present = 1;
    else if (!present) fail("the rest of the test is not run (+ECC_FULL runs it)");
  endtask

  // Counters, first error, scrub writes and interrupts against the model
  task check_error_registers(string label);
    logic [31:0] data;
    for (int unsigned g = 0; g < gdb_ref_ecc::GROUPS; g++) begin
      env.regs.ecc_read(env.regs.ECC_COUNT + APB_ADDR_W'(4 * g), label, data);
    end
    env.regs.ecc_read(env.regs.ECC_FIRST, label, data);
    env.regs.ecc_read(env.regs.SCRUB_WRITES, label, data);
    env.regs.ecc_read(env.regs.GLOBAL_IRQ, label, data);
  endtask

  // o_irq follows the global and port interrupt bits under their masks
  task check_irq_output(string label);
    bit expected;
    repeat (4) @(posedge env.sys.i_clk);
    expected = (ecc().irq_bits() & ecc().irq_mask) != 0;
    check(env.apb_bus.irq === expected, $sformatf(
          "%s: o_irq %b, GLOBAL_IRQ bits 2:1 %b under mask %b",
          label,
          env.apb_bus.irq,
          env.model.ecc.irq[2:1],
          ecc().irq_mask
          ));
  endtask

  task clear_errors(string label);
    env.regs.ecc_write(env.regs.ECC_CLEAR, 32'h1, label);
    env.regs.ecc_write(env.regs.GLOBAL_IRQ, 32'h6, label);
  endtask

  task set_interval(int unsigned cycles, string label);
    env.regs.ecc_write(env.regs.SCRUB_INTERVAL, cycles, label);
  endtask

  // ===========================================================================
  // Injection
  // ===========================================================================

  // Injects and waits for the write to reach the array. The RAM is taken to
  // read in the first slot, so the wait is bounded by two intervals.
  task inject(int unsigned ram, int unsigned word, int unsigned lane, int unsigned first,
              int second, string label);
    bit done;
    longint bound;
    env.regs.ecc_inject(ram, word, lane, first, second, label);
    bound = 2 * ecc().interval() + 64;
    env.regs.ecc_wait_injection(int'(bound), done);
    check(done, $sformatf(
          "%s: injection into RAM %0d word %0d lane %0d still pending after %0d cycles",
          label,
          ram,
          word,
          lane,
          bound
          ));
    wait_model_settled();
  endtask

  // A commit of the port's shadow bank that passes its walk, with a double
  // error placed in one SLA word of the shadow bank after the walk has read
  // it. The walk holds its slot for 10,000 cycles and the swap waits for the
  // next frame start, so the injection lands in the swap wait.
  task commit_with_shadow_error(int unsigned port, int unsigned column, int unsigned alloc,
                                string label, output commit_result_t result);
    bit     finished;
    longint walk_end;

    env.align_commit(port);
    finished = 0;
    fork
      begin
        env.regs.commit(port, 1, result);
        finished = 1;
      end
    join_none
    wait_until(env.sys.edge_now() + 16);
    walk_end = env.model.slot_end;
    wait_until(walk_end + 16);
    check(env.model.port[port].pending != null, {label, ": the bank swapped before the injection"});
    set_interval(FAST_INTERVAL, {label, ": slots"});
    inject(gdb_ref_ecc::sla_instance(port, !env.model.ecc.bank[port], column), alloc, 0, 2,
           column == 5 ? 20 : 35, {label, ": double error in the shadow bank"});
    set_interval(0, {label, ": slots stopped"});
    check(env.model.port[port].pending != null, {label, ": the bank swapped during the injection"});
    wait (finished);
  endtask

  // Until every change the model has scheduled is made, and a few cycles more
  task wait_model_settled();
    for (int unsigned k = 0; k < 64 && ecc().actions.size() != 0; k++) begin
      @(posedge env.sys.i_clk);
    end
    repeat (6) @(posedge env.sys.i_clk);
  endtask

  task wait_until(longint cycle);
    while (env.sys.edge_now() < cycle) @(posedge env.sys.i_clk);
  endtask

  // A word a few slots ahead of the RAM's scrub address, in the RAM's own
  // range, and for a fallback copy in the port's part of the table address
  function int unsigned word_ahead(int unsigned ram, int unsigned slots);
    int unsigned position;
    int unsigned address;
    position = ecc().scrub_position(ram);
    if (ram >= gdb_ref_ecc::FALLBACK_FIRST && ram < gdb_ref_ecc::WINDOW_COPY0) begin
      address = (position + slots) % 256;
      while ((address >> 6) != ram - gdb_ref_ecc::FALLBACK_FIRST) address = (address + 1) % 256;
      return address & 6'h3F;
    end
    return (position + slots) % ecc().words(ram);
  endfunction

  // Table address that the scrub reads for a word of a RAM
  function int unsigned scrub_word(int unsigned ram, int unsigned word);
    if (ram >= gdb_ref_ecc::FALLBACK_FIRST && ram < gdb_ref_ecc::WINDOW_COPY0) begin
      return ((ram - gdb_ref_ecc::FALLBACK_FIRST) << 6) | word;
    end
    return word;
  endfunction

  // Waits until the scrub has read the word and its counts are added. A
  // RAM that another reader takes in a slot's first cycle skips the slot,
  // which the model does not see, so the block can come later: its counts
  // are then polled until they reach the model's, for up to two passes.
  task wait_scrub(int unsigned ram, int unsigned word);
    longint             reached;
    longint             bound;
    int unsigned        g;
    logic        [31:0] data;
    logic        [31:0] writes;
    bit                 error;
    reached = ecc().scrub_reaches(ram, scrub_word(ram, word), env.sys.edge_now());
    if (reached < 0) begin
      fail($sformatf("no scrub slot comes for RAM %0d", ram));
      return;
    end
    wait_until(reached + 8);
    wait_model_settled();
    g = ecc().group(ram);
    bound = env.sys.edge_now() + 2 * ecc().unit_words(ram) * ecc().interval() + 256;
    while (env.sys.edge_now() < bound) begin
      env.regs.read(env.regs.ECC_COUNT + APB_ADDR_W'(4 * g), data, error);
      env.regs.read(env.regs.SCRUB_WRITES, writes, error);
      if (error) break;
      if (data == {16'(env.model.ecc.uncorrectable[g]), 16'(env.model.ecc.corrected[g])} &&
          writes[15:0] == ecc().scrub_writes) begin
        break;
      end
      env.wait_cycles(64);
    end
    wait_model_settled();
  endtask

endclass
