// =============================================================================
// test_ecc_link_writes.svh : link words that a rotation and a rebuild write
// =============================================================================

// Port 0 runs at overload with an assured rate on the first allocation of
// each ONU alone, so the others are extra-only, some of them are left out,
// and the walk's rotation names the first of them.
//
// In a frame whose rotation goes to an allocation that is not the first
// kept entry of its ONU, a single flip is placed in the link of that ONU's
// tail after the walk, while the testbench holds the solver's records. The
// tail's link is not read until the rotation, which writes it with the old
// head. The next walk reads it as the link of an entry that is no longer
// last, so a word left unwritten would be counted there.
//
// Then a double error goes into the link of the highest allocation of an
// ONU whose list does not end with it. The walk ends there and the lists
// are rebuilt in ascending order, so the allocation becomes the last of
// its ONU and the rebuild leaves its word as it was. A scrub pass of the
// link RAM then counts the error, and the same flips take it out.
//
// The error registers are compared with the model after each step, and
// every list all along.
class test_ecc_link_writes extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;
  localparam int unsigned ONUS = 120;
  localparam int unsigned HOLD_CYCLES = 3000;
  localparam int unsigned WALK_CYCLES = 1500;
  localparam int unsigned FRAMES_MOST = 6;

  function new();
    super.new("test_ecc_link_writes");
    watchdog_cycles = (FRAMES_MOST + 12) * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    bit             present;
    bit             placed;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;
    set_interval(0, "rotation link: slots stopped");

    setup = env.setups[PORT];
    standard_settings(PORT);
    standard_population(PORT, ONUS, ALLOCS_PER_PORT / ONUS_PER_PORT, 2000);
    for (int unsigned a = 0; a < setup.allocs_used; a++) begin
      if (a % 4 != 0) setup.shadow.sla[a].assured_rate = 0;
    end
    env.configure_port(PORT, result);
    env.report_each_frame[PORT] = 1;
    arm_lists(PORT);

    placed = 0;
    for (int unsigned f = 0; f < FRAMES_MOST && !placed; f++) frame_with_rotation(placed);
    check(placed, $sformatf(
          "rotation link: no rotation into a list in %0d frames, so no flip was placed", FRAMES_MOST
          ));
    if (!placed) return;

    // The next walk reads the old tail's link
    env.wait_position(PORT, cutoff);
    env.wait_cycles(WALK_CYCLES);
    wait_model_settled();
    check_error_registers("rotation link: walk after the rotation");
    check(ecc().latent_errors() == 0, $sformatf(
          "rotation link: the model holds %0d errors after the rotation", ecc().latent_errors()));
    kept_link();
    env.wait_frames(PORT, 2);
    check_lists(PORT, 4);
  endtask

  // ===========================================================================
  // A link that the rebuild keeps
  // ===========================================================================

  task kept_link();
    gdb_ref_port state;
    int unsigned alloc;
    int          onu;
    longint      rebuilds;
    longint      bound;
    bit          kept;

    env.wait_position(PORT, deadline + 1000);
    state = env.model.port[PORT];
    onu   = -1;
    foreach (state.onu_ring[i]) begin
      int unsigned list[$];
      int unsigned highest[$];
      list = state.alloc_ring[state.onu_ring[i]];
      highest = list.max();
      if (list.size() >= 2 && list[list.size()-1] != highest[0]) begin
        onu   = state.onu_ring[i];
        alloc = highest[0];
        break;
      end
    end
    if (onu < 0) begin
      fail("kept link: no ONU list that does not end with its highest allocation");
      return;
    end

    $display("[%0d] kept link: allocation %0d of ONU %0d, list %p", env.sys.edges_total, alloc,
             onu, state.alloc_ring[onu]);
    rebuilds = env.model.rebuilds;
    set_interval(FAST_INTERVAL, "kept link: slots");
    inject(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0, 2, 11, $sformatf(
           "kept link: bad link of allocation %0d, ONU %0d", alloc, onu));
    set_interval(0, "kept link: slots stopped");
    bound = env.sys.edge_now() + 2 * FRAME_WORDS;
    while (env.model.rebuilds == rebuilds && env.sys.edge_now() < bound) begin
      @(posedge env.sys.i_clk);
    end
    check(env.model.rebuilds > rebuilds, $sformatf(
          "kept link: no rebuild after the bad link of allocation %0d", alloc));
    kept = !state.linked[alloc] || (state.alloc_ring[onu].size() != 0 &&
        state.alloc_ring[onu][state.alloc_ring[onu].size()-1] == alloc);
    check(kept, $sformatf(
          "kept link: allocation %0d is linked behind another of ONU %0d after the rebuild",
          alloc,
          onu
          ));
    check(ecc().stored(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0) != 0, $sformatf(
          "kept link: the model wrote the link of allocation %0d in the rebuild", alloc));

    env.wait_position(PORT, deadline + 1000);
    check_error_registers("kept link: after the rebuild");
    clear_errors("kept link: after the rebuild");
    set_interval(FAST_INTERVAL, "kept link: scrub pass");
    wait_scrub(gdb_ref_ecc::LINK_FIRST + PORT, alloc);
    check_error_registers("kept link: scrubbed");
    if (ecc().stored(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0) != 0) begin
      inject(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0, 2, 11, $sformatf(
             "kept link: bad link of allocation %0d taken out", alloc));
    end
    set_interval(0, "kept link: slots stopped");
    check(ecc().latent_errors() == 0, "kept link: the model holds an error at the end");
    clear_errors("kept link");
  endtask

  // Holds the records of one solve, and places the flip when its rotation
  // goes into a list
  task frame_with_rotation(output bit placed);
    int unsigned tail;
    placed = 0;
    fork
      stall_solve(PORT, HOLD_CYCLES);
      begin
        gdb_ref_port  state;
        gdb_ref_solve solver;
        int unsigned  onu;
        env.wait_position(PORT, cutoff);
        env.wait_cycles(WALK_CYCLES);
        state = env.model.port[PORT];
        if (env.model.build[PORT] != null && !env.model.build[PORT].written_back) begin
          solver = env.model.build[PORT].solver;
          onu = solver.left_out_onu;
          if (solver.left_out && state.linked[solver.left_out_alloc] &&
              state.linked_onu[solver.left_out_alloc] == int'(onu) &&
              state.alloc_ring[onu].size() > 1 &&
              state.alloc_ring[onu][0] != solver.left_out_alloc) begin
            tail = state.alloc_ring[onu][state.alloc_ring[onu].size()-1];
            $display("[%0d] rotation link: rotation to allocation %0d of ONU %0d, tail %0d",
                     env.sys.edges_total, solver.left_out_alloc, onu, tail);
            set_interval(FAST_INTERVAL, "rotation link: slots");
            inject(gdb_ref_ecc::LINK_FIRST + PORT, tail, 0, 6, -1, $sformatf(
                   "rotation link: flip in the link of tail %0d", tail));
            set_interval(0, "rotation link: slots stopped");
            check(!env.model.build[PORT].written_back,
                  "rotation link: the model applied the rotation before the flip landed");
            check(ecc().stored(gdb_ref_ecc::LINK_FIRST + PORT, tail, 0) != 0,
                  "rotation link: the flip is not in the model before the rotation");
            placed = 1;
          end
        end
      end
    join
    env.wait_position(PORT, deadline + 1000);
    if (placed) begin
      check(ecc().stored(gdb_ref_ecc::LINK_FIRST + PORT, tail, 0) == 0, $sformatf(
            "rotation link: the model did not write the link of tail %0d", tail));
      check_error_registers("rotation link: after the rotation");
    end
  endtask

endclass
