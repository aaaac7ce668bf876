// =============================================================================
// tb_discovery.sv : discovery unit test against a reference model
// =============================================================================

// =============================================================================
// Reference model of one port
// =============================================================================

class discovery_model;

  localparam int QUEUE_DEPTH = 8;

  typedef enum int {
    OUTCOME_NONE         = 0,
    OUTCOME_DONE         = 1,
    OUTCOME_OUT_OF_RANGE = 2,
    OUTCOME_TIMEOUT      = 3
  } outcome_e;

  int unsigned counter;
  int unsigned queue            [$];
  bit          serial_open;
  bit          ranging_open;
  int unsigned ranging_onu;
  bit          taken;

  bit          in_progress;
  int unsigned onu;
  bit          received;
  int unsigned delay;
  int unsigned frames_left;
  int unsigned published_frames;

  // Expected outcomes in order: outcome, ONU, shown delay
  int unsigned outcome_kind     [$];
  int unsigned outcome_onu      [$];
  int unsigned outcome_delay    [$];
  int unsigned errors;

  // Time-outs after a commit changed T
  int unsigned changed_timeouts;

  function new();
    reset();
  endfunction

  function void reset();
    counter          = 0;
    queue            = {};
    serial_open      = 0;
    ranging_open     = 0;
    ranging_onu      = 0;
    taken            = 0;
    in_progress      = 0;
    onu              = 0;
    received         = 0;
    delay            = 0;
    frames_left      = 0;
    published_frames = 0;
    changed_timeouts = 0;
    outcome_kind     = {};
    outcome_onu      = {};
    outcome_delay    = {};
    errors           = 0;
  endfunction

  function bit command_ready();
    return queue.size() < QUEUE_DEPTH;
  endfunction

  function bit live_valid(int unsigned limit);
    return in_progress && received && (delay <= limit);
  endfunction

  function int unsigned shown(int unsigned value);
    return (value > 131071) ? 131071 : value;
  endfunction

  // One clock edge, with the inputs held during the cycle before it
  function void clock(bit frame_start, bit cutoff, bit deadline, int unsigned period,
                      int unsigned timeout, int unsigned limit, bit fallback, bit event_valid,
                      int unsigned event_onu, int unsigned event_delay, bit live_ready);
    bit          was_in_progress;
    bit          was_received;
    bit          match;
    bit          take;
    bit          discovery;
    int unsigned head;

    was_in_progress = in_progress;
    was_received    = received;
    head            = (queue.size() > 0) ? queue[0] : 0;
    take            = 0;

    // Schedule
    if (cutoff) begin
      discovery = (period != 0) && (counter == 0);
      if (period == 0) counter = 0;
      else counter = (counter + 1 < period) ? counter + 1 : 0;
      take         = discovery && !was_in_progress && (queue.size() > 0);
      serial_open  = discovery;
      ranging_open = take;
      if (take) ranging_onu = head;
    end

    // Results
    match = event_valid && was_in_progress && !was_received && (event_onu == onu);
    if (event_valid && !match) errors++;

    if (deadline && taken && !fallback) begin
      void'(queue.pop_front());
      in_progress      = 1;
      onu              = ranging_onu;
      received         = 0;
      frames_left      = (timeout == 0) ? 1 : timeout;
      published_frames = frames_left;
    end else if (was_in_progress && was_received && live_ready) begin
      if (delay <= limit) begin
        outcome_kind.push_back(OUTCOME_DONE);
      end else begin
        outcome_kind.push_back(OUTCOME_OUT_OF_RANGE);
      end
      outcome_onu.push_back(onu);
      outcome_delay.push_back(shown(delay));
      in_progress = 0;
      received    = 0;
    end else if (frame_start && was_in_progress && !was_received && !match
                 && (frames_left == 0)) begin
      outcome_kind.push_back(OUTCOME_TIMEOUT);
      if (((timeout == 0) ? 1 : timeout) != published_frames) changed_timeouts++;
      outcome_onu.push_back(onu);
      outcome_delay.push_back(0);
      in_progress = 0;
    end else begin
      if (match) begin
        received = 1;
        delay    = event_delay;
      end
      if (frame_start && was_in_progress && !was_received && !match) frames_left--;
    end

    if (cutoff) taken = take;
    else if (deadline) taken = 0;
  endfunction

  // The push is applied after the edge logic so that a command written in a
  // cutoff cycle is not taken by it.
  function void push(bit command_valid, bit ready_before, int unsigned command_onu);
    if (command_valid && ready_before) queue.push_back(command_onu);
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

