// =============================================================================
// gdb_power.sv : power coordinator, ONU wake, enables and scrub slots
// =============================================================================

module gdb_power
  import gdb_pkg::PORT_W, gdb_pkg::ONU_W, gdb_pkg::OCC_W, gdb_pkg::SFC_W;
  import gdb_pkg::frame_status_t, gdb_pkg::port_cfg_t, gdb_pkg::onu_entry_t, gdb_pkg::onu_live_t;
  import gdb_power_pkg::*;
#(
    parameter int unsigned NUM_PORTS = gdb_pkg::NUM_PORTS,
    parameter int unsigned ONUS_PER_PORT = gdb_pkg::ONUS_PER_PORT,
    parameter int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    parameter int unsigned GRANTS_PER_LIST = gdb_pkg::GRANTS_PER_LIST,
    localparam int unsigned INIT_SWEEP_CYCLES = (ALLOCS_PER_PORT > 2 * GRANTS_PER_LIST) ?
        ALLOCS_PER_PORT : 2 * GRANTS_PER_LIST,
    localparam int unsigned INIT_COUNT_W = $clog2(INIT_SWEEP_CYCLES + 1)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Frame timing and settings
    input  frame_status_t [       NUM_PORTS-1:0]            i_frame_status,
    input  port_cfg_t     [       NUM_PORTS-1:0]            i_port_cfg,
    // Awake writes to the ONU live state
    input  logic          [       NUM_PORTS-1:0]            i_written_valid,
    input  logic          [       NUM_PORTS-1:0][ONU_W-1:0] i_written_onu,
    input  logic          [       NUM_PORTS-1:0][OCC_W-1:0] i_written_occupancy,
    input  logic          [       NUM_PORTS-1:0]            i_list_complete,
    input  logic          [       NUM_PORTS-1:0]            i_abandon,
    output logic          [       NUM_PORTS-1:0]            o_wake_write_valid,
    input  logic          [       NUM_PORTS-1:0]            i_wake_write_ready,
    output logic          [       NUM_PORTS-1:0][ONU_W-1:0] o_wake_write_onu,
    output logic          [       NUM_PORTS-1:0]            o_wake_write_awake,
    output logic          [       NUM_PORTS-1:0]            o_live_hold,
    // ONU entry and live state reads of the wake sweep
    output logic                                            o_onu_read_valid,
    input  logic                                            i_onu_read_ready,
    output logic          [          PORT_W-1:0]            o_onu_read_port,
    output logic          [           ONU_W-1:0]            o_onu_read_onu,
    input  onu_entry_t                                      i_onu_read_entry,
    // The sweep reads the awake flag of the live state only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  onu_live_t                                       i_onu_read_live,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            i_onu_read_bad,
    // Unit activity
    input  logic                                            i_solver_active,
    input  logic                                            i_credit_active,
    input  logic                                            i_ingress_active,
    input  logic                                            i_ingress_ram_active,
    input  logic                                            i_monitor_active,
    input  logic                                            i_placer_active,
    input  logic                                            i_grant_active,
    input  logic                                            i_supervisor_active,
    input  logic                                            i_commit_active,
    input  logic                                            i_shadow_access,
    // Unit enables
    output logic                                            o_solver_enable,
    output logic                                            o_credit_enable,
    output logic                                            o_ingress_enable,
    output logic                                            o_monitor_enable,
    output logic                                            o_placer_enable,
    output logic                                            o_grant_enable,
    output logic                                            o_supervisor_enable,
    // RAM group sleep
    output logic                                            o_sleep_occupancy,
    output logic                                            o_sleep_credit,
    output logic                                            o_sleep_estimate,
    output logic                                            o_sleep_work,
    output logic                                            o_sleep_active_tables,
    output logic                                            o_sleep_shadow_tables,
    output logic                                            o_sleep_lists,
    output logic                                            o_sleep_supervisor,
    // Scrub slots
    input  logic          [SCRUB_INTERVAL_W-1:0]            i_scrub_interval,
    input  logic                                            i_scrub_interval_write,
    output logic                                            o_scrub_slot,
    output logic                                            o_scrub_start,
    // Activity counters
    input  logic                                            i_activity_clear,
    input  logic                                            i_host_read_valid,
    input  logic          [ACTIVITY_INDEX_W-1:0]            i_host_read_index,
    output logic                                            o_host_read_done,
    output logic          [      ACTIVITY_W-1:0]            o_host_read_data
);

  localparam logic [ONU_W-1:0] LAST_ONU = ONU_W'(ONUS_PER_PORT - 1);

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic                    sweep_running;
  logic                    sweeping;

  assign sweep_running = (init_count_r != INIT_COUNT_W'(INIT_SWEEP_CYCLES));

  // The count is cleared by reset, so the sweep also covers every reset cycle
  // after the first, in which the register unit writes table entry 0. The
  // reset input is kept out of the enables, which reach every flop of the
  // units, and no unit needs its enable to take its own reset.
  assign sweeping = sweep_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (sweep_running) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Solve tracking per port
  // ===========================================================================

  logic [NUM_PORTS-1:0]                    open_r;
  logic [NUM_PORTS-1:0]                    pending_r;
  logic [NUM_PORTS-1:0]                    swept_r;
  logic [NUM_PORTS-1:0]                    complete_r;
  logic [NUM_PORTS-1:0][        SFC_W-1:0] frame_r;
  logic [NUM_PORTS-1:0][ONUS_PER_PORT-1:0] match_r;
  logic [NUM_PORTS-1:0][ONUS_PER_PORT-1:0] match_nxt;
  logic [NUM_PORTS-1:0][ONUS_PER_PORT-1:0] awake_r;
  logic [NUM_PORTS-1:0][ONUS_PER_PORT-1:0] awake_nxt;
  logic [NUM_PORTS-1:0][ONUS_PER_PORT-1:0] clear_due;
  logic [NUM_PORTS-1:0][        ONU_W-1:0] clear_onu;
  logic [NUM_PORTS-1:0]                    cutoff;
  logic [NUM_PORTS-1:0]                    dropped;
  logic [NUM_PORTS-1:0]                    completed;
  logic [NUM_PORTS-1:0]                    wake;
  logic [NUM_PORTS-1:0]                    clearing;
  logic [NUM_PORTS-1:0]                    drained;
  logic [NUM_PORTS-1:0]                    sweep_start;
  logic [NUM_PORTS-1:0]                    sweep_finish;

  // Wake sweep engine
  logic                                    engine_busy_r;
  logic                                    engine_issued_r;
  logic [   PORT_W-1:0]                    engine_port_r;
  logic [    ONU_W-1:0]                    engine_onu_r;
  logic                                    response_valid_r;
  logic                                    response_last_r;
  logic [    ONU_W-1:0]                    response_onu_r;
  logic                                    read_accept;
  logic                                    response_match;
  logic                                    engine_start;
  logic [   PORT_W-1:0]                    start_port;

  function automatic logic [ONU_W-1:0] lowest_set(logic [ONUS_PER_PORT-1:0] bits);
    logic [ONU_W-1:0] index;
    index = '0;
    for (int position = ONUS_PER_PORT - 1; position >= 0; position--) begin
      if (bits[position]) begin
        index = ONU_W'(position);
      end
    end
    return index;
  endfunction

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_solve
    assign cutoff[port] = i_frame_status[port].cutoff;
    assign completed[port] = open_r[port] && i_list_complete[port];
    assign dropped[port]      = open_r[port] && !i_list_complete[port]
                                && (i_abandon[port] || !i_frame_status[port].in_sync);
    assign sweep_finish[port] = response_valid_r && response_last_r
                                && (engine_port_r == PORT_W'(port));

    // Wake of a report, sent in the cycle of its write so that a report taken
    // before the cutoff is awake before the walk reads its ONU
    assign wake[port] = i_written_valid[port]
                        && (i_written_occupancy[port] > i_port_cfg[port].wake_threshold);

    // Clears of the ONUs that were awake and in their wake window
    assign clear_due[port] = match_r[port] & awake_r[port];
    assign clear_onu[port] = lowest_set(clear_due[port]);
    assign clearing[port]  = complete_r[port] && swept_r[port] && (clear_due[port] != '0)
                             && !wake[port];
    assign drained[port] = complete_r[port] && swept_r[port] && (clear_due[port] == '0);

    assign o_wake_write_valid[port] = wake[port] || clearing[port];
    assign o_wake_write_onu[port] = wake[port] ? i_written_onu[port] : clear_onu[port];
    assign o_wake_write_awake[port] = wake[port];
    assign o_live_hold[port] = complete_r[port];

    always_comb begin
      match_nxt[port] = match_r[port];
      awake_nxt[port] = awake_r[port];
      if (response_valid_r && (engine_port_r == PORT_W'(port))) begin
        if (!response_match) begin
          match_nxt[port][response_onu_r] = 1'b0;
        end
        if (i_onu_read_live.awake) begin
          awake_nxt[port][response_onu_r] = 1'b1;
        end
      end
      if (clearing[port] && i_wake_write_ready[port]) begin
        awake_nxt[port][clear_onu[port]] = 1'b0;
      end

      // A wake after the list completion is later than its clear and stands,
      // so its ONU leaves the match set, which the sweep never refills.
      if (wake[port] && complete_r[port]) begin
        match_nxt[port][i_written_onu[port]] = 1'b0;
      end else if (wake[port]) begin
        awake_nxt[port][i_written_onu[port]] = 1'b1;
      end
      if (cutoff[port]) begin
        match_nxt[port] = '1;
        awake_nxt[port] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        open_r[port]     <= 1'b0;
        pending_r[port]  <= 1'b0;
        swept_r[port]    <= 1'b0;
        complete_r[port] <= 1'b0;
        frame_r[port]    <= '0;
        match_r[port]    <= '0;
        awake_r[port]    <= '0;
      end else begin
        match_r[port] <= match_nxt[port];
        awake_r[port] <= awake_nxt[port];
        if (cutoff[port]) begin
          open_r[port]     <= 1'b1;
          pending_r[port]  <= 1'b1;
          swept_r[port]    <= 1'b0;
          complete_r[port] <= 1'b0;
          frame_r[port]    <= i_frame_status[port].count + 1'b1;
        end else begin
          if (completed[port]) begin
            open_r[port]     <= 1'b0;
            complete_r[port] <= 1'b1;
          end else if (dropped[port]) begin
            open_r[port]    <= 1'b0;
            pending_r[port] <= 1'b0;
          end else if (drained[port]) begin
            complete_r[port] <= 1'b0;
          end
          if (sweep_start[port]) begin
            pending_r[port] <= 1'b0;
          end
          if (sweep_finish[port]) begin
            swept_r[port] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Wake sweep engine
  // ===========================================================================

  // One sweep at a time, lowest pending port first
  always_comb begin
    start_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (pending_r[port]) begin
        start_port = PORT_W'(port);
      end
    end
  end

  assign engine_start = !engine_busy_r && (pending_r != '0);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_start
    assign sweep_start[port] = engine_start && (start_port == PORT_W'(port))
                               && !cutoff[port] && !dropped[port];
  end

  assign o_onu_read_valid = engine_busy_r && !engine_issued_r;
  assign o_onu_read_port  = engine_port_r;
  assign o_onu_read_onu   = engine_onu_r;
  assign read_accept      = o_onu_read_valid && i_onu_read_ready;

  // An entry that reads uncorrectable is marked as if the frame were one of
  // its wake windows, so an awake flag is never left set by a bad read.
  assign response_match   = i_onu_read_bad || wake_window(i_onu_read_entry, frame_r[engine_port_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_busy_r    <= 1'b0;
      engine_issued_r  <= 1'b0;
      engine_port_r    <= '0;
      engine_onu_r     <= '0;
      response_valid_r <= 1'b0;
      response_last_r  <= 1'b0;
      response_onu_r   <= '0;
    end else begin
      response_valid_r <= read_accept;
      response_last_r  <= read_accept && (engine_onu_r == LAST_ONU);
      if (read_accept) begin
        response_onu_r <= engine_onu_r;
      end

      if (sweep_start != '0) begin
        engine_busy_r   <= 1'b1;
        engine_issued_r <= 1'b0;
        engine_port_r   <= start_port;
        engine_onu_r    <= '0;
      end else if (read_accept) begin
        if (engine_onu_r == LAST_ONU) begin
          engine_issued_r <= 1'b1;
        end else begin
          engine_onu_r <= engine_onu_r + 1'b1;
        end
      end else if (response_valid_r && response_last_r) begin
        engine_busy_r   <= 1'b0;
        engine_issued_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Scrub slots
  // ===========================================================================

  localparam logic [SCRUB_CYCLE_W-1:0] LAST_SLOT_CYCLE = SCRUB_CYCLE_W'(SCRUB_SLOT_CYCLES - 1);

  logic [SCRUB_INTERVAL_W-1:0] scrub_period;
  logic                        scrub_off;
  logic                        scrub_due;
  logic [SCRUB_INTERVAL_W-1:0] scrub_timer_r;
  logic                        scrub_slot_r;
  logic                        scrub_start_r;
  logic [   SCRUB_CYCLE_W-1:0] scrub_cycle_r;

  // Intervals shorter than a slot act as one slot length
  assign scrub_off = (i_scrub_interval == '0);
  assign scrub_period = (i_scrub_interval < SCRUB_INTERVAL_W'(SCRUB_SLOT_CYCLES)) ?
      SCRUB_INTERVAL_W'(SCRUB_SLOT_CYCLES) : i_scrub_interval;

  // The timer holds the cycles since the reference cycle plus one, so a slot
  // is decided one cycle ahead and leaves a flop. It stays at 1 through reset
  // and the sweep. The interval is not read in the cycle of its write, which
  // may still show the old value, and the write cancels a slot that the old
  // timing would start in the next cycle.
  assign scrub_due = !scrub_off && !i_scrub_interval_write && (scrub_timer_r == scrub_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_timer_r <= SCRUB_INTERVAL_W'(1);
    end else if (sweep_running || i_scrub_interval_write || scrub_due) begin
      scrub_timer_r <= SCRUB_INTERVAL_W'(1);
    end else if (!scrub_off) begin
      scrub_timer_r <= scrub_timer_r + 1'b1;
    end
  end

  // Slot of four cycles, restarted by a slot that follows at once. The
  // start is sent on its own, because back-to-back slots leave the slot
  // level high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_slot_r  <= 1'b0;
      scrub_start_r <= 1'b0;
      scrub_cycle_r <= '0;
    end else begin
      scrub_start_r <= scrub_due;
      if (scrub_due) begin
        scrub_slot_r  <= 1'b1;
        scrub_cycle_r <= '0;
      end else if (scrub_slot_r) begin
        scrub_slot_r  <= (scrub_cycle_r != LAST_SLOT_CYCLE);
        scrub_cycle_r <= scrub_cycle_r + 1'b1;
      end
    end
  end

  assign o_scrub_slot  = scrub_slot_r;
  assign o_scrub_start = scrub_start_r;

  // ===========================================================================
  // Unit enables and RAM sleep
  // ===========================================================================

  logic awake_occupancy;
  logic awake_credit;
  logic awake_estimate;
  logic awake_work;
  logic awake_active_tables;
  logic awake_shadow_tables;
  logic awake_lists;
  logic awake_supervisor;
  logic state_rams;
  logic solve_activity;
  logic all_on;

  // Sweep and scrub slot keep every unit enabled and every group awake. The
  // slot is applied here as well as through the units' own active outputs,
  // so no enable depends on a unit seeing the slot.
  assign all_on = sweeping || scrub_slot_r;

  assign o_solver_enable = all_on || i_solver_active;
  assign o_credit_enable = all_on || i_credit_active || o_solver_enable;
  assign o_placer_enable = all_on || i_placer_active || o_solver_enable;
  assign o_ingress_enable = all_on || i_ingress_active;
  assign o_monitor_enable = all_on || i_monitor_active;
  assign o_grant_enable = all_on || i_grant_active;
  assign o_supervisor_enable = all_on || i_supervisor_active;

  // The ingress wakes the occupancy group only for its RAM accesses
  assign awake_occupancy = all_on || i_ingress_ram_active || o_solver_enable;
  assign awake_credit = o_credit_enable;
  assign awake_estimate = o_monitor_enable || o_solver_enable;
  assign awake_work = o_solver_enable;

  assign awake_active_tables = all_on || o_solver_enable || o_credit_enable || o_placer_enable
                               || o_grant_enable || i_commit_active || engine_busy_r;
  assign awake_shadow_tables = all_on || i_shadow_access || i_commit_active;
  assign awake_lists = o_placer_enable || o_grant_enable || o_supervisor_enable;
  assign awake_supervisor = o_supervisor_enable;

  assign o_sleep_occupancy = !awake_occupancy;
  assign o_sleep_credit = !awake_credit;
  assign o_sleep_estimate = !awake_estimate;
  assign o_sleep_work = !awake_work;
  assign o_sleep_active_tables = !awake_active_tables;
  assign o_sleep_shadow_tables = !awake_shadow_tables;
  assign o_sleep_lists = !awake_lists;
  assign o_sleep_supervisor = !awake_supervisor;

  assign state_rams = awake_occupancy || awake_credit || awake_estimate || awake_work;
  assign solve_activity = o_solver_enable || o_credit_enable || state_rams;

  // ===========================================================================
  // Activity counters
  // ===========================================================================

  logic [ACTIVITY_COUNTERS-1:0]                 counted;
  logic [ACTIVITY_COUNTERS-1:0][ACTIVITY_W-1:0] counter_r;
  logic                                         read_done_r;
  logic [       ACTIVITY_W-1:0]                 read_data_r;

  always_comb begin
    counted                            = '0;
    counted[ACTIVITY_CYCLES]           = 1'b1;
    counted[ACTIVITY_SOLVER]           = o_solver_enable;
    counted[ACTIVITY_CREDIT]           = o_credit_enable;
    counted[ACTIVITY_INGRESS]          = o_ingress_enable;
    counted[ACTIVITY_MONITOR]          = o_monitor_enable;
    counted[ACTIVITY_PLACER]           = o_placer_enable;
    counted[ACTIVITY_GRANT]            = o_grant_enable;
    counted[ACTIVITY_SUPERVISOR]       = o_supervisor_enable;
    counted[ACTIVITY_STATE_RAMS]       = state_rams;
    counted[ACTIVITY_SOLVE]            = solve_activity;
    counted[ACTIVITY_GROUP_OCCUPANCY]  = awake_occupancy;
    counted[ACTIVITY_GROUP_CREDIT]     = awake_credit;
    counted[ACTIVITY_GROUP_ESTIMATE]   = awake_estimate;
    counted[ACTIVITY_GROUP_WORK]       = awake_work;
    counted[ACTIVITY_GROUP_ACTIVE]     = awake_active_tables;
    counted[ACTIVITY_GROUP_SHADOW]     = awake_shadow_tables;
    counted[ACTIVITY_GROUP_LISTS]      = awake_lists;
    counted[ACTIVITY_GROUP_SUPERVISOR] = awake_supervisor;
  end

  for (genvar index = 0; index < ACTIVITY_COUNTERS; index++) begin : g_counter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[index] <= '0;
      end else if (i_activity_clear) begin
        counter_r[index] <= '0;
      end else if (counted[index] && (counter_r[index] != '1)) begin
        counter_r[index] <= counter_r[index] + 1'b1;
      end
    end
  end

  // Host read, answered in the cycle after the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_done_r <= 1'b0;
      read_data_r <= '0;
    end else begin
      read_done_r <= i_host_read_valid && !read_done_r;
      if (i_host_read_valid && !read_done_r) begin
        read_data_r <= (32'(i_host_read_index) < ACTIVITY_COUNTERS)
                       ? counter_r[i_host_read_index] : '0;
      end
    end
  end

  assign o_host_read_done = read_done_r;
  assign o_host_read_data = read_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_held :
  assert property (@(posedge i_clk) i_rst_n && o_onu_read_valid && !i_onu_read_ready
                   |=> !i_rst_n || (o_onu_read_valid && $stable(
      {o_onu_read_port, o_onu_read_onu}
  )))
  else $error("gdb_power: ONU read withdrawn before it was taken");

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_onu_read_valid |-> (32'(o_onu_read_onu) < ONUS_PER_PORT)
                   && (32'(o_onu_read_port) < NUM_PORTS))
  else $error("gdb_power: ONU read past the table");

  a_no_cutoff_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (cutoff != '0) |-> ((cutoff & (pending_r | complete_r | open_r)) == '0)
                   && !(engine_busy_r && cutoff[engine_port_r]))
  else $error("gdb_power: cutoff while the port's awake clear is still pending");

  // The live-state hold of a solve must not stop these writes, because a
  // wake held there would be lost.
  a_wake_port_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_wake_write_valid & ~i_wake_write_ready) == '0)
  else $error("gdb_power: awake write refused by the live state");

  a_clear_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_wake_write_valid & ~o_wake_write_awake & ~(complete_r & swept_r)) == '0)
  else $error("gdb_power: awake clear before the list completed and the sweep ended");

  a_wake_from_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_wake_write_valid & o_wake_write_awake & ~i_written_valid) == '0)
  else $error("gdb_power: wake without a report write");

  a_enables_in_sweep :
  assert property (@(posedge i_clk)
                   sweep_running |-> o_solver_enable && o_credit_enable
                   && o_ingress_enable && o_monitor_enable && o_placer_enable && o_grant_enable
                   && o_supervisor_enable)
  else $error("gdb_power: a unit is disabled during reset or the initialization sweep");

  a_groups_in_sweep :
  assert property (@(posedge i_clk)
                   sweep_running |-> !o_sleep_occupancy && !o_sleep_credit
                   && !o_sleep_estimate && !o_sleep_work && !o_sleep_active_tables
                   && !o_sleep_shadow_tables && !o_sleep_lists && !o_sleep_supervisor)
  else $error("gdb_power: a RAM group sleeps during reset or the initialization sweep");

  a_groups_follow_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!o_sleep_work || !o_solver_enable) && (!o_sleep_credit || !o_credit_enable)
                   && (!o_sleep_estimate || !(o_monitor_enable || o_solver_enable))
                   && (!o_sleep_occupancy || !(i_ingress_ram_active || o_solver_enable))
                   && (!o_sleep_lists || !(o_placer_enable || o_grant_enable))
                   && (!o_sleep_supervisor || !o_supervisor_enable))
  else $error("gdb_power: a RAM group sleeps while one of its units is enabled");

  a_units_follow_activity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_solver_active || o_solver_enable) && (!i_credit_active || o_credit_enable)
                   && (!i_ingress_active || o_ingress_enable)
                   && (!i_monitor_active || o_monitor_enable)
                   && (!i_placer_active || o_placer_enable) && (!i_grant_active || o_grant_enable)
                   && (!i_supervisor_active || o_supervisor_enable))
  else $error("gdb_power: an active unit is not enabled");

  a_slot_enables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_scrub_slot |-> o_solver_enable && o_credit_enable && o_ingress_enable
                   && o_monitor_enable && o_placer_enable && o_grant_enable && o_supervisor_enable
                   && !o_sleep_occupancy && !o_sleep_credit && !o_sleep_estimate && !o_sleep_work
                   && !o_sleep_active_tables && !o_sleep_shadow_tables && !o_sleep_lists
                   && !o_sleep_supervisor)
  else $error("gdb_power: a unit is disabled or a RAM group sleeps in a scrub slot");

  a_slot_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_scrub_slot
  ) |-> o_scrub_slot [* SCRUB_SLOT_CYCLES])
  else $error("gdb_power: scrub slot shorter than its four cycles");

  a_start_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_scrub_start |-> o_scrub_slot && (scrub_cycle_r == '0))
  else $error("gdb_power: slot start outside the first cycle of a slot");

  a_no_slot_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_running |-> !o_scrub_slot)
  else $error("gdb_power: scrub slot during the initialization sweep");

  a_no_interval_write_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sweep_running |-> !i_scrub_interval_write)
  else $error("gdb_power: scrub interval written during the initialization sweep");

  // The timer compares for equality, so the interval must change only
  // through a write, which restarts it.
  a_interval_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      i_scrub_interval
  ) |-> i_scrub_interval_write || $past(
      i_scrub_interval_write
  ))
  else $error("gdb_power: scrub interval changed without a write");

  a_timer_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !scrub_off && !i_scrub_interval_write |-> (scrub_timer_r <= scrub_period))
  else $error("gdb_power: scrub timer past the interval");

  a_cycles_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && $past(
      i_rst_n
  ) && !i_activity_clear &&
      (counter_r[ACTIVITY_CYCLES] != '1) |=> counter_r[ACTIVITY_CYCLES] == $past(
      counter_r[ACTIVITY_CYCLES]
  ) + 1'b1)
  else $error("gdb_power: cycles counter skipped a cycle");
`endif

endmodule
