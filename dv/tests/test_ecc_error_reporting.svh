// =============================================================================
// test_ecc_error_reporting.svh : error counters, first error and injection
// =============================================================================

// No port carries traffic, so every RAM makes its scrub read in every slot
// and the model places each count in its cycle.
class test_ecc_error_reporting extends gdb_ecc_test_base;

  function new();
    super.new("test_ecc_error_reporting");
    watchdog_cycles = 12 * FRAME_WORDS;
  endfunction

  virtual task body();
    bit present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    register_access();
    refusals_and_cancel();
    every_instance();
    first_error_ties();
    clear_meets_error();
    interrupt_masks();
    host_reads();
    check(ecc().latent_errors() == 0, $sformatf(
          "%0d lanes still hold an injected error at the end", ecc().latent_errors()));
  endtask

  // ===========================================================================
  // Read-back, read-only and write-only registers
  // ===========================================================================

  task register_access();
    logic [31:0] data;

    set_interval(0, "interval 0");
    env.regs.ecc_read(env.regs.SCRUB_INTERVAL, "interval 0", data);
    set_interval(32'hDEAD_BEEF, "interval read-back");
    env.regs.ecc_read(env.regs.SCRUB_INTERVAL, "interval read-back", data);
    set_interval(0, "interval 0");

    env.regs.ecc_write(env.regs.ECC_TARGET, 32'hFFFF_FFFF, "target read-back");
    env.regs.ecc_read(env.regs.ECC_TARGET, "target read-back", data);
    env.regs.ecc_write(env.regs.ECC_INJECT, 32'h3FFF_FFFF & ~env.regs.INJECT_CANCEL,
                       "command fields read-back");
    env.regs.ecc_read(env.regs.ECC_INJECT, "command fields read-back", data);

    env.regs.ecc_write(env.regs.ECC_FIRST, 32'h8000_0001, "read-only ECC_FIRST");
    env.regs.ecc_write(env.regs.SCRUB_WRITES, 32'h1, "read-only SCRUB_WRITES");
    for (int unsigned g = 0; g < gdb_ref_ecc::GROUPS; g++) begin
      env.regs.ecc_write(env.regs.ECC_COUNT + APB_ADDR_W'(4 * g), 32'h1, "read-only ECC_COUNT");
    end
    env.regs.ecc_write(env.regs.ECC_CLEAR, 32'h1, "clear with nothing counted");
    env.regs.ecc_read(env.regs.ECC_CLEAR, "write-only ECC_CLEAR", data);
    env.regs.ecc_write(env.regs.GLOBAL_IRQ_MASK, 32'h7, "mask read-back");
    env.regs.ecc_read(env.regs.GLOBAL_IRQ_MASK, "mask read-back", data);
    env.regs.ecc_write(env.regs.GLOBAL_IRQ_MASK, 32'h4, "mask back to reset");
    check_error_registers("after read-only writes");
  endtask

  // ===========================================================================
  // Refused starts, busy, cancel
  // ===========================================================================

  task refuse(int unsigned ram, int unsigned word, int unsigned lane, int unsigned first,
              int second, string label);
    logic [31:0] data;
    logic [31:0] command;
    command = env.regs.INJECT_START | 32'(first & 32'h7F);
    if (second >= 0) command |= env.regs.INJECT_TWO | (32'(second & 32'h7F) << 8);
    env.regs.ecc_write(env.regs.ECC_TARGET, ecc().target_value(ram, lane, word), label);
    env.regs.ecc_write(env.regs.ECC_INJECT, command, label);
    check(!ecc().pending, $sformatf("%s: the model took the start", label));
    env.regs.ecc_read(env.regs.ECC_INJECT, label, data);
  endtask

  task refusals_and_cancel();
    logic [31:0] data;
    int unsigned link_bits;

    // Refused starts leave nothing pending and the fields as they were
    env.regs.ecc_write(env.regs.ECC_INJECT, 32'h0, "fields cleared");
    link_bits = ecc().codeword_bits(gdb_ref_ecc::LINK_FIRST, 0);
    refuse(gdb_ref_ecc::INSTANCES, 0, 0, 0, -1, "instance 96");
    refuse(127, 0, 0, 0, -1, "instance 127");
    refuse(gdb_ref_ecc::FALLBACK_FIRST, 64, 0, 0, -1, "fallback word 64");
    refuse(gdb_ref_ecc::COUNTERS_FIRST + 3, ONUS_PER_PORT, 0, 0, -1, "counter word 128");
    refuse(gdb_ref_ecc::PHASE, 0, 1, 0, -1, "phase table lane 1");
    refuse(gdb_ref_ecc::WINDOW_COPY1, 0, 2, 0, -1, "window lane 2");
    refuse(gdb_ref_ecc::LINK_FIRST, 0, 0, link_bits, -1, "link bit 14");
    refuse(gdb_ref_ecc::LINK_FIRST, 0, 0, 0, link_bits, "link second bit 14");
    refuse(gdb_ref_ecc::CREDIT_FIRST, 0, 0, 5, 5, "two equal bits");
    refuse(gdb_ref_ecc::LIST_FIRST, 0, 1, 55, -1, "list lane 1 bit 55");

    // The largest bit of each lane width is taken
    env.regs.ecc_write(env.regs.ECC_TARGET, ecc().target_value(gdb_ref_ecc::LIST_FIRST, 0, 255),
                       "list lane 0 bit 55");
    env.regs.ecc_write(env.regs.ECC_INJECT, env.regs.INJECT_START | 32'd55, "list lane 0 bit 55");
    env.regs.ecc_read(env.regs.ECC_INJECT, "pending with interval 0", data);
    check(data[31], "a start with SCRUB_INTERVAL at 0 does not read pending");

    // A pending command refuses every write but a cancel
    env.regs.ecc_write(env.regs.ECC_TARGET, 32'h0, "target while pending");
    env.regs.ecc_write(env.regs.ECC_INJECT, 32'h0000_0001, "fields while pending");
    env.regs.ecc_write(env.regs.ECC_INJECT, env.regs.INJECT_START | 32'd1, "start while pending");
    env.regs.ecc_read(env.regs.ECC_TARGET, "target after busy writes", data);
    env.regs.ecc_write(env.regs.ECC_INJECT, env.regs.INJECT_CANCEL | 32'h0001_0203, "cancel");
    env.regs.ecc_read(env.regs.ECC_INJECT, "after cancel", data);
    env.regs.ecc_write(env.regs.ECC_INJECT, env.regs.INJECT_CANCEL, "cancel with none pending");
    env.regs.ecc_read(env.regs.ECC_INJECT, "after idle cancel", data);

    // The cancelled command flips nothing, even once slots run again
    set_interval(FAST_INTERVAL, "slots after cancel");
    env.wait_cycles(4 * FAST_INTERVAL * GRANTS_PER_LIST + 64);
    check_error_registers("a full pass after the cancel");
    check(ecc().latent_errors() == 0, "the model kept a cancelled injection");
  endtask

  // ===========================================================================
  // One double error in each instance
  // ===========================================================================

  // Each error is placed ahead of the scrub address, found by the scrub,
  // checked, and taken out again by the same two flips. Table copies are
  // repaired from a clean copy instead.
  task every_instance();
    for (int unsigned ram = 0; ram < gdb_ref_ecc::INSTANCES; ram++) begin
      int unsigned        word;
      int unsigned        lane;
      int unsigned        bits;
      int unsigned        first;
      int unsigned        second;
      string              label;
      logic        [31:0] data;
      logic        [31:0] expected_first;

      lane   = ecc().lanes(ram) - 1;
      bits   = ecc().codeword_bits(ram, lane);
      first  = bits - 1;
      second = ram % ecc().data_bits(ram, lane);
      word   = word_ahead(ram, ahead_slots);
      label  = $sformatf("RAM %0d word %0d lane %0d", ram, word, lane);

      inject(ram, word, lane, first, second, label);
      wait_scrub(ram, word);
      check_error_registers(label);
      env.regs.read_ok(env.regs.ECC_FIRST, data);
      expected_first = {1'b1, 8'h0, 7'(ram), 2'h0, 2'(lane), 12'(word)};
      check(data == expected_first, $sformatf(
            "%s: ECC_FIRST %h decodes to RAM %0d word %0d lane %0d, expected %h",
            label,
            data,
            data[22:16],
            data[11:0],
            data[13:12],
            expected_first
            ));
      check_irq_output(label);

      if (ram < gdb_ref_ecc::ONU_COPY0 || ram > gdb_ref_ecc::WINDOW_COPY1) begin
        inject(ram, word, lane, first, second, {label, ", taken out"});
      end
      check(ecc().lane_state(ram, word, lane) == gdb_ref_ecc::LANE_CLEAN, $sformatf(
            "%s: the model still holds the error", label));
      clear_errors(label);
      check_error_registers({label, ", cleared"});
    end
  endtask

  // ===========================================================================
  // Ties of the first error
  // ===========================================================================

  // The copies of the ONU table read one address in one cycle, so two bad
  // lanes of copy 1 and one of the shared copy are counted together. The
  // lowest instance wins, then the lowest lane.
  task first_error_ties();
    int unsigned address;
    logic [31:0] data;
    address = word_ahead(gdb_ref_ecc::ONU_COPY0, 3 * ahead_slots);
    inject(gdb_ref_ecc::ONU_SHARED, address, 0, 3, 17, "tie, shared copy lane 0");
    inject(gdb_ref_ecc::ONU_COPY1, address, 3, 0, 21, "tie, copy 1 lane 3");
    inject(gdb_ref_ecc::ONU_COPY1, address, 2, 9, 10, "tie, copy 1 lane 2");
    wait_scrub(gdb_ref_ecc::ONU_COPY0, address);
    check_error_registers("tie of three lanes");
    env.regs.read_ok(env.regs.ECC_FIRST, data);
    check(data[22:16] == gdb_ref_ecc::ONU_COPY1 && data[13:12] == 2 && data[11:0] == address,
          $sformatf("tie: ECC_FIRST %h, expected copy 1 lane 2 word %0d", data, address));
    check(ecc().latent_errors() == 0, "tie: the repair left an error in the model");

    // A later error leaves the first one in place
    address = word_ahead(gdb_ref_ecc::HINT, ahead_slots);
    inject(gdb_ref_ecc::HINT, address, 0, 0, 21, "second uncorrectable");
    wait_scrub(gdb_ref_ecc::HINT, address);
    check_error_registers("second uncorrectable");
    inject(gdb_ref_ecc::HINT, address, 0, 0, 21, "second uncorrectable, taken out");
    clear_errors("ties");
  endtask

  // ===========================================================================
  // Clear in the cycle of an error
  // ===========================================================================

  // The clear lands in the cycle at whose end the scrub's count is added,
  // and the count survives it
  task clear_meets_error();
    int unsigned word;
    longint      reached;
    longint      added;
    longint      start;
    longint      delay;
    bit          error;

    // Cycles from the call of a write to its completion edge
    start = env.sys.edge_now();
    env.regs.write(env.regs.ECC_CLEAR, 32'h0, error);
    delay = env.regs.apb.last_edge - start;

    word  = word_ahead(gdb_ref_ecc::CREDIT_FIRST + 2, 4 * ahead_slots);
    inject(gdb_ref_ecc::CREDIT_FIRST + 2, word, 0, 2, 40, "clear meets error");
    reached = ecc().scrub_reaches(gdb_ref_ecc::CREDIT_FIRST + 2, word, env.sys.edge_now());
    added   = reached + ecc().latency(gdb_ref_ecc::CREDIT_FIRST + 2) + 1;
    wait_until(added - delay);
    env.regs.ecc_write(env.regs.ECC_CLEAR, 32'h1, "clear meets error");
    check(env.regs.apb.last_edge == added, $sformatf(
          "clear meets error: the clear landed in cycle %0d, the count is added in %0d",
          env.regs.apb.last_edge,
          added
          ));
    wait_model_settled();
    check_error_registers("clear meets error");
    inject(gdb_ref_ecc::CREDIT_FIRST + 2, word, 0, 2, 40, "clear meets error, taken out");
    clear_errors("clear meets error");
  endtask

  // ===========================================================================
  // Corrected errors and the interrupt masks
  // ===========================================================================

  task interrupt_masks();
    int unsigned word;
    word = word_ahead(gdb_ref_ecc::ESTIMATE_FIRST + 1, ahead_slots);
    inject(gdb_ref_ecc::ESTIMATE_FIRST + 1, word, 0, 29, -1, "corrected");
    wait_scrub(gdb_ref_ecc::ESTIMATE_FIRST + 1, word);
    check_error_registers("corrected");
    check_irq_output("corrected error under the reset mask");
    env.regs.ecc_write(env.regs.GLOBAL_IRQ_MASK, 32'h2, "corrected enabled");
    check_irq_output("corrected error enabled");
    env.regs.ecc_write(env.regs.GLOBAL_IRQ, 32'h2, "corrected cleared");
    check_irq_output("corrected error cleared");
    env.regs.ecc_write(env.regs.GLOBAL_IRQ_MASK, 32'h4, "mask back to reset");
    check(ecc().latent_errors() == 0, "corrected: the scrub write left an error in the model");
    clear_errors("corrected");
  endtask

  // ===========================================================================
  // Host reads of bad words
  // ===========================================================================

  // Errors are placed just behind the scrub address and the slots are
  // stopped, so only the host reads find them
  task host_read_error(int unsigned ram, int unsigned word, int unsigned lane, int unsigned port,
                       logic [APB_ADDR_W-1:0] offset, string label);
    logic [31:0] data;
    bit          error;
    set_interval(FAST_INTERVAL, label);
    inject(ram, word, lane, 1, 6, label);
    set_interval(0, label);
    env.regs.ecc_table_read(port, offset, label, data, error);
    wait_model_settled();
    check_error_registers(label);
  endtask

  // A word 16 slots or more behind the scrub address, in the given bank of a
  // table (bank_bit is the bit of the bank in the word address), or any word
  function int unsigned word_behind(int unsigned ram, int bank_bit = -1);
    int unsigned word;
    word = word_ahead(ram, ecc().unit_words(ram) - 16);
    while (bank_bit >= 0 && word[bank_bit] != 1'b1)
    word = (word + ecc().words(ram) - 1) % ecc().words(ram);
    return word;
  endfunction

  task host_reads();
    int unsigned        word;
    int unsigned        alloc;
    int unsigned        onu;
    int unsigned        window;
    logic        [31:0] data;
    bit                 error;
    longint             left   [$];
    gdb_ref_ecc         errors;

    // Shadow SLA word, taken out by a host write of the word
    alloc = word_behind(gdb_ref_ecc::sla_instance(1, 1, 3));
    host_read_error(gdb_ref_ecc::sla_instance(1, 1, 3), alloc, 0, 1,
                    env.regs.SLA_TABLE + APB_ADDR_W'(32 * alloc + 12), "SLA shadow read");
    env.regs.write_ok(env.regs.port_base(1) + env.regs.SLA_TABLE + APB_ADDR_W'(32 * alloc + 12),
                      32'h0);
    ecc().sla_written(1, alloc, 3);
    env.regs.ecc_table_read(1, env.regs.SLA_TABLE + APB_ADDR_W'(32 * alloc + 12),
                            "SLA shadow read after a write", data, error);

    // ONU entry in the shared copy, repaired in the next slot of the table
    word = word_behind(gdb_ref_ecc::ONU_SHARED, 5);
    onu  = ((word & 5'h1F) << 2) | 2;
    host_read_error(gdb_ref_ecc::ONU_SHARED, word, 2, word >> 6,
                    env.regs.ONU_TABLE + APB_ADDR_W'(4 * onu), "ONU shadow read");
    set_interval(FAST_INTERVAL, "ONU repair");
    env.wait_cycles(4 * FAST_INTERVAL);
    wait_model_settled();
    check_error_registers("ONU repair");
    env.regs.ecc_table_read(word >> 6, env.regs.ONU_TABLE + APB_ADDR_W'(4 * onu),
                            "ONU shadow read after the repair", data, error);

    // Window host word 1 in window copy 0, repaired likewise
    word   = word_behind(gdb_ref_ecc::WINDOW_COPY0, 6);
    window = word & 6'h3F;
    host_read_error(gdb_ref_ecc::WINDOW_COPY0, word, 1, word >> 7,
                    env.regs.WINDOW_TABLE + APB_ADDR_W'(8 * window + 4), "window shadow read");
    set_interval(FAST_INTERVAL, "window repair");
    env.wait_cycles(4 * FAST_INTERVAL);
    wait_model_settled();
    check_error_registers("window repair");
    env.regs.ecc_table_read(word >> 7, env.regs.WINDOW_TABLE + APB_ADDR_W'(8 * window + 4),
                            "window shadow read after the repair", data, error);

    // Live windows: the occupancy window uses the demand and the flight
    // word, the others one word each. A supervisor read clears its word.
    alloc = word_behind(gdb_ref_ecc::FLIGHT_FIRST + 2);
    host_read_error(gdb_ref_ecc::FLIGHT_FIRST + 2, alloc, 0, 2,
                    env.regs.OCCUPANCY_WINDOW + APB_ADDR_W'(8 * alloc), "occupancy read");
    alloc = word_behind(gdb_ref_ecc::CREDIT_FIRST + 3);
    host_read_error(gdb_ref_ecc::CREDIT_FIRST + 3, alloc, 0, 3,
                    env.regs.CREDIT_WINDOW + APB_ADDR_W'(8 * alloc + 4), "credit read");
    alloc = word_behind(gdb_ref_ecc::ESTIMATE_FIRST);
    host_read_error(gdb_ref_ecc::ESTIMATE_FIRST, alloc, 0, 0,
                    env.regs.ESTIMATE_WINDOW + APB_ADDR_W'(8 * alloc), "estimate read");
    onu = word_behind(gdb_ref_ecc::COUNTERS_FIRST + 1);
    host_read_error(gdb_ref_ecc::COUNTERS_FIRST + 1, onu, 0, 1,
                    env.regs.SUPERVISOR_WINDOW + APB_ADDR_W'(8 * onu), "supervisor read");
    env.regs.ecc_table_read(1, env.regs.SUPERVISOR_WINDOW + APB_ADDR_W'(8 * onu),
                            "supervisor read after the clearing read", data, error);
    check(!error && data == 0, $sformatf("supervisor word after the clearing read: %h", data));

    // The live errors left are taken out by the same flips
    set_interval(FAST_INTERVAL, "live errors taken out");
    errors = ecc();
    foreach (errors.flips[index]) left.push_back(index);
    foreach (left[i]) begin
      int unsigned ram;
      int unsigned w;
      ram = left[i] >> 16;
      w   = (left[i] >> 2) & 16'h3FFF;
      inject(ram, w, 0, 1, 6, $sformatf("RAM %0d word %0d taken out", ram, w));
    end
    check_error_registers("live errors taken out");
    clear_errors("host reads");
  endtask

endclass
