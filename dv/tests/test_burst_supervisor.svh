// =============================================================================
// test_burst_supervisor.svh : lost, late and rogue bursts counted
// =============================================================================

class test_burst_supervisor extends gdb_test_base;

  localparam int unsigned EVENT_LOST = 8;
  localparam int unsigned EVENT_LATE = 9;
  localparam int unsigned EVENT_ROGUE = 10;
  localparam int unsigned ONUS = 16;

  int unsigned frames = 4;

  function new();
    super.new("test_burst_supervisor");
    watchdog_cycles = 20 * FRAME_WORDS;
  endfunction

  task read_counts(output int unsigned lost, output int unsigned late, output int unsigned rogue,
                   output int unsigned errors);
    env.regs.read_event_count(0, EVENT_LOST, lost);
    env.regs.read_event_count(0, EVENT_LATE, late);
    env.regs.read_event_count(0, EVENT_ROGUE, rogue);
    env.regs.read_event_count(0, env.regs.EVENT_EVENT_ERROR, errors);
  endtask

  // Word 0 of an ONU's supervisor entry, cleared by the read
  task read_onu(int unsigned onu, output int unsigned lost, output int unsigned late);
    logic [31:0] data;
    env.regs.read_ok(env.regs.port_base(0) + env.regs.SUPERVISOR_WINDOW + APB_ADDR_W'(8 * onu),
                     data);
    lost = data[15:0];
    late = data[31:16];
  endtask

  virtual task body();
    int unsigned lost;
    int unsigned late;
    int unsigned rogue;
    int unsigned errors;
    int unsigned onu_lost;
    int unsigned onu_late;

    reset_and_wait();
    env.populations[0].rogue_pct = 20;
    env.receivers[0].rogue_pct = 0;
    bring_up(0, ONUS, 2, 300);
    arm_lists(0);

    // Bursts as granted count nothing
    env.wait_frames(0, 2);
    read_counts(lost, late, rogue, errors);
    for (int unsigned o = 0; o < ONUS; o++) read_onu(o, onu_lost, onu_late);
    env.wait_frames(0, 2);
    read_counts(lost, late, rogue, errors);
    check(lost == 0 && late == 0 && rogue == 0 && errors == 0,
          $sformatf("bursts as granted counted lost %0d late %0d rogue %0d errors %0d", lost, late,
                    rogue, errors));

    // Lost bursts, starts 20 words late against a tolerance of 8, and
    // energy after the last burst, for a few frames
    env.receivers[0].clear_counts();
    env.receivers[0].loss_pct = 10;
    env.receivers[0].late_pct = 10;
    env.receivers[0].late_words = 20;
    env.receivers[0].rogue_pct = 50;
    env.wait_frames(0, frames);
    env.receivers[0].loss_pct = 0;
    env.receivers[0].late_pct = 0;
    env.receivers[0].rogue_pct = 0;

    // Every affected frame is closed at the cutoff of the frame after it
    env.wait_frames(0, 3);
    read_counts(lost, late, rogue, errors);
    check(lost == env.receivers[0].bursts_lost,
          $sformatf("%0d lost bursts counted, %0d lost", lost, env.receivers[0].bursts_lost));
    check(late == env.receivers[0].bursts_late,
          $sformatf("%0d late bursts counted, %0d late", late, env.receivers[0].bursts_late));
    check(rogue == env.receivers[0].idle_energy_sent,
          $sformatf("%0d rogue events counted, %0d sent", rogue, env.receivers[0].idle_energy_sent));
    check(errors == 0, $sformatf("%0d burst-event errors", errors));
    for (int unsigned o = 0; o < ONUS; o++) begin
      read_onu(o, onu_lost, onu_late);
      check(onu_lost == env.receivers[0].lost_per_onu[o] &&
            onu_late == env.receivers[0].late_per_onu[o],
            $sformatf("ONU %0d: lost %0d late %0d counted, %0d and %0d sent", o, onu_lost, onu_late,
                      env.receivers[0].lost_per_onu[o], env.receivers[0].late_per_onu[o]));
    end
    check(env.receivers[0].bursts_lost != 0 && env.receivers[0].bursts_late != 0,
          "no burst was made lost or late");
    check_lists(0, frames + 6);
  endtask

endclass
