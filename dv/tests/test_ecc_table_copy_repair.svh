// =============================================================================
// test_ecc_table_copy_repair.svh : commits and solves over a bad table copy
// =============================================================================

// Port 0 carries traffic with a fixed and a latency-critical window. A double
// error in the copy that the commit walk reads rejects the commit with the
// entry of the bad word. The walk asks for a repair from a clean copy, so the
// same commit passes after the next slot. An SLA word has no other copy and
// rejects every commit until the host writes it. A bad entry in the solver's
// ONU copy leaves the ONU without grants in one solve and is repaired.
class test_ecc_table_copy_repair extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned WINDOW = 1;
  localparam int unsigned BAD_ONU = 2;
  localparam int unsigned BAD_ALLOC = 5;

  function new();
    super.new("test_ecc_table_copy_repair");
    watchdog_cycles = 30 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    standard_settings(PORT);
    standard_population(PORT, 4, 3, 64);
    spread_windows(PORT, 1, 1, 3, 12, 40);
    env.configure_port(PORT, result);
    env.seed_reports(PORT);
    arm_lists(PORT);

    shadow_copy_error(gdb_ref_ecc::WINDOW_COPY1, "window copy 1");
    shadow_copy_error(gdb_ref_ecc::ONU_SHARED, "shared ONU copy");
    shadow_sla_error();
    solver_copy_error();

    check_lists(PORT, 6);
    check(ecc().latent_errors() == 0, $sformatf(
          "%0d lanes still hold an injected error at the end", ecc().latent_errors()));
  endtask

  // ===========================================================================
  // Commits
  // ===========================================================================

  // Commits the unchanged shadow bank and compares the outcome with the
  // checks 22 to 24 of the model's walk
  task commit_expected(string label, output bit passed);
    commit_result_t result;
    int unsigned    code;
    int unsigned    entry;
    code = ecc().walk_check(PORT, env.sys.edge_now(), entry);
    env.regs.commit(PORT, code == 0, result);
    passed = result.passed;
    if (code == 0) begin
      check(result.done && result.passed, $sformatf(
            "%s: commit state %0d code %0d entry %0d, model expects a pass",
            label,
            result.state,
            result.code,
            result.entry
            ));
    end else begin
      check(
          result.done && result.state == COMMIT_REJECTED && result.code == code &&
              result.entry == entry,
          $sformatf(
          "%s: commit state %0d code %0d entry %0d, model expects code %0d entry %0d",
          label,
          result.state,
          result.code,
          result.entry,
          code,
          entry
          ));
    end
  endtask

  // Waits while the table's scrub address is within the given slots before
  // the word, so that the scrub does not reach it in that many slots
  task wait_scrub_clear_of(int unsigned ram, int unsigned word, int unsigned slots);
    for (int unsigned k = 0; k < 4 * ecc().unit_words(ram); k++) begin
      if ((word + ecc().unit_words(
              ram
          ) - ecc().scrub_position(
              ram
          )) % ecc().unit_words(
              ram
          ) >= slots) begin
        return;
      end
      @(posedge env.sys.i_clk);
    end
  endtask

  // A double error in the commit walk's copy of the shadow bank, with the
  // slots stopped until the walk has read it
  task shadow_copy_error(int unsigned ram, string name);
    int unsigned shadow;
    int unsigned word;
    int unsigned lane;
    bit          passed;

    shadow = !env.model.ecc.bank[PORT];
    if (ram == gdb_ref_ecc::ONU_SHARED) begin
      word = gdb_ref_ecc::onu_word(PORT, shadow, BAD_ONU);
      lane = BAD_ONU % 4;
    end else begin
      word = gdb_ref_ecc::window_word(PORT, shadow, WINDOW);
      lane = 0;
    end

    set_interval(FAST_INTERVAL, {name, ": slots"});
    wait_scrub_clear_of(ram, word, 64);
    inject(ram, word, lane, 2, 11, {name, ": double error"});
    set_interval(0, {name, ": slots stopped"});
    check(ecc().lane_state(ram, word, lane) == gdb_ref_ecc::LANE_UNCORRECTABLE, $sformatf(
          "%s: the model's scrub reached the word before the commit", name));
    commit_expected({name, ": commit over the bad copy"}, passed);
    check_error_registers({name, ": commit over the bad copy"});

    set_interval(FAST_INTERVAL, {name, ": repair"});
    env.wait_cycles(4 * FAST_INTERVAL);
    wait_model_settled();
    check_error_registers({name, ": repair"});
    commit_expected({name, ": commit after the repair"}, passed);
    check(passed, $sformatf("%s: the commit after the repair did not pass", name));
    clear_errors(name);
  endtask

  // An SLA word has one copy, so every commit is rejected until the host
  // writes the entry again
  task shadow_sla_error();
    int unsigned ram;
    bit          passed;

    ram = gdb_ref_ecc::sla_instance(PORT, !env.model.ecc.bank[PORT], 4);
    set_interval(FAST_INTERVAL, "SLA word: slots");
    inject(ram, BAD_ALLOC, 0, 0, 38, "SLA word: double error");
    commit_expected("SLA word: first commit", passed);
    commit_expected("SLA word: second commit", passed);
    check(!passed, "SLA word: the second commit passed without a host write");
    env.regs.write_sla(PORT, BAD_ALLOC);
    commit_expected("SLA word: commit after the host write", passed);
    check_error_registers("SLA word");
    clear_errors("SLA word");
  endtask

  // ===========================================================================
  // Solver's copy
  // ===========================================================================

  // Slow slots keep the scrub away from the word until the solver reads it
  task solver_copy_error();
    int unsigned word;
    env.wait_position(PORT, cutoff - 3000);
    set_interval(1000, "solver copy: slow slots");
    word = gdb_ref_ecc::onu_word(PORT, env.model.ecc.bank[PORT], BAD_ONU);
    inject(gdb_ref_ecc::ONU_COPY0, word, BAD_ONU % 4, 7, 12, "solver copy: double error");
    check(ecc().scrub_reaches(gdb_ref_ecc::ONU_COPY0, word, env.sys.edge_now()
          ) > env.sys.edge_now() + 8000,
          "solver copy: the scrub reaches the entry before the solver");
    env.wait_frames(PORT, 2);
    check(ecc().lane_state(gdb_ref_ecc::ONU_COPY0, word, BAD_ONU % 4) == gdb_ref_ecc::LANE_CLEAN,
          "solver copy: the model did not repair the word");
    check_error_registers("solver copy");
    set_interval(FAST_INTERVAL, "solver copy: fast slots");
    clear_errors("solver copy");
  endtask

endclass
