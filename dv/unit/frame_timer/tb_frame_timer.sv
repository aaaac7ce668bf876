// =============================================================================
// tb_frame_timer.sv : frame timer unit test against a reference model
// =============================================================================

// =============================================================================
// Reference model
// =============================================================================

class frame_timer_model;

  int unsigned frame_words;
  int unsigned loss_frames;

  bit          previous_sync;
  bit          in_sync;
  int unsigned position;
  int unsigned count;
  int unsigned frames_without_pulse;

  bit          frame_start;
  bit          cutoff;
  bit          deadline;
  bit          sync_error;
  bit          sync_loss;

  int unsigned acquisitions;
  int unsigned errors;
  int unsigned losses;
  int unsigned count_wraps;

  function new(int unsigned frame_words, int unsigned loss_frames);
    this.frame_words = frame_words;
    this.loss_frames = loss_frames;
    reset();
  endfunction

  function void reset();
    previous_sync        = 0;
    in_sync              = 0;
    position             = 0;
    count                = 0;
    frames_without_pulse = 0;
    frame_start          = 0;
    cutoff               = 0;
    deadline             = 0;
    sync_error           = 0;
    sync_loss            = 0;
  endfunction

  function void start_frame();
    frame_start = 1;
    count       = (count + 1) % 65536;
    if (count == 0) count_wraps++;
  endfunction

  // One clock edge with the inputs seen at that edge
  function void clock(bit sync, bit enable, int unsigned cutoff_at, int unsigned deadline_at);
    bit pulse;
    bit pulse_due;

    pulse         = sync && !previous_sync;
    previous_sync = sync;
    frame_start   = 0;
    sync_error    = 0;
    sync_loss     = 0;

    if (!enable) begin
      in_sync              = 0;
      position             = 0;
      frames_without_pulse = 0;
    end else if (!in_sync) begin
      position = (position + 1) % frame_words;
      if (pulse) begin
        in_sync  = 1;
        position = 0;
        acquisitions++;
        start_frame();
      end
    end else begin
      pulse_due = (position == frame_words - 1);
      position  = (position + 1) % frame_words;
      if (pulse_due) begin
        if (pulse) begin
          frames_without_pulse = 0;
          start_frame();
        end else begin
          frames_without_pulse++;
          sync_error = 1;
          if (frames_without_pulse >= loss_frames) begin
            in_sync              = 0;
            sync_loss            = 1;
            frames_without_pulse = 0;
            losses++;
          end else begin
            start_frame();
          end
        end
      end else if (pulse) begin
        sync_error = 1;
      end
    end

    if (sync_error) errors++;
    cutoff   = in_sync && (position == cutoff_at);
    deadline = in_sync && (position == deadline_at);
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

