// =============================================================================
// test_shadow_write_during_commit.svh : shadow writes refused while committing
// =============================================================================

class test_shadow_write_during_commit extends gdb_test_base;

  function new();
    super.new("test_shadow_write_during_commit");
    watchdog_cycles = 14 * FRAME_WORDS;
  endfunction

  virtual task body();
    commit_result_t result;
    gdb_port_setup  setup;
    bit             error;
    int unsigned    tries;
    int unsigned    refused;
    int unsigned    counted;
    window_entry_t  window;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, 8, 2, 200);
    setup.set_onu(20, 1, 50);
    spread_windows(0, 2, 0, 20, 32, 40);
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);

    // An overlapping window written between request and copy end must never
    // reach the active bank
    env.wait_position(0, 1000);
    env.regs.write(env.regs.port_base(0) + env.regs.COMMIT, 32'h1, error);
    check(!error, "commit request refused");
    env.regs.post_commit(0, env.apb.last_edge);
    window = setup.shadow.window[0];
    window.start = setup.shadow.window[1].start + 1;
    result = '{default: 0};
    tries = 0;
    refused = 0;
    forever begin
      commit_result_t status;
      env.regs.read_commit_status(0, status);
      if (status.state != COMMIT_BUSY) begin
        result = status;
        break;
      end
      env.regs.write(env.regs.port_base(0) + env.regs.WINDOW_TABLE, window[31:0], error);
      if (error) begin
        tries++;
        refused++;
      end else begin
        // Taken: legal only if the copy ended between the status read and the write
        env.regs.read_commit_status(0, status);
        if (status.state == COMMIT_BUSY) begin
          tries++;
          env.regs.wait_commit(0, result);
        end else begin
          result = status;
        end
        break;
      end
      repeat (50) @(posedge env.sys.i_clk);
    end
    check(result.state == COMMIT_DONE, $sformatf("commit state %0d after the writes", result.state
          ));
    check(refused == tries, $sformatf(
          "%0d of %0d shadow writes refused during the commit", refused, tries));
    env.regs.commit_passed(0);
    env.regs.read_event_count(0, env.regs.EVENT_REFUSED_WRITE, counted);
    check(counted == refused, $sformatf("%0d refused writes counted, %0d refused", counted, refused
          ));

    // After the copy the same write is taken and the shadow reads it back
    env.regs.write(env.regs.port_base(0) + env.regs.WINDOW_TABLE, window[31:0], error);
    check(!error, "shadow write refused after the copy");
    env.regs.write_window(0, 0);
    env.wait_frames(0, 3);
    check_lists(0, 3);
  endtask

endclass
