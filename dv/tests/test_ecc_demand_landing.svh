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
// the report returns the model's value. Then, in five frames, one or two
// reports of the allocation are accepted in the last cycles before the
// cutoff. The walk start waits for the words accepted before the cutoff,
// the walk reads the allocation first, and a report accepted in the cycle
// before the cutoff lands in the cycle of the earliest walk start. The
// acceptance cycles are checked on the report stream, every list is
// compared with the model, and the RAM wrappers' assertions end the run
// should a sleeping RAM be accessed or a read meet a write in the array.
//
// The ports do not show which host read or walk read fell in the landing
// cycle, so the sweeps place the meeting without observing it.
class test_ecc_demand_landing extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ALLOC = 0;
  localparam int unsigned LANDING_CUTOFF = 4000;
  localparam int unsigned SWEEP_POSITION = 5000;
  localparam int          READ_FIRST = -40;
  localparam int          READ_LAST = 8;
  localparam int unsigned TRIALS = 5;

  // Cycles before the cutoff of the last report, and from the first report
  // to the last, 0 for a single report
  localparam int unsigned LAST_OFFSET[TRIALS] = '{1, 1, 1, 2, 3};
  localparam int unsigned SPACING[TRIALS] = '{1, 4, 0, 1, 2};

  longint accepted[$];

  function new();
    super.new("test_ecc_demand_landing");
    cutoff   = LANDING_CUTOFF;
    deadline = LANDING_CUTOFF + 16000;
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
    fork
      watch_reports();
    join_none
    host_read_sweep();
    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      walk_after_late_reports(trial, 300 + 40 * trial);
    end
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
  // Walk after late reports
  // ===========================================================================

  task watch_reports();
    forever begin
      @(posedge env.sys.i_clk);
      if (env.sys.rst_n && env.port_bus[PORT].report_valid === 1'b1 &&
          env.port_bus[PORT].report_ready === 1'b1) begin
        accepted.push_back(env.sys.edges_total);
      end
    end
  endtask

  // A report accepted in cycle t is written in t + 2 and lands in t + 3, so
  // one accepted in the cycle before the cutoff lands 2 cycles after it. The
  // occupancies stay below the allocation's peak tokens, so a walk that read
  // the word before the landing would change the grant.
  task walk_after_late_reports(int unsigned trial, int unsigned occupancy);
    longint cutoff_tick;
    longint last_tick;
    longint first_tick;
    longint expected  [$];
    string  label;

    label = $sformatf("demand landing: late reports %0d", trial);
    env.wait_position(PORT, LANDING_CUTOFF - 64);
    check(env.framers[PORT].report_queue.size() == 0, {label, ": reports still queued"});
    cutoff_tick = env.position_tick(PORT, LANDING_CUTOFF);
    last_tick   = cutoff_tick - LAST_OFFSET[trial];
    first_tick  = last_tick - SPACING[trial];
    accepted.delete();
    if (SPACING[trial] != 0) begin
      env.framers[PORT].queue_report(ALLOC, OCC_W'(occupancy / 2),
                                     TAG_W'(env.model.superframe(PORT)), first_tick);
      expected.push_back(first_tick);
    end
    env.framers[PORT].queue_report(ALLOC, OCC_W'(occupancy), TAG_W'(env.model.superframe(PORT)),
                                   last_tick);
    expected.push_back(last_tick);

    env.wait_position(PORT, LANDING_CUTOFF + 16);
    check(accepted == expected, $sformatf(
          "%s: reports accepted%s cycles before the cutoff, expected%s", label,
          ticks_before(accepted, cutoff_tick), ticks_before(expected, cutoff_tick)));
    env.wait_frames(PORT, 1);
  endtask

  function string ticks_before(longint ticks[$], longint cutoff_tick);
    ticks_before = "";
    foreach (ticks[i]) ticks_before = {ticks_before, $sformatf(" %0d", cutoff_tick - ticks[i])};
  endfunction

endclass
