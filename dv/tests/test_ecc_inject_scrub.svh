// =============================================================================
// test_ecc_inject_scrub.svh : flips, scrub passes and their counts
// =============================================================================

// Port 0 carries traffic and its lists are compared with the model all
// along. The flips go into RAMs and table words of port 3, which has no
// traffic, so they change no list. A double error in an SLA word of port 0
// then shows the list change of section 18.6.
class test_ecc_inject_scrub extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned IDLE = 3;

  function new();
    super.new("test_ecc_inject_scrub");
    watchdog_cycles = 24 * FRAME_WORDS;
  endfunction

  virtual task body();
    bit present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    bring_up(PORT, 4, 3, 64);
    arm_lists(PORT);
    set_interval(FAST_INTERVAL, "fast slots");

    // SLA, tables, ingress, credit, monitor, work, lists and supervisor
    flip_sequences(gdb_ref_ecc::sla_instance(IDLE, 0, 1), 0, "SLA column 1 active");
    flip_sequences(gdb_ref_ecc::sla_instance(IDLE, 1, 5), 0, "SLA size column shadow");
    flip_sequences(gdb_ref_ecc::ONU_COPY1, 1, "ONU copy 1");
    flip_sequences(gdb_ref_ecc::FALLBACK_FIRST + IDLE, 3, "fallback copy");
    flip_sequences(gdb_ref_ecc::WINDOW_COPY0, 1, "window copy 0");
    flip_sequences(gdb_ref_ecc::PHASE, 0, "phase table");
    flip_sequences(gdb_ref_ecc::DEMAND_FIRST + IDLE, 0, "demand");
    flip_sequences(gdb_ref_ecc::LINK_FIRST + IDLE, 0, "link");
    flip_sequences(gdb_ref_ecc::HINT, 0, "hint");
    flip_sequences(gdb_ref_ecc::CREDIT_FIRST + IDLE, 0, "credit");
    flip_sequences(gdb_ref_ecc::ESTIMATE_FIRST + IDLE, 0, "estimate");
    flip_sequences(gdb_ref_ecc::WORK, 1, "work");
    flip_sequences(gdb_ref_ecc::LIST_FIRST + 2 * IDLE + 1, 0, "grant list");
    flip_sequences(gdb_ref_ecc::COUNTERS_FIRST + IDLE, 0, "burst counters");
    host_write_between();
    sla_list_change();

    check_lists(PORT, 3);
    check(ecc().latent_errors() == 0, $sformatf(
          "%0d lanes still hold an injected error at the end", ecc().latent_errors()));
  endtask

  // ===========================================================================
  // Flip sequences
  // ===========================================================================

  // One flip, a scrub pass and a second flip leave a correctable word. Two
  // flips with no write between them, and one command with a data and a
  // check bit, leave an uncorrectable one, which a table repairs from a
  // clean copy and any other RAM keeps until the same flips take it out.
  // Table words are taken in port 3's part of the table.
  task flip_sequences(int unsigned ram, int unsigned lane, string name);
    int unsigned word;
    int unsigned data_bits;
    int unsigned check_bit;
    bit          table_copy;

    table_copy = ram >= gdb_ref_ecc::ONU_COPY0 && ram <= gdb_ref_ecc::WINDOW_COPY1;
    data_bits = ecc().data_bits(ram, lane);
    check_bit = ecc().codeword_bits(ram, lane) - 1;
    word = idle_word(ram, word_ahead(ram, ahead_slots));

    inject(ram, word, lane, 0, -1, {name, ": first flip"});
    wait_scrub(ram, word);
    check_error_registers({name, ": first flip scrubbed"});

    inject(ram, word, lane, data_bits - 1, -1, {name, ": flip after the scrub"});
    wait_scrub(ram, word);
    check_error_registers({name, ": flip after the scrub, scrubbed"});

    inject(ram, word, lane, 1, -1, {name, ": first of two flips"});
    inject(ram, word, lane, check_bit, -1, {name, ": second of two flips"});
    wait_scrub(ram, word);
    check_error_registers({name, ": two flips scrubbed"});
    if (!table_copy) inject(ram, word, lane, 1, check_bit, {name, ": two flips taken out"});

    inject(ram, word, lane, check_bit - 1, data_bits / 2, {name, ": one command of two bits"});
    wait_scrub(ram, word);
    check_error_registers({name, ": two bits scrubbed"});
    if (!table_copy) inject(ram, word, lane, check_bit - 1, data_bits / 2, {name, ": taken out"});

    check(ecc().latent_errors() == 0, $sformatf("%s: the model kept an error", name));
    clear_errors(name);
  endtask

  // The first word at or after the given one in port 3's part of a shared
  // RAM whose address holds the port. The work RAM has no port field, and
  // port 0's solves write its first entries, so its word is taken from 64 up.
  function int unsigned idle_word(int unsigned ram, int unsigned word);
    int unsigned shift;
    if (ram == gdb_ref_ecc::WORK) begin
      while (word < 64) word++;
      return word;
    end
    case (ram)
      gdb_ref_ecc::ONU_COPY1:    shift = 6;
      gdb_ref_ecc::WINDOW_COPY0: shift = 7;
      gdb_ref_ecc::PHASE:        shift = 8;
      gdb_ref_ecc::HINT:         shift = 10;
      default:                   return word;
    endcase
    while ((word >> shift) != IDLE) word = (word + 1) % ecc().words(ram);
    return word;
  endfunction

  // A host write of the word between two flips encodes it again, so the
  // second flip leaves a correctable word
  task host_write_between();
    int unsigned ram;
    int unsigned alloc;
    logic [APB_ADDR_W-1:0] address;

    ram = gdb_ref_ecc::sla_instance(IDLE, 1, 2);
    alloc = word_ahead(ram, 4 * ahead_slots);
    address = env.regs.port_base(IDLE) + env.regs.SLA_TABLE + APB_ADDR_W'(32 * alloc + 8);
    inject(ram, alloc, 0, 4, -1, "host write between flips: first flip");
    env.regs.write_ok(address, 32'h0);
    ecc().sla_written(IDLE, alloc, 2);
    inject(ram, alloc, 0, 5, -1, "host write between flips: second flip");
    wait_scrub(ram, alloc);
    check_error_registers("host write between flips");
    clear_errors("host write between flips");
  endtask

  // ===========================================================================
  // A bad SLA word of a served allocation
  // ===========================================================================

  // The credit engine reads the active SLA entry of every walked
  // allocation. With column 0 bad, the solver walks the entry as disabled,
  // unlinks and clears it and grants it nothing, and every lookup counts one
  // uncorrectable lane. The slots stop while the error stays, so only the
  // lookups count it.
  task sla_list_change();
    int unsigned ram;
    int unsigned alloc;
    longint      bad_before;

    alloc = 1;
    ram   = gdb_ref_ecc::sla_instance(PORT, env.model.ecc.bank[PORT], 0);
    env.wait_position(PORT, deadline + 1000);
    inject(ram, alloc, 0, 3, 30, "bad SLA word of a served allocation");
    set_interval(0, "bad SLA word: slots stopped");
    bad_before = ecc().lookups_bad;
    env.wait_frames(PORT, 3);
    check(ecc().lookups_bad > bad_before, $sformatf(
          "bad SLA word: the model walked allocation %0d in no frame", alloc));
    check_error_registers("bad SLA word after three frames");
    check_irq_output("bad SLA word after three frames");

    set_interval(FAST_INTERVAL, "bad SLA word taken out");
    inject(ram, alloc, 0, 3, 30, "bad SLA word taken out");
    env.wait_frames(PORT, 2);
    check_error_registers("bad SLA word taken out");
    clear_errors("bad SLA word");
  endtask

endclass