module tb_discovery;

  import gdb_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned FRAME = 240;
  localparam int unsigned FRAMES = 400;

  logic                                      clk;
  logic                                      rst_n;
  frame_status_t [PORTS-1:0]                 frame_status;
  port_cfg_t     [PORTS-1:0]                 port_cfg;
  logic          [PORTS-1:0][     EQD_W-1:0] eqd_limit;
  logic          [PORTS-1:0]                 command_valid;
  logic          [PORTS-1:0]                 command_ready;
  logic          [ONU_W-1:0]                 command_onu;
  logic          [PORTS-1:0]                 fallback_event;
  logic          [PORTS-1:0]                 serial_open;
  logic          [PORTS-1:0]                 ranging_open;
  logic          [PORTS-1:0][     ONU_W-1:0] ranging_onu;
  logic          [PORTS-1:0]                 event_valid;
  logic          [PORTS-1:0]                 event_ready;
  burst_event_t  [PORTS-1:0]                 event_word;
  logic          [PORTS-1:0]                 live_valid;
  logic          [PORTS-1:0]                 live_ready;
  logic          [PORTS-1:0][     ONU_W-1:0] live_onu;
  logic          [PORTS-1:0][     EQD_W-1:0] live_eqd;
  logic          [PORTS-1:0]                 live_ranged;
  logic          [PORTS-1:0][APB_DATA_W-1:0] result;
  logic          [PORTS-1:0]                 ranging_done;
  logic          [PORTS-1:0]                 ranging_failed;
  logic          [PORTS-1:0]                 event_error;

  gdb_discovery #(
      .PORTS(PORTS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_frame_status  (frame_status),
      .i_port_cfg      (port_cfg),
      .i_eqd_limit     (eqd_limit),
      .i_command_valid (command_valid),
      .o_command_ready (command_ready),
      .i_command_onu   (command_onu),
      .i_fallback_event(fallback_event),
      .o_serial_open   (serial_open),
      .o_ranging_open  (ranging_open),
      .o_ranging_onu   (ranging_onu),
      .i_event_valid   (event_valid),
      .o_event_ready   (event_ready),
      .i_event         (event_word),
      .o_live_valid    (live_valid),
      .i_live_ready    (live_ready),
      .o_live_onu      (live_onu),
      .o_live_eqd      (live_eqd),
      .o_live_ranged   (live_ranged),
      .o_result        (result),
      .o_ranging_done  (ranging_done),
      .o_ranging_failed(ranging_failed),
      .o_event_error   (event_error)
  );

  // ===========================================================================
  // Stimulus state
  // ===========================================================================

  discovery_model model            [PORTS];
  int unsigned    passed;
  int unsigned    failed;
  int unsigned    position         [PORTS];
  int unsigned    cutoff_at        [PORTS];
  int unsigned    deadline_at      [PORTS];
  int unsigned    solve_end        [PORTS];
  bit             in_sync          [PORTS];
  int unsigned    count            [PORTS];
  int unsigned    outcomes_seen    [PORTS];
  int unsigned    timeouts_seen;
  int unsigned    changed_timeouts;
  int unsigned    ranges_seen;
  int unsigned    dones_seen;
  int unsigned    fallbacks_seen;
  int unsigned    refusals_seen;
  bit             random_traffic;
  int unsigned    event_percent;
  int unsigned    command_percent;
  int unsigned    fallback_percent;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_discovery: FAIL at %0t: %s", $time, what);
    end
  endtask

  // ===========================================================================
  // Frame timing of each port
  // ===========================================================================

  function automatic void drive_timing(int port);
    frame_status[port]          = '0;
    frame_status[port].in_sync  = in_sync[port];
    frame_status[port].position = WORD_W'(position[port]);
    frame_status[port].count    = SFC_W'(count[port]);
    if (in_sync[port]) begin
      frame_status[port].frame_start = (position[port] == 0);
      frame_status[port].cutoff      = (position[port] == cutoff_at[port]);
      frame_status[port].deadline    = (position[port] == deadline_at[port]);
    end
  endfunction

  // ===========================================================================
  // Model step and checks, at the falling edge
  // ===========================================================================

  // The inputs of the last rising edge are still applied here, so the model
  // replays that edge before the next inputs are driven.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        bit ready_before;
        ready_before = model[port].command_ready();
        if (command_valid[port] && !ready_before) refusals_seen++;
        model[port].clock(frame_status[port].frame_start, frame_status[port].cutoff,
                          frame_status[port].deadline, port_cfg[port].discovery_period,
                          port_cfg[port].ranging_timeout, eqd_limit[port], fallback_event[port],
                          event_valid[port], event_word[port].onu, event_word[port].value_b,
                          live_ready[port]);
        model[port].push(command_valid[port], ready_before, command_onu);
        if (frame_status[port].deadline && fallback_event[port]) fallbacks_seen++;
      end
    end
  end

  // Outputs after the edge, compared at the rising edge that follows, before
  // the design moves again.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        check(command_ready[port] == model[port].command_ready(), $sformatf(
              "command ready of port %0d", port));
        check(serial_open[port] == model[port].serial_open, $sformatf(
              "serial window flag of port %0d", port));
        check(ranging_open[port] == model[port].ranging_open, $sformatf(
              "ranging window flag of port %0d", port));
        if (ranging_open[port]) begin
          check(ranging_onu[port] == ONU_W'(model[port].ranging_onu), $sformatf(
                "ranging ONU of port %0d", port));
        end
        check(live_valid[port] == model[port].live_valid(eqd_limit[port]), $sformatf(
              "write-back valid of port %0d", port));
        if (live_valid[port]) begin
          check(
              (live_onu[port] == ONU_W'(model[port].onu))
                && (32'(live_eqd[port]) == model[port].delay) && live_ranged[port],
              $sformatf("write-back of port %0d", port));
        end
        if (ranging_done[port] || ranging_failed[port]) begin
          if (model[port].outcome_kind.size() == 0) begin
            check(0, $sformatf("unexpected outcome on port %0d", port));
          end else begin
            int unsigned kind;
            kind = model[port].outcome_kind.pop_front();
            check(ranging_done[port] == (kind == 1), $sformatf("outcome kind of port %0d", port));
            check(result[port][25:24] == 2'(kind), $sformatf("result outcome of port %0d", port));
            check(result[port][23:17] == 7'(model[port].outcome_onu.pop_front()), $sformatf(
                  "result ONU of port %0d", port));
            check(result[port][16:0] == 17'(model[port].outcome_delay.pop_front()), $sformatf(
                  "result delay of port %0d", port));
            if (kind == 1) dones_seen++;
            if (kind == 2) ranges_seen++;
            if (kind == 3) timeouts_seen++;
            outcomes_seen[port]++;
          end
        end
      end
    end
  end

  // Error pulses one cycle after the word
  int unsigned errors_counted[PORTS];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) errors_counted[port] = 0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (event_error[port]) errors_counted[port]++;
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic advance();
    @(negedge clk);
    #0;
    for (int port = 0; port < PORTS; port++) begin
      position[port] = (position[port] + 1) % FRAME;
      if ((position[port] == 0) && in_sync[port]) count[port] = (count[port] + 1) % 65536;
      drive_timing(port);
    end
  endtask

  function automatic void drive_random(int port);
    int unsigned pick;
    command_valid[port]   = random_traffic && ($urandom_range(99) < command_percent);
    fallback_event[port]  = frame_status[port].deadline && ($urandom_range(99) < fallback_percent);
    event_valid[port]     = random_traffic && ($urandom_range(99) < event_percent);
    event_word[port]      = '0;
    event_word[port].kind = 4'(EVENT_RANGING);
    pick                  = $urandom_range(9);
    if ((pick < 6) && model[port].in_progress) begin
      event_word[port].onu = ONU_W'(model[port].onu);
    end else begin
      event_word[port].onu = ONU_W'($urandom_range(7));
    end
    pick = $urandom_range(9);
    if (pick < 2) begin
      event_word[port].value_b = 24'(eqd_limit[port]);
    end else if (pick < 6) begin
      event_word[port].value_b = 24'($urandom_range(32'(eqd_limit[port])));
    end else if (pick < 9) begin
      event_word[port].value_b = 24'(32'(eqd_limit[port]) + $urandom_range(1, 4));
    end else begin
      event_word[port].value_b = 24'($urandom_range(24'hFF_FFFF, 24'h02_0000));
    end
    live_ready[port] = !((position[port] >= cutoff_at[port]) && (position[port] < solve_end[port]))
                       && ($urandom_range(9) != 0);
  endfunction

  task automatic run_cycles(int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      advance();
      command_onu = ONU_W'($urandom_range(7));
      for (int port = 0; port < PORTS; port++) drive_random(port);
    end
  endtask

  task automatic quiet_inputs();
    command_valid  = '0;
    fallback_event = '0;
    event_valid    = '0;
    event_word     = '0;
    live_ready     = '1;
  endtask

  // Drive one cycle with the given overrides on port 0
  task automatic step_port0(bit command, int unsigned onu, bit event_on, int unsigned event_onu,
                            int unsigned event_delay, bit fallback);
    advance();
    quiet_inputs();
    command_valid[0]      = command;
    command_onu           = ONU_W'(onu);
    event_valid[0]        = event_on;
    event_word[0].kind    = 4'(EVENT_RANGING);
    event_word[0].onu     = ONU_W'(event_onu);
    event_word[0].value_b = 24'(event_delay);
    fallback_event[0]     = fallback && frame_status[0].deadline;
  endtask

  // Always moves at least one cycle, so the same target reaches the next frame
  task automatic to_position(int port, int unsigned target);
    do step_port0(0, 0, 0, 0, 0, 0); while (position[port] != target);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #0;
    for (int port = 0; port < PORTS; port++) begin
      changed_timeouts += model[port].changed_timeouts;
      model[port].reset();
    end
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic directed();
    int unsigned frames_seen;

    // Period 2, time-out 1
    port_cfg[0].discovery_period = 8'd2;
    port_cfg[0].ranging_timeout  = 8'd1;
    eqd_limit[0]                 = EQD_W'(500);

    // Queue fills at eight commands and refuses the ninth
    for (int command = 0; command < 9; command++) begin
      step_port0(1, command, 0, 0, 0, 0);
    end
    step_port0(0, 0, 0, 0, 0, 0);
    check(!command_ready[0], "queue full after eight commands");

    // First cutoff schedules a discovery frame with ONU 0
    to_position(0, cutoff_at[0] + 1);
    check(serial_open[0] && ranging_open[0] && (ranging_onu[0] == 0),
          "first cutoff opens both windows for ONU 0");

    // Fallback keeps the command at the head
    to_position(0, deadline_at[0]);
    fallback_event[0] = 1'b1;
    step_port0(0, 0, 0, 0, 0, 0);
    check(!command_ready[0], "command kept after a fallback");

    // Second cutoff is not a discovery frame
    to_position(0, cutoff_at[0] + 1);
    check(!serial_open[0] && !ranging_open[0], "period 2 skips the second frame");

    // Third cutoff takes ONU 0 again, published complete this time
    to_position(0, cutoff_at[0] + 1);
    check(ranging_open[0] && (ranging_onu[0] == 0), "command taken again after a fallback");
    to_position(0, deadline_at[0] + 2);
    check(command_ready[0], "command left the queue at a complete publication");

    // No result: time-out at the second frame start after publication. A
    // commit that raises the time-out to 3 after publication does not move it.
    port_cfg[0].ranging_timeout = 8'd3;
    frames_seen = 0;
    while (!ranging_failed[0] && (frames_seen < 3)) begin
      step_port0(0, 0, 0, 0, 0, 0);
      if (position[0] == 0) frames_seen++;
    end
    check(ranging_failed[0] && (result[0][25:24] == 2'd3) && (frames_seen == 2),
          "time-out at the second frame start with the time-out of 1 at publication");
    port_cfg[0].ranging_timeout = 8'd1;

    // Next discovery frame takes ONU 1, result in range arrives
    while (!ranging_open[0] || (position[0] != cutoff_at[0] + 1)) step_port0(0, 0, 0, 0, 0, 0);
    check(ranging_onu[0] == 1, "second command taken");
    to_position(0, deadline_at[0] + 3);
    step_port0(0, 0, 1, 5, 100, 0);
    step_port0(0, 0, 1, 1, 321, 0);
    step_port0(0, 0, 1, 1, 322, 0);
    while (!ranging_done[0] && !ranging_failed[0]) step_port0(0, 0, 0, 0, 0, 0);
    check(ranging_done[0] && (result[0][16:0] == 321) && (result[0][23:17] == 1),
          "result written with the first matching delay");
    step_port0(0, 0, 0, 0, 0, 0);
    step_port0(0, 0, 0, 0, 0, 0);
    check(errors_counted[0] == 2, "two unmatched ranging events counted");

    // Out of range result
    while (!ranging_open[0] || (position[0] != cutoff_at[0] + 1)) step_port0(0, 0, 0, 0, 0, 0);
    to_position(0, deadline_at[0] + 3);
    step_port0(0, 0, 1, 2, 501, 0);
    while (!ranging_done[0] && !ranging_failed[0]) step_port0(0, 0, 0, 0, 0, 0);
    check(ranging_failed[0] && (result[0][25:24] == 2'd2) && (result[0][16:0] == 501),
          "result above the limit fails");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    passed = 0;
    failed = 0;
    timeouts_seen = 0;
    changed_timeouts = 0;
    ranges_seen = 0;
    dones_seen = 0;
    fallbacks_seen = 0;
    refusals_seen = 0;
    random_traffic = 0;
    for (int port = 0; port < PORTS; port++) begin
      model[port]         = new();
      position[port]      = FRAME - 1;
      cutoff_at[port]     = 40 + 17 * port;
      deadline_at[port]   = 150 + 9 * port;
      solve_end[port]     = cutoff_at[port] + 30;
      in_sync[port]       = 1;
      count[port]         = 0;
      outcomes_seen[port] = 0;
      drive_timing(port);
    end
    port_cfg    = '0;
    eqd_limit   = '0;
    command_onu = '0;
    quiet_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    directed();

    // Random frames with reconfiguration, sync loss and a reset in traffic
    random_traffic   = 1;
    event_percent    = 3;
    command_percent  = 2;
    fallback_percent = 25;
    for (int frame = 0; frame < FRAMES; frame++) begin
      for (int port = 0; port < PORTS; port++) begin
        if ($urandom_range(9) == 0) port_cfg[port].discovery_period = 8'($urandom_range(3));
        if ($urandom_range(9) == 0) port_cfg[port].ranging_timeout = 8'($urandom_range(3));
        if ($urandom_range(9) == 0) eqd_limit[port] = EQD_W'($urandom_range(2000));
        solve_end[port] = cutoff_at[port] + $urandom_range(5, deadline_at[port] - cutoff_at[port]);
        if ($urandom_range(29) == 0) in_sync[port] = !in_sync[port];
        if (!in_sync[port] && ($urandom_range(2) == 0)) in_sync[port] = 1;
      end
      event_percent = ($urandom_range(9) < 4) ? 0 : 3;
      if (frame == FRAMES / 2) apply_reset();
      run_cycles(FRAME);
    end

    // Drain
    random_traffic = 0;
    run_cycles(4 * FRAME);
    for (int port = 0; port < PORTS; port++) begin
      check(
          errors_counted[port] == model[port].errors, $sformatf(
          "error count of port %0d: %0d against %0d", port, errors_counted[port], model[port].errors
          ));
      check(model[port].outcome_kind.size() == 0, $sformatf("outcomes left on port %0d", port));
    end
    check(dones_seen > 10, $sformatf("ranging done seen %0d times", dones_seen));
    check(ranges_seen > 2, $sformatf("out of range seen %0d times", ranges_seen));
    check(timeouts_seen > 2, $sformatf("time-out seen %0d times", timeouts_seen));
    for (int port = 0; port < PORTS; port++) changed_timeouts += model[port].changed_timeouts;
    check(changed_timeouts > 0, $sformatf(
          "time-out after a change of its T seen %0d times", changed_timeouts));
    check(refusals_seen > 0, "refused commands seen");

    $display("tb_discovery: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_discovery: failures");
    $finish;
  end

  initial begin
    #2_000_000;
    $display("tb_discovery: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_discovery: watchdog time-out");
  end

endmodule
