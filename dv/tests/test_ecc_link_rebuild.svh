// =============================================================================
// test_ecc_link_rebuild.svh : a bad link ends the walk and the lists rebuild
// =============================================================================

// Port 0 carries six ONUs of three allocations each under steady load. A
// double error goes into the link of the first allocation of an ONU list
// after the write-back, so the next walk reads it. The walk ends at that
// entry, the lists are rebuilt in ascending order, and every later list is
// compared with the model, which shows that the port keeps working.
//
// The rebuild writes the link of every allocation that is not the last of
// its ONU in the new lists. A scrub pass of the link RAM after the rebuild
// then counts the error only when the allocation became the last of its
// ONU, or was unlinked, and so kept its word. Such an error is taken out by
// the same flips.
class test_ecc_link_rebuild extends gdb_ecc_test_base;

  localparam int unsigned PORT = 0;

  function new();
    super.new("test_ecc_link_rebuild");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  virtual task body();
    bit present;

    reset_and_wait();
    check_reset_registers(present);
    if (!present) return;

    bring_up(PORT, 6, 3, 200);
    arm_lists(PORT);
    env.wait_frames(PORT, 2);
    bad_link();
    env.wait_frames(PORT, 3);
    check_lists(PORT, 6);
  endtask

  task bad_link();
    gdb_ref_port state;
    int unsigned alloc;
    int          onu;
    longint      rebuilds;
    bit          kept;
    longint      bound;

    // A list of two entries or more, after the write-back of this frame
    env.wait_position(PORT, deadline + 2000);
    state = env.model.port[PORT];
    onu   = -1;
    foreach (state.onu_ring[i]) begin
      if (state.alloc_ring[state.onu_ring[i]].size() >= 2) begin
        onu = state.onu_ring[i];
        break;
      end
    end
    if (onu < 0) begin
      fail("no ONU list of two entries to place a bad link in");
      return;
    end
    alloc = state.alloc_ring[onu][0];

    rebuilds = env.model.rebuilds;
    set_interval(FAST_INTERVAL, "bad link: slots");
    inject(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0, 3, 12, $sformatf(
           "bad link of allocation %0d, ONU %0d", alloc, onu));
    set_interval(0, "bad link: slots stopped");
    bound = env.sys.edge_now() + 2 * FRAME_WORDS;
    while (env.model.rebuilds == rebuilds && env.sys.edge_now() < bound) begin
      @(posedge env.sys.i_clk);
    end
    check(env.model.rebuilds > rebuilds, $sformatf(
          "bad link of allocation %0d: the link was written before the walk read it", alloc));
    kept = !state.linked[alloc] || last_of_onu(state, alloc);
    $display("[%0d] bad link of allocation %0d: the rebuild %s its word", env.sys.edges_total,
             alloc, kept ? "keeps" : "writes");
    check(kept == (ecc().stored(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0) != 0), $sformatf(
          "bad link of allocation %0d: the model %s the error, and the rebuild %s its word",
          alloc,
          kept ? "clears" : "keeps",
          kept ? "does not write" : "writes"
          ));
    env.wait_frames(PORT, 2);
    check_error_registers("bad link");
    check_irq_output("bad link");
    clear_errors("bad link");

    // A scrub pass finds the error only where the rebuild left it
    env.wait_position(PORT, deadline + 2000);
    set_interval(FAST_INTERVAL, "bad link: scrub pass");
    wait_scrub(gdb_ref_ecc::LINK_FIRST + PORT, alloc);
    check_error_registers(kept ? "bad link kept, scrubbed" : "bad link written, scrubbed");
    if (ecc().stored(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0) != 0) begin
      inject(gdb_ref_ecc::LINK_FIRST + PORT, alloc, 0, 3, 12, $sformatf(
             "bad link of allocation %0d taken out", alloc));
    end
    set_interval(0, "bad link: slots stopped");
    check(ecc().latent_errors() == 0, "bad link: the model holds an error at the end");
    clear_errors("bad link, scrubbed");
  endtask

  function bit last_of_onu(gdb_ref_port state, int unsigned alloc);
    int onu;
    onu = state.linked_onu[alloc];
    return state.alloc_ring[onu].size() != 0 &&
        state.alloc_ring[onu][state.alloc_ring[onu].size()-1] == alloc;
  endfunction

endclass