module tb_frame_timer;

  import gdb_pkg::*;

  localparam int unsigned NUM_DUTS = 3;
  localparam int unsigned SMALL = 0;
  localparam int unsigned TINY = 1;
  localparam int unsigned FULL = 2;
  localparam int unsigned SMALL_FRAME = 100;
  localparam int unsigned TINY_FRAME = 4;
  localparam int unsigned LOSS_FRAMES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  logic                            clk;
  logic                            rst_n;
  logic             [NUM_DUTS-1:0] frame_sync;
  logic             [NUM_DUTS-1:0] enable;
  logic             [  WORD_W-1:0] cutoff     [NUM_DUTS];
  logic             [  WORD_W-1:0] deadline   [NUM_DUTS];
  frame_status_t                   status     [NUM_DUTS];
  logic             [NUM_DUTS-1:0] sync_error;
  logic             [NUM_DUTS-1:0] sync_loss;

  frame_timer_model                model      [NUM_DUTS];
  int unsigned                     frame_words[NUM_DUTS];
  int unsigned                     passed;
  int unsigned                     failed;
  int unsigned                     cycle;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  gdb_frame_timer #(
      .FRAME_WORDS     (SMALL_FRAME),
      .SYNC_LOSS_FRAMES(LOSS_FRAMES)
  ) u_small (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_frame_sync(frame_sync[SMALL]),
      .i_enable    (enable[SMALL]),
      .i_cutoff    (cutoff[SMALL]),
      .i_deadline  (deadline[SMALL]),
      .o_status    (status[SMALL]),
      .o_sync_error(sync_error[SMALL]),
      .o_sync_loss (sync_loss[SMALL])
  );

  gdb_frame_timer #(
      .FRAME_WORDS     (TINY_FRAME),
      .SYNC_LOSS_FRAMES(LOSS_FRAMES)
  ) u_tiny (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_frame_sync(frame_sync[TINY]),
      .i_enable    (enable[TINY]),
      .i_cutoff    (cutoff[TINY]),
      .i_deadline  (deadline[TINY]),
      .o_status    (status[TINY]),
      .o_sync_error(sync_error[TINY]),
      .o_sync_loss (sync_loss[TINY])
  );

  gdb_frame_timer u_full (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_frame_sync(frame_sync[FULL]),
      .i_enable    (enable[FULL]),
      .i_cutoff    (cutoff[FULL]),
      .i_deadline  (deadline[FULL]),
      .o_status    (status[FULL]),
      .o_sync_error(sync_error[FULL]),
      .o_sync_loss (sync_loss[FULL])
  );

  // ===========================================================================
  // Clock, model and checker
  // ===========================================================================

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    frame_words[SMALL] = SMALL_FRAME;
    frame_words[TINY]  = TINY_FRAME;
    frame_words[FULL]  = FRAME_WORDS;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      model[dut] = new(frame_words[dut], LOSS_FRAMES);
    end
  end

  // The model takes the same inputs as the devices at every rising edge.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      if (!rst_n) begin
        model[dut].reset();
      end else begin
        model[dut].clock(frame_sync[dut], enable[dut], 32'(cutoff[dut]), 32'(deadline[dut]));
      end
    end
  end

  function automatic void check(int dut);
    frame_timer_model expected;
    bit               match;

    expected = model[dut];
    match = (status[dut].frame_start == expected.frame_start)
        && (status[dut].cutoff == expected.cutoff)
        && (status[dut].deadline == expected.deadline)
        && (status[dut].in_sync == expected.in_sync)
        && (32'(status[dut].position) == expected.position)
        && (32'(status[dut].count) == expected.count)
        && (sync_error[dut] == expected.sync_error)
        && (sync_loss[dut] == expected.sync_loss);
    if (match) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) begin
        $display("mismatch dut %0d cycle %0d: start %b/%b cutoff %b/%b deadline %b/%b sync %b/%b",
                 dut, cycle, status[dut].frame_start, expected.frame_start, status[dut].cutoff,
                 expected.cutoff, status[dut].deadline, expected.deadline, status[dut].in_sync,
                 expected.in_sync);
        $display("  position %0d/%0d count %0d/%0d error %b/%b loss %b/%b", status[dut].position,
                 expected.position, status[dut].count, expected.count, sync_error[dut],
                 expected.sync_error, sync_loss[dut], expected.sync_loss);
      end
    end
  endfunction

  // Compare at the falling edge, then drive the next inputs.
  task automatic step();
    @(negedge clk);
    if (rst_n) begin
      for (int dut = 0; dut < NUM_DUTS; dut++) begin
        check(dut);
      end
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // Cycles until the model's position reads the last word of its frame
  function automatic int unsigned cycles_to_frame_end(int dut);
    return (frame_words[dut] - 1 - model[dut].position) % frame_words[dut];
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      frame_sync = '0;
      step();
    end
  endtask

  task automatic pulse(int dut, int unsigned width);
    frame_sync[dut] = 1'b1;
    repeat (width) step();
    frame_sync[dut] = 1'b0;
  endtask

  // Runs whole frames of one device with its pulse in place
  task automatic run_frames(int dut, int unsigned frames, bit with_pulse);
    repeat (frames) begin
      idle(cycles_to_frame_end(dut));
      if (with_pulse) pulse(dut, 1);
      else idle(1);
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic expect_true(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("check failed: %s", what);
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic directed_small();
    int unsigned errors_before;
    int unsigned losses_before;

    cutoff[SMALL]   = 16'd30;
    deadline[SMALL] = 16'd70;

    // Disabled port ignores pulses
    idle(7);
    pulse(SMALL, 1);
    idle(20);
    expect_true(model[SMALL].errors == 0 && !model[SMALL].in_sync, "disabled port ignores sync");

    // Acquisition and frames in place
    enable[SMALL] = 1'b1;
    idle(13);
    pulse(SMALL, 1);
    run_frames(SMALL, 5, 1'b1);
    expect_true(model[SMALL].in_sync && model[SMALL].count == 6, "acquired and counted");

    // Misplaced pulse is counted and ignored
    idle(40);
    errors_before = model[SMALL].errors;
    pulse(SMALL, 1);
    run_frames(SMALL, 2, 1'b1);
    expect_true(model[SMALL].errors == errors_before + 1 && model[SMALL].in_sync,
                "misplaced pulse counted");

    // A long pulse counts once
    idle(cycles_to_frame_end(SMALL));
    errors_before = model[SMALL].errors;
    pulse(SMALL, 5);
    run_frames(SMALL, 1, 1'b1);
    expect_true(model[SMALL].errors == errors_before, "long pulse counts once");

    // Three missing pulses run on the flywheel
    losses_before = model[SMALL].losses;
    run_frames(SMALL, 3, 1'b0);
    run_frames(SMALL, 2, 1'b1);
    expect_true(model[SMALL].losses == losses_before && model[SMALL].in_sync, "flywheel frames");

    // The fourth missing pulse loses sync, and any pulse acquires again
    run_frames(SMALL, 4, 1'b0);
    expect_true(model[SMALL].losses == losses_before + 1 && !model[SMALL].in_sync,
                "sync lost after four frames");
    idle(37);
    pulse(SMALL, 1);
    run_frames(SMALL, 3, 1'b1);
    expect_true(model[SMALL].in_sync, "acquired after loss");

    // A framer whose frame moved is followed through a loss
    losses_before = model[SMALL].losses;
    idle(17);
    repeat (8) begin
      pulse(SMALL, 1);
      idle(SMALL_FRAME - 1);
    end
    expect_true(model[SMALL].losses == losses_before + 1 && model[SMALL].in_sync,
                "moved frame followed");

    // Cutoff and deadline in one cycle, and outside the frame
    cutoff[SMALL]   = 16'd50;
    deadline[SMALL] = 16'd50;
    run_frames(SMALL, 2, 1'b1);
    cutoff[SMALL]   = 16'(SMALL_FRAME);
    deadline[SMALL] = 16'd99;
    run_frames(SMALL, 2, 1'b1);
    cutoff[SMALL]   = 16'd1;
    deadline[SMALL] = 16'd0;
    run_frames(SMALL, 2, 1'b1);

    // Disable in mid-frame and enable again
    idle(25);
    enable[SMALL] = 1'b0;
    idle(150);
    pulse(SMALL, 1);
    enable[SMALL] = 1'b1;
    idle(33);
    pulse(SMALL, 1);
    run_frames(SMALL, 2, 1'b1);
  endtask

  task automatic random_small(int unsigned frames);
    int unsigned choice;

    for (int unsigned frame = 0; frame < frames; frame++) begin
      if ($urandom_range(0, 9) == 0) begin
        cutoff[SMALL]   = 16'($urandom_range(0, SMALL_FRAME));
        deadline[SMALL] = 16'($urandom_range(0, SMALL_FRAME));
      end
      if ($urandom_range(0, 49) == 0) enable[SMALL] = !enable[SMALL];

      // Mostly in place, sometimes missing, early, late or doubled
      choice = $urandom_range(0, 19);
      if (choice < 13) begin
        run_frames(SMALL, 1, 1'b1);
      end else if (choice < 15) begin
        run_frames(SMALL, 1, 1'b0);
      end else if (choice < 18) begin
        idle($urandom_range(0, SMALL_FRAME - 1));
        pulse(SMALL, $urandom_range(1, 3));
      end else begin
        run_frames(SMALL, 1, 1'b1);
        idle($urandom_range(0, 5));
        pulse(SMALL, 1);
      end
    end
  endtask

  task automatic long_run();
    int unsigned frames_full;

    // The tiny frame wraps the 16-bit count twice, while the full frame runs
    // with one misplaced pulse and one missing pulse.
    enable[TINY]   = 1'b1;
    enable[FULL]   = 1'b1;
    cutoff[TINY]   = 16'd2;
    deadline[TINY] = 16'd3;
    cutoff[FULL]   = 16'd20000;
    deadline[FULL] = 16'd30000;
    idle(3);
    frame_sync[TINY] = 1'b1;
    frame_sync[FULL] = 1'b1;
    step();
    frame_sync  = '0;
    frames_full = 0;
    for (int unsigned tick = 0; tick < 14 * FRAME_WORDS; tick++) begin
      frame_sync = '0;
      if (model[TINY].in_sync && cycles_to_frame_end(TINY) == 0) frame_sync[TINY] = 1'b1;
      if (cycles_to_frame_end(FULL) == 0) begin
        frames_full++;
        if (frames_full != 2) frame_sync[FULL] = 1'b1;
      end
      if (tick == 12345) frame_sync[FULL] = 1'b1;
      step();
    end
    frame_sync = '0;
    expect_true(model[TINY].count_wraps >= 2, "superframe count wrapped");
    expect_true(model[FULL].in_sync && model[FULL].errors == 2, "full-size frame checked");
  endtask

  task automatic reset_in_traffic();
    // Reset with every device running, and a pulse in the first cycle after
    enable = '1;
    run_frames(SMALL, 1, 1'b1);
    idle(11);
    do_reset(3);
    frame_sync = '1;
    step();
    frame_sync = '0;
    run_frames(SMALL, 3, 1'b1);
    expect_true(model[SMALL].in_sync && model[SMALL].count == 4,
                "acquired in first cycle after reset");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    passed     = 0;
    failed     = 0;
    cycle      = 0;
    rst_n      = 1'b0;
    frame_sync = '0;
    enable     = '0;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      cutoff[dut]   = '0;
      deadline[dut] = '0;
    end

    do_reset(4);
    directed_small();
    random_small(400);
    enable[SMALL] = 1'b1;
    long_run();
    reset_in_traffic();
    expect_true(model[SMALL].losses >= 2 && model[SMALL].acquisitions >= 4,
                "scenarios reached loss and acquisition");

    $display("tb_frame_timer: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_frame_timer: failures");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_frame_timer: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_frame_timer: watchdog time-out");
  end

endmodule
