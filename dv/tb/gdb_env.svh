// =============================================================================
// gdb_env.svh : top-level environment, built by every test
// =============================================================================

class gdb_env;

  virtual gdb_sys_if   sys;
  virtual gdb_apb_if   apb_bus;
  virtual gdb_hint_if  hint_bus;
  virtual gdb_port_if  port_bus         [NUM_PORTS];

  gdb_tally            tally;
  gdb_apb_driver       apb;
  gdb_reg_model        regs;
  gdb_port_setup       setups           [NUM_PORTS];
  gdb_onu_population   populations      [NUM_PORTS];
  gdb_framer           framers          [NUM_PORTS];
  gdb_burst_receiver   receivers        [NUM_PORTS];
  gdb_hint_source      hints;
  gdb_ref_model        model;
  gdb_check_invariants invariants;
  gdb_scoreboard       scoreboard;

  // Reports of every active allocation in every frame, this far into it
  bit                  report_each_frame[NUM_PORTS];
  int unsigned         report_offset                 = 200;

  function new(gdb_tally result, virtual gdb_sys_if sys_if, virtual gdb_apb_if apb_if,
               virtual gdb_hint_if hint_if, virtual gdb_port_if port_if[NUM_PORTS],
               int unsigned onus = ONUS_PER_PORT);
    tally    = result;
    sys      = sys_if;
    apb_bus  = apb_if;
    hint_bus = hint_if;
    foreach (port_if[p]) port_bus[p] = port_if[p];

    model = new(NUM_PORTS, FRAME_WORDS, ALLOCS_PER_PORT, onus);
    model.auto_publish = 0;
    invariants = new();
    scoreboard = new(sys, hint_bus, model, invariants, tally);
    apb = new(apb_bus, sys);
    hints = new(hint_bus, sys);

    foreach (port_bus[p]) begin
      setups[p]               = new(p);
      populations[p]          = new(p);
      framers[p]              = new(p, port_bus[p], sys, populations[p]);
      framers[p].phase        = 64 + p * 1000;
      receivers[p]            = new(p, port_bus[p], sys, framers[p], setups[p]);
      scoreboard.ports[p]     = port_bus[p];
      scoreboard.receivers[p] = receivers[p];
      scoreboard.framers[p]   = framers[p];
      hints.framers[p]        = framers[p];
      hints.setups[p]         = setups[p];
    end

    regs = new(apb, scoreboard, setups, tally);
  endfunction

  // Model threads, running until the test ends
  task start();
    fork
      scoreboard.run();
      hints.run();
    join_none
    foreach (framers[p]) begin
      automatic int unsigned port = p;
      framers[port].run();
      fork
        receivers[port].run();
        run_frame_reports(port);
      join_none
    end
  endtask

  task run_frame_reports(int unsigned port);
    longint done_frame;
    done_frame = -1;
    forever begin
      @(posedge sys.i_clk);
      if (report_each_frame[port] && sys.rst_n && framers[port].frame_start_tick != done_frame &&
          sys.edges_total >= framers[port].frame_start_tick + report_offset) begin
        done_frame = framers[port].frame_start_tick;
        seed_reports(port);
      end
    end
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Holds reset for the given number of edges. With an access at release
  // the setup phase of that APB transfer is driven in the first cycle after
  // reset ends.
  task reset(int unsigned cycles, bit access_at_release, bit access_write,
             logic [APB_ADDR_W-1:0] address, logic [31:0] write_data, output logic [31:0] read_data,
             output bit error, output int unsigned waits);
    @(posedge sys.i_clk);
    scoreboard.coverage.reset_seen(scoreboard.frame_phase(0), access_at_release);
    sys.rst_n <= 1'b0;
    foreach (setups[p]) setups[p].clear();
    repeat (cycles) @(posedge sys.i_clk);
    sys.rst_n <= 1'b1;
    read_data = '0;
    error = 0;
    waits = 0;
    if (access_at_release) begin
      apb.transfer(access_write, address, write_data, read_data, error, 4'hF, 1);
      waits = apb.last_wait_states;
    end
  endtask

  task reset_plain(int unsigned cycles = 8);
    logic        [31:0] unused_data;
    bit                 unused_error;
    int unsigned        unused_waits;
    reset(cycles, 0, 0, '0, '0, unused_data, unused_error, unused_waits);
  endtask

  // ===========================================================================
  // Waiting
  // ===========================================================================

  task wait_cycles(longint cycles);
    repeat (cycles) @(posedge sys.i_clk);
  endtask

  // Waits until the given number of frame syncs of a port have been driven
  task wait_frames(int unsigned port, int unsigned frames);
    longint target;
    target = framers[port].frames_started + frames;
    while (framers[port].frames_started < target) @(posedge sys.i_clk);
  endtask

  // Waits for the given number of lists on a port, or the number of frames
  task wait_lists(int unsigned port, int unsigned lists, int unsigned frames_most,
                  output bit arrived);
    longint target;
    longint frame_limit;
    target = scoreboard.lists_seen[port] + lists;
    frame_limit = framers[port].frames_started + frames_most;
    while (scoreboard.lists_seen[port] < target && framers[port].frames_started < frame_limit) begin
      @(posedge sys.i_clk);
    end
    arrived = scoreboard.lists_seen[port] >= target;
  endtask

  // Tick at which the given word position of the current frame is sampled
  function longint position_tick(int unsigned port, int unsigned position);
    return framers[port].frame_of(sys.edges_total) + 1 + position;
  endfunction

  task wait_position(int unsigned port, int unsigned position);
    longint target;
    target = position_tick(port, position);
    if (target <= sys.edges_total) target += framers[port].frame_words;
    while (sys.edges_total < target) @(posedge sys.i_clk);
  endtask

  // ===========================================================================
  // Commits
  // ===========================================================================

  // A commit walk takes up to 10,000 cycles and the swap waits for the next
  // frame start, or happens at once on a port without sync. Requests are
  // therefore kept out of the last 12,000 cycles before a frame sync, so the
  // swap lands at one frame start that does not depend on the walk length.
  task align_commit(int unsigned port);
    longint position;
    position = sys.edges_total - framers[port].frame_of(sys.edges_total) - 1;
    if (position < 200 || position > framers[port].frame_words - 12000) wait_position(port, 500);
  endtask

  task commit(int unsigned port, bit expect_pass, output commit_result_t result);
    align_commit(port);
    regs.commit(port, expect_pass, result);
  endtask

  // Tables written and committed, then the live state of every ONU
  task configure_port(int unsigned port, output commit_result_t result);
    regs.write_tables(port);
    align_commit(port);
    regs.commit(port, 1, result);
    if (result.refused) tally.fail($sformatf("port %0d: commit request refused", port));
    else if (!result.done) tally.fail($sformatf("port %0d: commit never completed", port));
    else if (!result.passed)
      tally.fail($sformatf(
                 "port %0d: commit rejected, code %0d entry %0d", port, result.code, result.entry));
    else tally.pass();
    regs.write_all_live(port);
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // One report for every active reporting allocation, tagged as if carried
  // in a burst of the frame now received.
  function void seed_reports(int unsigned port, int unsigned spacing = 1);
    logic   [TAG_W-1:0] tag;
    longint             due;
    tag = TAG_W'(model.superframe(port));
    due = sys.edges_total + 1;
    foreach (populations[port].active[a]) begin
      if (populations[port].active[a] && setups[port].active.sla[a].enable &&
          setups[port].active.sla[a].reporting &&
          populations[port].behaviour[setups[port].active.sla[a].onu] != ONU_SILENT) begin
        framers[port].queue_report(a, populations[port].occupancy(a), tag, due);
        due += spacing;
      end
    end
  endfunction

endclass
