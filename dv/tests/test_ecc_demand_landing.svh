// =============================================================================
// test_ecc_demand_landing.svh : reads of a demand word in its landing cycle
// =============================================================================

// Port 0 carries one ONU with one reporting allocation, and the scrub is
// off, so the occupancy group sleeps whenever the ingress has no access.
// First, single reports of the allocation come outside any solve, each
// with a host read of its occupancy word started a cycle later than the
// one before, from 40 cycles before the report to 8 after it, so the reads
// pass the report's write and landing cycles. Every read returns the old or
// the new demand and never the old after the new, and a read well after
// the report returns the model's value. Then, in two swap frames, the
// cutoff falls inside the port's SLA copy, which holds two reports of the
// allocation until the copy ends, and the walk that waits for them reads
// the allocation first. Every list is compared with the model, and the RAM
// wrappers' assertions end the run should a sleeping RAM be accessed or a
// read meet a write in the array.
//
// The ports do not show which host read or walk read fell in the landing
// cycle, so the sweep places the meeting without observing it.
class test_ecc_demand_landing extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ALLOC = 0;
  localparam int unsigned COPY_CUTOFF = 300;
  localparam int unsigned SWEEP_POSITION = 5000;
  localparam int          READ_FIRST = -40;
  localparam int          READ_LAST = 8;

  function new();
    super.new("test_ecc_demand_landing");
    cutoff   = COPY_CUTOFF;
    deadline = COPY_CUTOFF + 16000;
    watchdog_cycles = 28 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    bit             present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;
    set_interval(0, "demand landing: slots stopped");

    bring_up(PORT, 1, 1, 0);
    arm_lists(PORT);
    host_read_sweep();
    walk_after_copy(0, 900);
    walk_after_copy(1, 2300);
    env.wait_frames(PORT, 2);

    check_error_registers("demand landing");
    check(ecc().latent_errors() == 0, "demand landing: the model holds a stored error");
    check_lists(PORT, 3);
  endtask

  // ===========================================================================
  // Host reads
  // ===========================================================================

  task host_read_sweep();
    bit          seen_old;
    bit          seen_new;
    bit          new_before;
    logic [31:0] data;
    bit          error;

    seen_old   = 0;
    seen_new   = 0;
    new_before = 0;
    env.wait_position(PORT, SWEEP_POSITION);
    for (int offset = READ_FIRST; offset <= READ_LAST; offset++) begin
      longint      due;
      longint      old_demand;
      longint      new_demand;
      longint      occupancy;
      longint      read_demand;
      string       label;

      label      = $sformatf("demand landing: host read at offset %0d", offset);
      old_demand = env.model.port[PORT].demand[ALLOC];
      occupancy  = 1000 + 20 * (offset - READ_FIRST);
      due        = env.sys.edges_total - READ_FIRST + 8;
      env.framers[PORT].queue_report(ALLOC, OCC_W'(occupancy), TAG_W'(env.model.superframe(PORT)),
                                     due);
      wait_until(due + offset);
      env.regs.ecc_table_read(PORT, env.regs.OCCUPANCY_WINDOW + APB_ADDR_W'(8 * ALLOC), label,
                              data, error);
      read_demand = data[23:0];
      wait_until(due + 32);
      new_demand = env.model.port[PORT].demand[ALLOC];
      check(new_demand != old_demand, $sformatf(
            "%s: the report leaves the model's demand at %0d", label, old_demand));
      check(read_demand == old_demand || read_demand == new_demand, $sformatf(
            "%s: demand %0d, neither the old %0d nor the new %0d",
            label,
            read_demand,
            old_demand,
            new_demand
            ));
      if (read_demand == new_demand) begin
        seen_new = 1;
      end else if (read_demand == old_demand) begin
        seen_old = 1;
        check(!new_before, $sformatf(
              "%s: the old demand %0d after an earlier offset read the new one", label,
              old_demand));
      end
      new_before = seen_new;

      env.regs.ecc_table_read(PORT, env.regs.OCCUPANCY_WINDOW + APB_ADDR_W'(8 * ALLOC), label,
                              data, error);
      check(data[23:0] == new_demand, $sformatf(
            "%s: demand %0d after the write, model %0d", label, data[23:0], new_demand));
      env.wait_cycles(16);
    end
    check(seen_old && seen_new, $sformatf(
          "demand landing: the host reads saw old %0d and new %0d, both expected", seen_old,
          seen_new));
  endtask

  // ===========================================================================
  // Walk after the SLA copy
  // ===========================================================================

  // A commit of the unchanged tables swaps at the next frame start, and the
  // port's copy runs past the cutoff. Two reports accepted before the cutoff
  // wait for the copy's end, and the walk waits for them.
  task walk_after_copy(int unsigned trial, int unsigned occupancy);
    commit_result_t result;
    bit             finished;
    string          label;

    label = $sformatf("demand landing: walk after copy %0d", trial);
    env.align_commit(PORT);
    finished = 0;
    fork
      begin
        env.regs.commit(PORT, 1, result);
        finished = 1;
      end
    join_none
    wait_until(env.sys.edge_now() + 16);
    wait_until(env.model.slot_end + 16);
    env.wait_position(PORT, COPY_CUTOFF - 200);
    check(env.model.port[PORT].pending == null && env.model.port[PORT].copying, {
          label, ": the port's SLA copy is not running before the cutoff"});
    env.framers[PORT].queue_report(ALLOC, OCC_W'(occupancy / 2), TAG_W'(env.model.superframe(PORT)),
                                   env.sys.edges_total + 1);
    env.framers[PORT].queue_report(ALLOC, OCC_W'(occupancy), TAG_W'(env.model.superframe(PORT)),
                                   env.sys.edges_total + 100 + 7 * trial);
    wait (finished);
    check(result.passed, {label, ": commit did not pass"});
    env.wait_frames(PORT, 1);
  endtask

endclass
