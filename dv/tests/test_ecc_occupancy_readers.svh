// =============================================================================
// test_ecc_occupancy_readers.svh : which occupancy word reports and write-backs read
// =============================================================================

// Port 0 carries four ONUs of two allocations each, and the slots run only
// while an error is placed. A double error goes into one word of a served
// allocation, and the next update of the allocation is a report or a
// write-back:
//
// - a report over a bad demand word counts nothing and writes both words,
// - a report over a bad flight word counts it, and writes the demand as
//   the occupancy and the flight word as 0,
// - a write-back over a bad flight word counts nothing and writes both
//   words,
// - a write-back over a bad demand word counts it, and writes demand and
//   stamp as 0 beside its in-flight words and tag.
//
// The write-back cases place the error after the walk has read the
// allocation, while the testbench holds the solver's records. Each case
// compares the error registers and both occupancy window words with the
// model, and every list is compared with the model.
class test_ecc_occupancy_readers extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned HOLD_CYCLES = 3000;
  localparam int unsigned WALK_CYCLES = 400;
  localparam int unsigned REPORT_OCCUPANCY = 3000;

  int unsigned alloc;

  function new();
    super.new("test_ecc_occupancy_readers");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  virtual task body();
    bit present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;
    set_interval(0, "occupancy readers: slots stopped");

    bring_up(PORT, 4, 2, 300);
    arm_lists(PORT);
    if (!pick_allocation()) return;

    report_case(gdb_ref_ecc::DEMAND_FIRST + PORT, "report over a bad demand word");
    report_case(gdb_ref_ecc::FLIGHT_FIRST + PORT, "report over a bad flight word");
    writeback_case(gdb_ref_ecc::FLIGHT_FIRST + PORT, "write-back over a bad flight word");
    writeback_case(gdb_ref_ecc::DEMAND_FIRST + PORT, "write-back over a bad demand word");

    env.wait_frames(PORT, 2);
    check(ecc().latent_errors() == 0, $sformatf(
          "occupancy readers: %0d lanes still hold an error at the end", ecc().latent_errors()));
    check_lists(PORT, 6);
  endtask

  // An enabled, reporting allocation of an ONU that reports and is awake
  function bit pick_allocation();
    gdb_ref_port state;
    state = env.model.port[PORT];
    foreach (state.tables.sla[a]) begin
      if (state.tables.sla[a].enable && state.tables.sla[a].reporting &&
          env.populations[PORT].behaviour[state.tables.sla[a].onu] == ONU_REPORTING) begin
        alloc = a;
        $display("[%0d] occupancy readers: allocation %0d", env.sys.edges_total, alloc);
        return 1;
      end
    end
    fail("occupancy readers: no reporting allocation of an awake ONU");
    return 0;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // After the write-back of the frame and long before the next cutoff
  task report_case(int unsigned ram, string label);
    env.wait_position(PORT, deadline + 1000);
    place_error(ram, label);
    send_report();
    env.wait_cycles(64);
    wait_model_settled();
    check(ecc().stored(ram, alloc, 0) == 0, {label, ": the model did not write the word"});
    check_case(label);
  endtask

  // A report before the cutoff gives the allocation demand, so the solve
  // grants it and writes it back. The error lands between the walk and the
  // write-back.
  task writeback_case(int unsigned ram, string label);
    env.wait_position(PORT, cutoff - 2000);
    send_report();
    fork
      stall_solve(PORT, HOLD_CYCLES);
      begin
        env.wait_position(PORT, cutoff);
        env.wait_cycles(WALK_CYCLES);
        check(env.model.build[PORT] != null && !env.model.build[PORT].written_back, {
              label, ": the model wrote the port back before the error"});
        place_error(ram, label);
        check(!env.model.build[PORT].written_back, {
              label, ": the model wrote the port back before the error landed"});
      end
    join
    env.wait_position(PORT, deadline + 1000);
    check(ecc().stored(ram, alloc, 0) == 0, {
          label, ": the model wrote no word back for the allocation"});
    check_case(label);
  endtask

  function void send_report();
    logic [TAG_W-1:0] tag;
    tag = TAG_W'(env.model.superframe(PORT));
    env.framers[PORT].queue_report(alloc, OCC_W'(REPORT_OCCUPANCY), tag, env.sys.edges_total + 1);
  endfunction

  task place_error(int unsigned ram, string label);
    set_interval(FAST_INTERVAL, {label, ": slots"});
    inject(ram, alloc, 0, 1, 9, label);
    set_interval(0, {label, ": slots stopped"});
  endtask

  // Error registers, then both window words against the model
  task check_case(string label);
    gdb_ref_port        state;
    logic        [31:0] data   [2];
    bit                 error;
    bit                 agrees;

    check_error_registers(label);
    state = env.model.port[PORT];
    for (int unsigned w = 0; w < 2; w++) begin
      env.regs.ecc_table_read(PORT, env.regs.OCCUPANCY_WINDOW + APB_ADDR_W'(8 * alloc + 4 * w),
                              label, data[w], error);
    end
    agrees = data[0][23:0] == 24'(state.demand[alloc]) &&
        data[0][27:24] == 4'(state.inflight_tag[alloc]) &&
        data[1][15:0] == 16'(state.inflight[alloc]) && data[1][31:16] == 16'(state.stamp[alloc]);
    check(agrees, $sformatf(
          "%s: window reads demand %0d, tag %0d, words %0d, stamp %0d, model %0d, %0d, %0d, %0d",
          label,
          data[0][23:0],
          data[0][27:24],
          data[1][15:0],
          data[1][31:16],
          state.demand[alloc],
          state.inflight_tag[alloc],
          state.inflight[alloc],
          state.stamp[alloc]
          ));
    clear_errors(label);
  endtask

endclass
