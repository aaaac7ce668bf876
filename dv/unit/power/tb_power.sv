// =============================================================================
// tb_power.sv : power coordinator unit test against a reference model
// =============================================================================

// =============================================================================
// Reference model
// =============================================================================

class power_model;

  int unsigned num_ports;
  int unsigned onus;

  // ONU table and live state as the specification defines them
  bit          onu_enable[][];
  int unsigned wake_log2 [][];
  int unsigned wake_phase[][];
  int unsigned power     [][];
  bit          awake     [][];
  bit          ranged    [][];
  // Entries that the wake sweep of the current solve reads as uncorrectable
  bit          bad       [][];

  function new(int unsigned num_ports, int unsigned onus);
    this.num_ports = num_ports;
    this.onus      = onus;
    onu_enable     = new[num_ports];
    wake_log2      = new[num_ports];
    wake_phase     = new[num_ports];
    power          = new[num_ports];
    awake          = new[num_ports];
    ranged         = new[num_ports];
    bad            = new[num_ports];
    for (int port = 0; port < num_ports; port++) begin
      onu_enable[port] = new[onus];
      wake_log2[port]  = new[onus];
      wake_phase[port] = new[onus];
      power[port]      = new[onus];
      awake[port]      = new[onus];
      ranged[port]     = new[onus];
      bad[port]        = new[onus];
    end
    reset();
  endfunction

  function void reset();
    for (int port = 0; port < num_ports; port++) begin
      for (int onu = 0; onu < onus; onu++) begin
        power[port][onu]  = 0;
        awake[port][onu]  = 0;
        ranged[port][onu] = 0;
        bad[port][onu]    = 0;
      end
    end
  endfunction

  static function bit dozing(int unsigned state);
    return (state == 1) || (state == 2);
  endfunction

  // Section 14.1
  function bit wake_window(int unsigned port, int unsigned onu, int unsigned frame);
    return (frame % (1 << wake_log2[port][onu])) == wake_phase[port][onu];
  endfunction

  function bit eligible(int unsigned port, int unsigned onu, int unsigned frame);
    if (!onu_enable[port][onu] || !ranged[port][onu] || (power[port][onu] == 3)) begin
      return 0;
    end
    return (power[port][onu] == 0) || awake[port][onu] || wake_window(port, onu, frame);
  endfunction

  // Section 5.5, host write of live word 1
  function void host_write(int unsigned port, int unsigned onu, int unsigned state,
                           bit wake_request);
    power[port][onu] = state;
    awake[port][onu] = wake_request && dozing(state);
  endfunction

  // Section 14.2, a report above the threshold
  function void report_wake(int unsigned port, int unsigned onu);
    if (dozing(power[port][onu])) begin
      awake[port][onu] = 1;
    end
  endfunction

  // Sections 14.2 and 18.6, the clear of a completed solve of frame n. An
  // entry read as uncorrectable is cleared as if in its wake window.
  function bit marked(int unsigned port, int unsigned onu, int unsigned frame);
    return wake_window(port, onu, frame) || bad[port][onu];
  endfunction

  function void complete(int unsigned port, int unsigned frame);
    for (int onu = 0; onu < onus; onu++) begin
      if (marked(port, onu, frame)) begin
        awake[port][onu] = 0;
      end
    end
  endfunction

endclass

// =============================================================================
// Scrub slot model
// =============================================================================

// Section 18.7: with e the first cycle after the sweep or the cycle after a
// write of SCRUB_INTERVAL, slots start in e + N, e + 2N and onward, 0 gives
// none, 1 to 3 act as 4, and a slot lasts 4 cycles. Cycles count from the
// first cycle after reset.
class scrub_model;

  localparam int unsigned SLOT_CYCLES = 4;

  longint      origin;
  int unsigned interval;
  longint      last_start;

  function new();
    restart(0, 0);
  endfunction

  function void restart(longint origin, int unsigned interval);
    this.origin = origin;
    this.interval = interval;
    this.last_start = -1;
  endfunction

  function longint period();
    return (interval < SLOT_CYCLES) ? SLOT_CYCLES : interval;
  endfunction

  function bit starts(longint cycle);
    return (interval != 0) && (cycle > origin) && (((cycle - origin) % period()) == 0);
  endfunction

  // Slot cycle 0 to 3 of a cycle, or -1 outside slots
  function int offset(longint cycle);
    if (starts(cycle)) begin
      return 0;
    end
    if ((last_start >= 0) && (cycle - last_start < SLOT_CYCLES)) begin
      return int'(cycle - last_start);
    end
    return -1;
  endfunction

  // Called once per cycle after reset, in order
  function bit step(longint cycle);
    if (starts(cycle)) begin
      last_start = cycle;
    end
    return (last_start >= 0) && (cycle - last_start < SLOT_CYCLES);
  endfunction

  // A write in cycle w lets a running slot end and times the next from w + 1
  function void write(longint cycle, int unsigned value);
    origin   = cycle + 1;
    interval = value;
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

module tb_power;

  import gdb_pkg::*;

  localparam int unsigned P = 4;
  localparam int unsigned O = 128;
  localparam int unsigned SWEEP_CYCLES = 512;
  localparam int unsigned COUNTERS = 18;
  localparam int unsigned HOLD_LIMIT = P * (2 * O + 4) + O + 8;
  localparam int unsigned HOLD_BOUND = P * (O + 2) + O + 2;
  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned SCRUB_RESET = 32'h0001_28A1;

  logic                                    clk;
  logic                                    rst_n;
  frame_status_t   [     P-1:0]            frame_status;
  port_cfg_t       [     P-1:0]            port_cfg;
  logic            [     P-1:0]            written_valid;
  logic            [     P-1:0][ONU_W-1:0] written_onu;
  logic            [     P-1:0][OCC_W-1:0] written_occupancy;
  logic            [     P-1:0]            list_complete;
  logic            [     P-1:0]            abandon;
  logic            [     P-1:0]            wake_valid;
  logic            [     P-1:0]            wake_ready;
  logic            [     P-1:0][ONU_W-1:0] wake_onu;
  logic            [     P-1:0]            wake_awake;
  logic            [     P-1:0]            live_hold;
  logic                                    read_valid;
  logic                                    read_ready;
  logic            [PORT_W-1:0]            read_port;
  logic            [ ONU_W-1:0]            read_onu;
  onu_entry_t                              read_entry;
  onu_live_t                               read_live;
  logic                                    read_bad;
  logic            [      31:0]            scrub_interval;
  logic                                    scrub_interval_write;
  logic                                    scrub_slot;
  logic                                    scrub_start;
  logic            [       8:0]            activity_in;
  logic                                    ingress_ram_active;
  logic            [       6:0]            enable_out;
  logic            [       7:0]            sleep_out;
  logic                                    activity_clear;
  logic                                    host_valid;
  logic            [       4:0]            host_index;
  logic                                    host_done;
  logic            [      31:0]            host_data;

  power_model                              model;
  scrub_model                              slots;
  bit                                      slot_expected;
  bit                                      activity_quiet;
  int unsigned                             bad_rate;
  int unsigned                             interval_next;
  int unsigned                             slots_seen;
  int unsigned                             slots_at_reset_value;
  int unsigned                             slot_cycles_seen;
  int unsigned                             writes_in_slot       [       4];
  int unsigned                             resets_in_slot       [       4];
  int unsigned                             bad_reads;
  bit                                      ever_released;
  logic            [      31:0]            read_result;
  int unsigned                             passed;
  int unsigned                             failed;
  int unsigned                             cycle;
  int unsigned                             cycles_since_reset;
  longint unsigned                         expected_count       [COUNTERS];
  longint unsigned                         count_at_request;
  int unsigned                             host_request_index;
  bit                                      host_pending;
  int unsigned                             activity_rate;

  // Live state seen through the awake writes of the unit
  bit                                      live_awake           [       P] [O];
  logic            [     P-1:0]            in_sync;
  logic            [     P-1:0]            cutoff;
  logic            [     P-1:0]            solve_busy;
  logic            [     P-1:0]            ingress_frozen;
  int unsigned                             frame_count          [       P];
  int unsigned                             solve_frame          [       P];
  int unsigned                             hold_cycles          [       P];
  int unsigned                             report_rate;
  int unsigned                             completions;
  int unsigned                             clears_seen;
  int unsigned                             exempt_wakes;
  bit                                      host_write_valid;
  int unsigned                             host_write_port;
  int unsigned                             host_write_onu;
  int unsigned                             host_write_state;
  bit                                      host_write_wake;
  bit              [     P-1:0]            solve_open;
  bit              [     P-1:0]            cutoff_window;
  int unsigned                             read_age;
  int unsigned                             read_ready_rate;
  int unsigned                             hold_most;
  int unsigned                             last_cutoff          [       P];
  int unsigned                             reset_cycles;
  int unsigned                             reset_cycles_in_row;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < P; port++) begin
      frame_status[port]         = '0;
      frame_status[port].cutoff  = cutoff[port];
      frame_status[port].in_sync = in_sync[port];
      frame_status[port].count   = SFC_W'(frame_count[port]);
    end
  end

  assign wake_ready = '1;

  gdb_power u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_frame_status        (frame_status),
      .i_port_cfg            (port_cfg),
      .i_written_valid       (written_valid),
      .i_written_onu         (written_onu),
      .i_written_occupancy   (written_occupancy),
      .i_list_complete       (list_complete),
      .i_abandon             (abandon),
      .o_wake_write_valid    (wake_valid),
      .i_wake_write_ready    (wake_ready),
      .o_wake_write_onu      (wake_onu),
      .o_wake_write_awake    (wake_awake),
      .o_live_hold           (live_hold),
      .o_onu_read_valid      (read_valid),
      .i_onu_read_ready      (read_ready),
      .o_onu_read_port       (read_port),
      .o_onu_read_onu        (read_onu),
      .i_onu_read_entry      (read_entry),
      .i_onu_read_live       (read_live),
      .i_onu_read_bad        (read_bad),
      .i_solver_active       (activity_in[0]),
      .i_credit_active       (activity_in[1]),
      .i_ingress_active      (activity_in[2]),
      .i_ingress_ram_active  (ingress_ram_active),
      .i_monitor_active      (activity_in[3]),
      .i_placer_active       (activity_in[4]),
      .i_grant_active        (activity_in[5]),
      .i_supervisor_active   (activity_in[6]),
      .i_commit_active       (activity_in[7]),
      .i_shadow_access       (activity_in[8]),
      .o_solver_enable       (enable_out[0]),
      .o_credit_enable       (enable_out[1]),
      .o_ingress_enable      (enable_out[2]),
      .o_monitor_enable      (enable_out[3]),
      .o_placer_enable       (enable_out[4]),
      .o_grant_enable        (enable_out[5]),
      .o_supervisor_enable   (enable_out[6]),
      .o_sleep_occupancy     (sleep_out[0]),
      .o_sleep_credit        (sleep_out[1]),
      .o_sleep_estimate      (sleep_out[2]),
      .o_sleep_work          (sleep_out[3]),
      .o_sleep_active_tables (sleep_out[4]),
      .o_sleep_shadow_tables (sleep_out[5]),
      .o_sleep_lists         (sleep_out[6]),
      .o_sleep_supervisor    (sleep_out[7]),
      .i_scrub_interval      (scrub_interval),
      .i_scrub_interval_write(scrub_interval_write),
      .o_scrub_slot          (scrub_slot),
      .o_scrub_start         (scrub_start),
      .i_activity_clear      (activity_clear),
      .i_host_read_valid     (host_valid),
      .i_host_read_index     (host_index),
      .o_host_read_done      (host_done),
      .o_host_read_data      (host_data)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_power: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_power: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_power: watchdog expired");
    end
  end

  // ===========================================================================
  // Enables, sleep and counters (sections 14.3 to 14.5)
  // ===========================================================================

  // Every unit is enabled in the sweep and in a scrub slot (sections 14.3,
  // 17.2 and 18.7)
  function automatic logic [6:0] expected_enables(logic [8:0] activity, bit sweep, bit slot);
    logic [6:0] enables;
    if (slot) begin
      return '1;
    end
    enables[0] = sweep || activity[0];
    enables[1] = sweep || activity[1] || enables[0];
    enables[2] = sweep || activity[2];
    enables[3] = sweep || activity[3];
    enables[4] = sweep || activity[4] || enables[0];
    enables[5] = sweep || activity[5];
    enables[6] = sweep || activity[6];
    return enables;
  endfunction

  // The occupancy group wakes for the RAM accesses of the ingress only
  function automatic logic [7:0] expected_awake(logic [6:0] enables, logic [8:0] activity, bit ram,
                                                bit sweep, bit reading, bit slot);
    logic [7:0] awake;
    if (slot) begin
      return '1;
    end
    awake[0] = sweep || ram || enables[0];
    awake[1] = enables[1];
    awake[2] = enables[3] || enables[0];
    awake[3] = enables[0];
    awake[4] = sweep || enables[0] || enables[1] || enables[4] || enables[5] || activity[7]
               || reading;
    awake[5] = sweep || activity[8] || activity[7];
    awake[6] = enables[4] || enables[5] || enables[6];
    awake[7] = enables[6];
    return awake;
  endfunction

  always @(posedge clk) begin
    logic [ 6:0] enables;
    logic [ 7:0] awake;
    logic [17:0] counted;
    bit          sweep;
    if (!rst_n) begin
      // Section 17.2, the table sweep writes entry 0 in every reset cycle
      // after the first
      if (reset_cycles_in_row > 0) begin
        check(enable_out == '1, $sformatf("enables %b during reset", enable_out));
        check(sleep_out == '0, $sformatf("sleep %b during reset", sleep_out));
        check(!scrub_slot, "scrub slot during reset");
        check(!scrub_start, "scrub slot start during reset");
        reset_cycles++;
      end else if (ever_released) begin
        // Reset is synchronous, so its first cycle still shows the slot flop
        // as the timing left it. Reset then ends the slot (section 14.7).
        if (slots.offset(cycles_since_reset) >= 0) begin
          resets_in_slot[slots.offset(cycles_since_reset)]++;
        end
        check(scrub_slot == (slots.offset(cycles_since_reset) >= 0), $sformatf(
              "scrub slot %0d in the first reset cycle", scrub_slot));
        check(scrub_start == (slots.offset(cycles_since_reset) == 0), $sformatf(
              "scrub slot start %0d in the first reset cycle", scrub_start));
      end
      if (slots != null) begin
        slots.restart(SWEEP_CYCLES, SCRUB_RESET);
      end
      reset_cycles_in_row++;
      cycles_since_reset = 0;
      for (int index = 0; index < COUNTERS; index++) begin
        expected_count[index] = 0;
      end
      read_age = 100;
      host_pending = 0;
    end else begin
      reset_cycles_in_row = 0;
      ever_released = 1;
      sweep = cycles_since_reset < SWEEP_CYCLES;

      // Scrub slots of section 18.7
      if (slots.offset(cycles_since_reset) == 0) begin
        slots_seen++;
        slots_at_reset_value += (slots.interval == SCRUB_RESET);
      end
      if (slots.offset(cycles_since_reset) >= 0) begin
        slot_cycles_seen++;
      end
      // The start marks every slot, also one that follows another at once
      check(scrub_start == (slots.offset(cycles_since_reset) == 0), $sformatf(
            "scrub slot start %0d, model %0d", scrub_start, slots.offset(cycles_since_reset) == 0));
      slot_expected = slots.step(cycles_since_reset);
      check(scrub_slot == slot_expected, $sformatf(
            "scrub slot %0d, model %0d (interval %0d from cycle %0d)",
            scrub_slot,
            slot_expected,
            slots.interval,
            slots.origin
            ));
      if (scrub_interval_write) begin
        check(!sweep, "interval written in the sweep");
        if (slots.offset(cycles_since_reset) >= 0) begin
          writes_in_slot[slots.offset(cycles_since_reset)]++;
        end
        slots.write(cycles_since_reset, interval_next);
      end

      enables = expected_enables(activity_in, sweep, slot_expected);
      awake = expected_awake(enables, activity_in, ingress_ram_active, sweep, read_valid,
                             slot_expected);
      check(enable_out == enables, $sformatf("enables %b, model %b", enable_out, enables));
      check({sleep_out[7:5], sleep_out[3:0]} == ~{awake[7:5], awake[3:0]}, $sformatf(
            "sleep %b, model %b", sleep_out, ~awake));

      // The active tables stay awake from a wake-sweep read until its answer
      // has been taken, so the cycle after a read is not checked for sleep.
      read_age = read_valid ? 0 : read_age + 1;
      if (awake[4]) begin
        check(!sleep_out[4], "active tables asleep");
      end else if (read_age > 1) begin
        check(sleep_out[4], "active tables awake without a reason");
      end

      counted[0] = 1;
      counted[7:1] = enables;
      counted[8] = awake[0] || awake[1] || awake[2] || awake[3];
      counted[9] = enables[0] || enables[1] || counted[8];
      counted[17:10] = {
        !sleep_out[7],
        !sleep_out[6],
        !sleep_out[5],
        !sleep_out[4],
        awake[3],
        awake[2],
        awake[1],
        awake[0]
      };

      // Host read of the previous cycle
      if (host_done) begin
        check(host_pending, "activity answer without a request");
        check(host_data == 32'(count_at_request), $sformatf(
              "activity counter %0d reads %0d, model %0d",
              host_request_index,
              host_data,
              count_at_request
              ));
        host_pending = 0;
      end
      if (host_valid && !host_pending && !host_done) begin
        host_pending       = 1;
        host_request_index = host_index;
        count_at_request   = (host_index < COUNTERS) ? expected_count[host_index] : 0;
      end

      for (int index = 0; index < COUNTERS; index++) begin
        if (activity_clear) begin
          expected_count[index] = 0;
        end else if (counted[index] && (expected_count[index] < 64'hFFFF_FFFF)) begin
          expected_count[index]++;
        end
      end
      cycles_since_reset++;
    end
  end

  // Random unit activity
  initial begin
    activity_in        = '0;
    ingress_ram_active = 1'b0;
    activity_clear     = 1'b0;
    forever begin
      @(negedge clk);
      for (int unit = 0; unit < 9; unit++) begin
        activity_in[unit] = !activity_quiet && ($urandom_range(0, 99) < activity_rate);
      end
      ingress_ram_active = activity_in[2] && ($urandom_range(0, 1) == 0);
      // A quiet phase drives the clear from its own sequence
      if (!activity_quiet) begin
        activity_clear = ($urandom_range(0, 999) == 0);
      end
    end
  end

  task automatic read_counter(int unsigned index);
    @(negedge clk);
    host_valid = 1'b1;
    host_index = 5'(index);
    @(posedge clk);
    while (!host_done) @(posedge clk);
    read_result = host_data;
    @(negedge clk);
    host_valid = 1'b0;
  endtask

  // ===========================================================================
  // Register unit stand-in: SCRUB_INTERVAL
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_interval <= SCRUB_RESET;
    end
  end

  // Host write of SCRUB_INTERVAL in the cycle that starts at this falling
  // edge. The register shows the new value from the next cycle, or from the
  // write cycle itself when early is set, so both readings of section 5.8
  // are driven.
  task automatic write_interval(int unsigned value, bit early);
    scrub_interval_write = 1'b1;
    interval_next        = value;
    if (early) begin
      scrub_interval = value;
    end
    @(negedge clk);
    scrub_interval_write = 1'b0;
    scrub_interval       = value;
  endtask

  function automatic int unsigned random_interval();
    int unsigned draw;
    draw = $urandom_range(0, 99);
    if (draw < 10) begin
      return 0;
    end else if (draw < 25) begin
      return $urandom_range(1, 3);
    end else if (draw < 75) begin
      return $urandom_range(4, 12);
    end
    return $urandom_range(13, 300);
  endfunction

  // Returns at the falling edge before cycle `offset` of a slot
  task automatic wait_slot_cycle(int offset);
    do begin
      @(negedge clk);
    end while (slots.offset(
        cycles_since_reset
    ) != offset);
  endtask

  // ===========================================================================
  // Register unit stand-in: ONU table, live state and read port
  // ===========================================================================

  // ONU reads answered one cycle after they are taken
  always @(posedge clk) begin
    if (!rst_n) begin
      read_ready <= 1'b0;
      read_bad   <= 1'b0;
    end else begin
      if (read_valid && read_ready) begin
        read_entry            <= '0;
        read_entry.enable     <= model.onu_enable[read_port][read_onu];
        read_entry.wake_log2  <= 4'(model.wake_log2[read_port][read_onu]);
        read_entry.wake_phase <= 8'(model.wake_phase[read_port][read_onu]);
        read_entry.profile    <= 2'($urandom_range(0, 3));
        read_bad              <= model.bad[read_port][read_onu];
        // An uncorrectable entry comes with its stored bits, which mean nothing
        if (model.bad[read_port][read_onu]) begin
          read_entry <= onu_entry_t'($urandom);
          bad_reads++;
        end
        read_live       <= '0;
        read_live.awake <= live_awake[read_port][read_onu];
        read_live.power <= 2'(model.power[read_port][read_onu]);
        read_live.eqd   <= EQD_W'($urandom);
      end
      read_ready <= ($urandom_range(0, 99) < read_ready_rate);
    end
  end

  // Live state: host first, then the unit's awake write, as section 5.5 orders
  always @(posedge clk) begin
    if (!rst_n) begin
      model.reset();
      for (int port = 0; port < P; port++) begin
        for (int onu = 0; onu < O; onu++) begin
          live_awake[port][onu] = 0;
        end
        hold_cycles[port] = 0;
      end
    end else begin
      if (host_write_valid && !solve_busy[host_write_port] && !live_hold[host_write_port]) begin
        model.host_write(host_write_port, host_write_onu, host_write_state, host_write_wake);
        live_awake[host_write_port][host_write_onu] = host_write_wake &&
            power_model::dozing(host_write_state);
        host_write_valid = 0;
      end
      for (int port = 0; port < P; port++) begin
        if (written_valid[port] && (written_occupancy[port] > port_cfg[port].wake_threshold)) begin
          check(wake_valid[port] && wake_awake[port] && (wake_onu[port] == written_onu[port]),
                $sformatf("no wake for a report above the threshold on port %0d", port));
          model.report_wake(port, written_onu[port]);
          if (live_hold[port]) begin
            exempt_wakes++;
          end
        end else if (wake_valid[port] && wake_awake[port]) begin
          check(0, $sformatf("wake on port %0d without a report above the threshold", port));
        end
        if (wake_valid[port] && wake_ready[port]) begin
          if (wake_awake[port]) begin
            if (power_model::dozing(model.power[port][wake_onu[port]])) begin
              live_awake[port][wake_onu[port]] = 1;
            end
          end else begin
            clears_seen++;
            check(model.marked(port, wake_onu[port], solve_frame[port]), $sformatf(
                  "clear of %0d.%0d outside its wake window", port, wake_onu[port]));
            live_awake[port][wake_onu[port]] = 0;
          end
        end
        if (list_complete[port] && solve_open[port]) begin
          model.complete(port, solve_frame[port]);
          completions++;
        end

        // Compare once the port's clears have been applied
        hold_cycles[port] = live_hold[port] ? hold_cycles[port] + 1 : 0;
        check(hold_cycles[port] <= ((read_ready_rate == 100) ? HOLD_BOUND : HOLD_LIMIT), $sformatf(
              "port %0d held for %0d cycles", port, hold_cycles[port]));
        hold_most = (hold_cycles[port] > hold_most) ? hold_cycles[port] : hold_most;
        if (!live_hold[port] && !(list_complete[port] && solve_open[port])) begin
          for (int onu = 0; onu < O; onu++) begin
            if (live_awake[port][onu] != model.awake[port][onu]) begin
              check(0, $sformatf(
                    "awake of %0d.%0d is %0d, model %0d",
                    port,
                    onu,
                    live_awake[port][onu],
                    model.awake[port][onu]
                    ));
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Frame timing, solves and reports
  // ===========================================================================

  initial begin
    for (int port = 0; port < P; port++) begin
      port_cfg[port]                = '0;
      port_cfg[port].wake_threshold = OCC_W'(1000);
    end
  end

  // One solve of a port: cutoff, a few report writes of reports taken before
  // it, then completion, abandon or loss of sync
  task automatic run_solve(int unsigned port, int unsigned length, int unsigned outcome);
    // Cutoffs of one port are a frame apart, far longer than a wake sweep
    while (live_hold[port] || (cycle < last_cutoff[port] + P * (O + 3) + 10)) begin
      @(negedge clk);
    end
    @(negedge clk);
    frame_count[port] = frame_count[port] + 1;
    @(negedge clk);
    cutoff[port]         = 1'b1;
    solve_busy[port]     = 1'b1;
    ingress_frozen[port] = 1'b1;
    cutoff_window[port]  = 1'b1;
    last_cutoff[port]    = cycle;
    solve_frame[port]    = (frame_count[port] + 1) % 65536;
    solve_open[port]     = 1;
    for (int onu = 0; onu < O; onu++) begin
      model.bad[port][onu] = ($urandom_range(0, 99) < bad_rate);
    end
    @(negedge clk);
    cutoff[port] = 1'b0;
    repeat (3) @(negedge clk);
    cutoff_window[port] = 1'b0;
    repeat (length) @(negedge clk);
    case (outcome)
      0: list_complete[port] = 1'b1;
      1: abandon[port] = 1'b1;
      default: in_sync[port] = 1'b0;
    endcase
    @(negedge clk);
    list_complete[port] = 1'b0;
    abandon[port]       = 1'b0;
    in_sync[port]       = 1'b1;
    solve_busy[port]    = 1'b0;
    solve_open[port]    = 0;
    repeat ($urandom_range(0, 200)) @(negedge clk);
    ingress_frozen[port] = 1'b0;
  endtask

  // Report writes while the ingress is not frozen, and in the first cycles
  // after the cutoff for reports taken before it
  for (genvar port = 0; port < P; port++) begin : g_reports
    initial begin
      written_valid[port]     = 1'b0;
      written_onu[port]       = '0;
      written_occupancy[port] = '0;
      forever begin
        @(negedge clk);
        written_valid[port] = rst_n && (!ingress_frozen[port] || cutoff_window[port])
                              && ($urandom_range(0, 99) < report_rate);
        written_onu[port] = ONU_W'($urandom_range(0, O - 1));
        written_occupancy[port] =
            OCC_W'(($urandom_range(0, 1) == 0) ? $urandom_range(0, 2000) : 1000);
      end
    end
  end

  task automatic random_table();
    for (int port = 0; port < P; port++) begin
      for (int onu = 0; onu < O; onu++) begin
        model.onu_enable[port][onu] = ($urandom_range(0, 9) != 0);
        model.wake_log2[port][onu]  = $urandom_range(0, 8);
        model.wake_phase[port][onu] = $urandom_range(0, (1 << model.wake_log2[port][onu]) - 1);
        model.ranged[port][onu]     = ($urandom_range(0, 9) != 0);
      end
    end
  endtask

  task automatic host_live_write(int unsigned port, int unsigned onu, int unsigned state,
                                 bit wake_request);
    @(negedge clk);
    host_write_valid = 1;
    host_write_port  = port;
    host_write_onu   = onu;
    host_write_state = state;
    host_write_wake  = wake_request;
    while (host_write_valid) @(negedge clk);
  endtask

  task automatic wake_many(int unsigned percent);
    for (int index = 0; index < 60; index++) begin
      host_live_write($urandom_range(0, P - 1), $urandom_range(0, O - 1), ($urandom_range(0, 99
                      ) < percent) ? $urandom_range(1, 2) : $urandom_range(0, 3), $urandom_range(
                      0, 3) != 0);
    end
  endtask

  // ===========================================================================
  // Eligibility rule of the package against the model
  // ===========================================================================

  task automatic check_eligibility(int unsigned trials);
    onu_entry_t  entry;
    onu_live_t   live;
    int unsigned frame;
    for (int trial = 0; trial < trials; trial++) begin
      entry                  = '0;
      live                   = '0;
      entry.enable           = $urandom_range(0, 1);
      entry.wake_log2        = 4'($urandom_range(0, 8));
      entry.wake_phase       = 8'($urandom_range(0, (1 << entry.wake_log2) - 1));
      live.ranged            = $urandom_range(0, 3) != 0;
      live.power             = 2'($urandom_range(0, 3));
      live.awake             = $urandom_range(0, 1);
      frame                  = $urandom_range(0, 65535);
      model.onu_enable[0][0] = entry.enable;
      model.wake_log2[0][0]  = entry.wake_log2;
      model.wake_phase[0][0] = entry.wake_phase;
      model.ranged[0][0]     = live.ranged;
      model.power[0][0]      = live.power;
      model.awake[0][0]      = live.awake;
      check(gdb_power_pkg::onu_eligible(entry, live, SFC_W'(frame)) == model.eligible(0, 0, frame),
            "eligibility rule");
      check(gdb_power_pkg::wake_window(entry, SFC_W'(frame)) == model.wake_window(0, 0, frame),
            "wake window rule");
      check(gdb_pkg::wake_window(entry, SFC_W'(frame)) == model.wake_window(0, 0, frame),
            "shared wake window rule");
    end
    model.reset();
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic solves(int unsigned rounds, int unsigned max_length);
    for (int round = 0; round < rounds; round++) begin
      int unsigned port;
      int unsigned outcome;
      port    = $urandom_range(0, P - 1);
      outcome = ($urandom_range(0, 9) < 7) ? 0 : $urandom_range(1, 2);
      run_solve(port, $urandom_range(1, max_length), outcome);
      if ($urandom_range(0, 1) == 0) begin
        wake_many(70);
      end
    end
  endtask

  // ===========================================================================
  // Scrub slot sequences (section 18.7)
  // ===========================================================================

  task automatic scrub_timing();
    @(negedge clk);

    // No slot at 0, then 1 to 3 acting as 4 with the slots back to back
    write_interval(0, 0);
    repeat (3000) @(negedge clk);
    for (int value = 1; value <= 5; value++) begin
      write_interval(value, value % 2);
      repeat (200) @(negedge clk);
    end

    // A write in each cycle of a slot
    for (int round = 0; round < 48; round++) begin
      write_interval($urandom_range(4, 40), $urandom_range(0, 1));
      wait_slot_cycle(round % 4);
      write_interval(random_interval(), $urandom_range(0, 1));
      repeat ($urandom_range(20, 200)) @(negedge clk);
    end

    // Writes at random times, some in consecutive cycles
    for (int round = 0; round < 300; round++) begin
      write_interval(random_interval(), $urandom_range(0, 1));
      repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 150)) @(negedge clk);
    end
  endtask

  // Slot cycles counted with every unit idle. With N written in cycle w, a
  // clear in w + 1 and the slots stopped by a write of 0 in the last cycle
  // of slot k, every counter but the cycles counter reads 4k.
  task automatic count_slot_cycles(int unsigned value, int unsigned count);
    int unsigned period;
    period = (value < 4) ? 4 : value;
    activity_quiet = 1;
    @(negedge clk);
    activity_clear = 1'b0;
    write_interval(0, 0);
    repeat (10) @(negedge clk);
    write_interval(value, $urandom_range(0, 1));
    activity_clear = 1'b1;
    @(negedge clk);
    activity_clear = 1'b0;
    repeat (period * count + 2) @(negedge clk);
    write_interval(0, 0);
    repeat (10) @(negedge clk);
    for (int index = 1; index < COUNTERS; index++) begin
      read_counter(index);
      check(
          read_result == 4 * count, $sformatf(
          "counter %0d reads %0d after %0d slots of interval %0d", index, read_result, count, value
          ));
    end
    activity_quiet = 0;
  endtask

  // Reset that starts in cycle `offset` of a slot, then the reset value
  task automatic reset_in_slot(int offset);
    write_interval($urandom_range(4, 9), 0);
    wait_slot_cycle(offset);
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
    repeat (SWEEP_CYCLES + 200) @(negedge clk);
  endtask

  // Cutoffs of several ports at once, so the sweeps queue
  task automatic parallel_solves(int unsigned length);
    fork
      run_solve(0, length, 0);
      run_solve(1, length + 2, 0);
      run_solve(2, length + 5, 0);
      run_solve(3, length + 1, 0);
    join
  endtask

  initial begin
    model                = new(P, O);
    slots                = new();
    ever_released        = 0;
    activity_quiet       = 0;
    bad_rate             = 5;
    bad_reads            = 0;
    slots_seen           = 0;
    slots_at_reset_value = 0;
    slot_cycles_seen     = 0;
    interval_next        = SCRUB_RESET;
    scrub_interval_write = 1'b0;
    for (int offset = 0; offset < 4; offset++) begin
      writes_in_slot[offset] = 0;
      resets_in_slot[offset] = 0;
    end
    passed              = 0;
    failed              = 0;
    cycle               = 0;
    rst_n               = 1'b0;
    host_valid          = 1'b0;
    host_index          = '0;
    host_pending        = 0;
    activity_rate       = 30;
    report_rate         = 0;
    list_complete       = '0;
    abandon             = '0;
    cutoff              = '0;
    in_sync             = '1;
    solve_busy          = '0;
    ingress_frozen      = '0;
    cutoff_window       = '0;
    solve_open          = '0;
    host_write_valid    = 0;
    read_ready_rate     = 80;
    hold_most           = 0;
    completions         = 0;
    reset_cycles        = 0;
    reset_cycles_in_row = 0;
    clears_seen         = 0;
    exempt_wakes        = 0;
    for (int port = 0; port < P; port++) begin
      frame_count[port] = $urandom_range(0, 65535);
      last_cutoff[port] = 0;
      solve_frame[port] = 0;
    end

    check_eligibility(2000);
    check(gdb_pkg::INIT_SWEEP_CYCLES == SWEEP_CYCLES, "shared sweep length");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Counters through the sweep and after it
    repeat (SWEEP_CYCLES + 20) @(negedge clk);
    for (int index = 0; index < 20; index++) begin
      read_counter(index);
    end

    // Awake flags set by the host, then solves with reports
    random_table();
    wake_many(80);
    report_rate = 20;
    solves(40, 400);

    // Lists that complete before the wake sweep ends
    wake_many(90);
    solves(20, 20);
    for (int round = 0; round < 6; round++) begin
      wake_many(90);
      parallel_solves($urandom_range(1, 30));
    end

    // Sweep reads taken at once, for the hold bound of section 14.2
    read_ready_rate = 100;
    for (int round = 0; round < 6; round++) begin
      wake_many(100);
      parallel_solves($urandom_range(1, 4));
    end

    read_ready_rate = 80;

    // Counters under random activity and clears
    activity_rate   = 60;
    for (int index = 0; index < 200; index++) begin
      read_counter($urandom_range(0, COUNTERS - 1));
      repeat ($urandom_range(0, 50)) @(negedge clk);
    end

    // With no unit active, a port's solve dropped while another port's wake
    // sweep runs
    activity_rate   = 0;
    read_ready_rate = 100;
    for (int round = 0; round < 4; round++) begin
      repeat (P * (O + 3) + 20) @(negedge clk);
      fork
        run_solve(0, 300, 0);
        begin
          repeat (100) @(negedge clk);
          run_solve(1, 2, 1 + round % 2);
        end
      join
    end
    read_ready_rate = 80;
    activity_rate   = 60;

    // Reset in the middle of a solve, then an access in the first cycle
    fork
      run_solve(2, 300, 0);
    join_none
    repeat (100) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    host_valid = 1'b1;
    host_index = 5'd0;
    @(posedge clk);
    while (!host_done) @(posedge clk);
    @(negedge clk);
    host_valid = 1'b0;
    wait fork;
    repeat (SWEEP_CYCLES) @(negedge clk);
    read_counter(0);
    random_table();
    wake_many(80);
    solves(20, 300);

    // Scrub slots, their enables and counts, and reset in a slot
    scrub_timing();
    count_slot_cycles(10, 7);
    count_slot_cycles(2, 9);
    count_slot_cycles(4, 5);
    count_slot_cycles(37, 3);
    for (int offset = 0; offset < 4; offset++) begin
      reset_in_slot(offset);
    end

    // Two slots at the reset value after the last reset, under solves
    random_table();
    solves(20, 300);
    while (cycles_since_reset < SWEEP_CYCLES + 2 * SCRUB_RESET + 10) begin
      @(negedge clk);
    end

    check(completions > 20, "completed solves were run");
    check(clears_seen > 20, "awake clears were made");
    check(exempt_wakes > 0, "wakes met a pending clear");
    check(reset_cycles > 3, "reset cycles were checked");
    check(bad_reads > 20, "sweep reads were uncorrectable");
    check(slots_at_reset_value >= 2, "slots came at the reset value");
    check(slots_seen > 1000, "slots were checked");
    for (int offset = 0; offset < 4; offset++) begin
      check(writes_in_slot[offset] > 0, $sformatf("interval written in slot cycle %0d", offset));
      check(resets_in_slot[offset] > 0, $sformatf("reset in slot cycle %0d", offset));
    end
    $display("tb_power: %0d completed solves, %0d awake clears, %0d wakes during a hold",
             completions, clears_seen, exempt_wakes);
    $display("tb_power: longest live hold %0d cycles", hold_most);
    $display("tb_power: %0d reset cycles", reset_cycles);
    $display("tb_power: %0d slots, %0d at the reset value, %0d slot cycles, %0d bad sweep reads",
             slots_seen, slots_at_reset_value, slot_cycles_seen, bad_reads);
    $display("tb_power: %0d cycles", cycle);

    $display("tb_power: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_power: failures");
    end
    $finish;
  end

endmodule
