// =============================================================================
// gdb_report_ingress.sv : report streams, hints, occupancy and active lists
// =============================================================================

module gdb_report_ingress
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
#(
    parameter int unsigned PORTS = NUM_PORTS,
    parameter int unsigned ALLOCS = ALLOCS_PER_PORT,
    parameter int unsigned ONUS = ONUS_PER_PORT,
    parameter  int unsigned INIT_CYCLES = (ALLOCS > 2 * GRANTS_PER_LIST) ? ALLOCS : 2 * GRANTS_PER_LIST,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_sleep_occupancy,
    input  frame_status_t  [         PORTS-1:0]             i_frame_status,
    input  port_cfg_t      [         PORTS-1:0]             i_port_cfg,
    input  logic           [         PORTS-1:0]             i_busy,
    input  logic           [         PORTS-1:0][ALLOCS-1:0] i_alloc_enable,
    input  logic           [         PORTS-1:0][ALLOCS-1:0] i_alloc_assured,
    input  logic           [         PORTS-1:0]             i_report_valid,
    output logic           [         PORTS-1:0]             o_report_ready,
    input  report_t        [         PORTS-1:0]             i_report_data,
    input  logic                                            i_hint_valid,
    output logic                                            o_hint_ready,
    input  hint_t                                           i_hint_data,
    input  logic                                            i_activate_valid,
    output logic                                            o_activate_ready,
    input  logic           [        PORT_W-1:0]             i_activate_port,
    input  logic           [       ALLOC_W-1:0]             i_activate_alloc,
    input  logic           [         PORTS-1:0]             i_bank_swap,
    input  logic                                            i_sla_copy_valid,
    input  logic           [        PORT_W-1:0]             i_sla_copy_port,
    input  logic           [       ALLOC_W-1:0]             i_sla_copy_alloc,
    input  logic                                            i_sla_copy_reporting,
    input  logic           [         ONU_W-1:0]             i_sla_copy_onu,
    input  logic                                            i_lc_copy_valid,
    input  logic           [        PORT_W-1:0]             i_lc_copy_port,
    input  logic           [       ALLOC_W-1:0]             i_lc_copy_alloc,
    input  logic                                            i_walk_start,
    input  logic           [        PORT_W-1:0]             i_walk_start_port,
    output logic                                            o_walk_valid,
    output walk_entry_t                                     o_walk_entry,
    output logic                                            o_walk_empty,
    output logic           [         PORTS-1:0]             o_cut_applied,
    input  logic                                            i_decision_valid,
    input  walk_decision_t                                  i_decision,
    input  logic                                            i_writeback_valid,
    output logic                                            o_writeback_ready,
    input  logic           [        PORT_W-1:0]             i_writeback_port,
    input  writeback_t                                      i_writeback,
    input  logic                                            i_rotation_valid,
    output logic                                            o_rotation_ready,
    input  logic           [        PORT_W-1:0]             i_rotation_port,
    input  logic                                            i_rotation_left_out,
    input  logic           [         ONU_W-1:0]             i_rotation_onu,
    input  logic           [       ALLOC_W-1:0]             i_rotation_alloc,
    input  logic                                            i_hint_read_valid,
    input  logic           [        PORT_W-1:0]             i_hint_read_port,
    input  logic           [       ALLOC_W-1:0]             i_hint_read_alloc,
    output logic           [        WORD_W-1:0]             o_hint_read_words,
    input  logic                                            i_host_read_valid,
    input  logic           [        PORT_W-1:0]             i_host_read_port,
    input  logic           [       ALLOC_W-1:0]             i_host_read_alloc,
    input  logic                                            i_host_read_word,
    output logic                                            o_host_read_done,
    output logic           [    APB_DATA_W-1:0]             o_host_read_data,
    output logic                                            o_host_read_error,
    output logic           [         PORTS-1:0]             o_written_valid,
    output logic           [         PORTS-1:0][ ONU_W-1:0] o_written_onu,
    output logic           [         PORTS-1:0][ OCC_W-1:0] o_written_occupancy,
    output logic           [         PORTS-1:0]             o_report_malformed,
    output logic                                            o_hint_malformed,
    output logic           [         PORTS-1:0]             o_hint_dropped,
    output logic                                            o_active,
    output logic                                            o_ram_active,
    output logic                                            o_init_done,
    input  logic                                            i_scrub_slot,
    input  logic                                            i_scrub_start,
    input  logic                                            i_inject_valid,
    input  logic           [RAM_INSTANCE_W-1:0]             i_inject_instance,
    input  logic           [  ERROR_WORD_W-1:0]             i_inject_word,
    input  logic           [  ERROR_LANE_W-1:0]             i_inject_lane,
    input  logic           [    CODE_BIT_W-1:0]             i_inject_first,
    input  logic           [    CODE_BIT_W-1:0]             i_inject_second,
    input  logic                                            i_inject_two,
    output logic                                            o_inject_done,
    output logic           [ ERROR_COUNT_W-1:0]             o_ecc_corrected,
    output logic           [ ERROR_COUNT_W-1:0]             o_ecc_uncorrectable,
    output logic                                            o_ecc_first_valid,
    output logic           [RAM_INSTANCE_W-1:0]             o_ecc_first_instance,
    output logic           [  ERROR_WORD_W-1:0]             o_ecc_first_word,
    output logic           [  ERROR_LANE_W-1:0]             o_ecc_first_lane,
    output logic           [ ERROR_COUNT_W-1:0]             o_scrub_writes
);

  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int unsigned PORT_IW = (PORTS > 1) ? $clog2(PORTS) : 1;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic [INIT_W-1:0] init_count_r;
  logic              init_active;
  logic              init_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (init_active) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  assign init_active = (init_count_r != INIT_W'(INIT_CYCLES));
  assign init_write  = init_active && (init_count_r < INIT_W'(ALLOCS));
  assign o_init_done = !init_active;

  // ===========================================================================
  // Scrub slot and injection command
  // ===========================================================================

  inject_t inject;

  assign inject.valid  = i_inject_valid;
  assign inject.ram    = i_inject_instance;
  assign inject.word   = i_inject_word;
  assign inject.first  = i_inject_first;
  assign inject.second = i_inject_second;
  assign inject.two    = i_inject_two;

  // ===========================================================================
  // Walk routing
  // ===========================================================================

  // Decisions trail the walk, so they follow the port of the last start
  logic [PORT_W-1:0] walk_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_port_r <= '0;
    end else if (i_walk_start) begin
      walk_port_r <= i_walk_start_port;
    end
  end

  // ===========================================================================
  // Write-back words
  // ===========================================================================

  // Each word is registered before it reaches its port, which takes it in
  // the next cycle ahead of any other work, so the stream never waits.
  logic                    writeback_valid_r;
  logic       [PORT_W-1:0] writeback_port_r;
  writeback_t              writeback_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writeback_valid_r <= 1'b0;
    end else begin
      writeback_valid_r <= i_writeback_valid && o_writeback_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_writeback_valid && o_writeback_ready) begin
      writeback_port_r <= i_writeback_port;
      writeback_r      <= i_writeback;
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic        [PORTS-1:0]       push_ready;
  logic        [PORTS-1:0]       report_ready;
  logic        [PORTS-1:0]       walk_valid;
  walk_entry_t [PORTS-1:0]       walk_entry;
  logic        [PORTS-1:0]       walk_empty;
  logic        [PORTS-1:0]       walk_active;
  logic        [PORTS-1:0]       rotation_ready;
  logic        [PORTS-1:0]       host_done;
  logic        [PORTS-1:0][31:0] host_data;
  logic        [PORTS-1:0]       host_error;
  ram_report_t [PORTS-1:0]       demand_report;
  ram_report_t [PORTS-1:0]       flight_report;
  ram_report_t [PORTS-1:0]       link_report;
  ram_report_t [PORTS-1:0]       kept_report;
  ram_report_t                   hint_report;
  logic        [PORTS-1:0]       port_active;
  logic        [PORTS-1:0]       port_ram_active;
  logic                          hints_active;
  logic                          hints_ram_active;

  assign o_activate_ready = !init_active && push_ready[PORT_IW'(i_activate_port)]
                            && !i_report_valid[PORT_IW'(i_activate_port)];

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic          report_push;
    logic          activate_push;
    ingress_word_t push_word;

    // The reset gate sits at the port only. Inside, a report taken in the
    // first reset cycle is cleared with the FIFO at the end of that cycle.
    assign report_ready[port] = push_ready[port] && !init_active;
    assign o_report_ready[port] = report_ready[port] && i_rst_n;
    assign report_push = i_report_valid[port] && report_ready[port];
    assign activate_push = i_activate_valid && o_activate_ready
                           && (i_activate_port == PORT_W'(port));

    always_comb begin
      push_word       = '0;
      push_word.stamp = i_frame_status[port].count;
      if (report_push) begin
        push_word.kind   = WORD_REPORT;
        push_word.report = i_report_data[port];
      end else begin
        push_word.kind         = WORD_ACTIVATION;
        push_word.report.alloc = i_activate_alloc;
      end
    end

    gdb_ingress_port #(
        .ALLOCS(ALLOCS),
        .ONUS  (ONUS),
        .PORT  (port)
    ) u_port (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_init_write(init_write),
        .i_init_index(INDEX_W'(init_count_r)),
        .i_sleep_occupancy(i_sleep_occupancy),
        .i_frame_status(i_frame_status[port]),
        .i_port_cfg(i_port_cfg[port]),
        .i_busy(i_busy[port]),
        .i_alloc_enable(i_alloc_enable[port]),
        .i_alloc_assured(i_alloc_assured[port]),
        .i_bank_swap(i_bank_swap[port]),
        .i_push_valid(report_push || activate_push),
        .i_push_word(push_word),
        .o_push_ready(push_ready[port]),
        .i_sla_copy_valid(i_sla_copy_valid && (i_sla_copy_port == PORT_W'(port))),
        .i_sla_copy_alloc(i_sla_copy_alloc),
        .i_sla_copy_reporting(i_sla_copy_reporting),
        .i_sla_copy_onu(i_sla_copy_onu),
        .i_walk_start(i_walk_start && (i_walk_start_port == PORT_W'(port)) && !init_active),
        .o_walk_valid(walk_valid[port]),
        .o_walk_entry(walk_entry[port]),
        .o_walk_empty(walk_empty[port]),
        .o_cut_applied(o_cut_applied[port]),
        .i_decision_valid(i_decision_valid && (walk_port_r == PORT_W'(port))),
        .i_decision(i_decision),
        .i_writeback_valid(writeback_valid_r && (writeback_port_r == PORT_W'(port))),
        .i_writeback(writeback_r),
        .i_rotation_valid(i_rotation_valid && (i_rotation_port == PORT_W'(port)) && !init_active),
        .i_rotation_left_out(i_rotation_left_out),
        .i_rotation_onu(i_rotation_onu),
        .i_rotation_alloc(i_rotation_alloc),
        .o_rotation_ready(rotation_ready[port]),
        .i_host_read_valid   (i_host_read_valid && (i_host_read_port == PORT_W'(port))
                              && !init_active),
        .i_host_read_alloc(i_host_read_alloc),
        .i_host_read_word(i_host_read_word),
        .o_host_read_done(host_done[port]),
        .o_host_read_data(host_data[port]),
        .o_host_read_error(host_error[port]),
        .o_written_valid(o_written_valid[port]),
        .o_written_onu(o_written_onu[port]),
        .o_written_occupancy(o_written_occupancy[port]),
        .o_report_malformed(o_report_malformed[port]),
        .o_walk_active(walk_active[port]),
        .o_active(port_active[port]),
        .o_ram_active(port_ram_active[port]),
        .i_slot_start(i_scrub_start),
        .i_inject(inject),
        .o_demand_report(demand_report[port]),
        .o_flight_report(flight_report[port]),
        .o_link_report(link_report[port]),
        .o_kept_report(kept_report[port])
    );
  end

  // ===========================================================================
  // Solver side outputs
  // ===========================================================================

  // Only one port walks at a time, so the entries merge by OR
  always_comb begin
    o_walk_valid = 1'b0;
    o_walk_entry = '0;
    o_walk_empty = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      o_walk_valid = o_walk_valid || walk_valid[port];
      o_walk_empty = o_walk_empty || walk_empty[port];
      if (walk_valid[port]) begin
        o_walk_entry = o_walk_entry | walk_entry[port];
      end
    end
  end

  assign o_writeback_ready = !init_active;
  assign o_rotation_ready  = !init_active && rotation_ready[PORT_IW'(i_rotation_port)];

  always_comb begin
    o_host_read_done  = 1'b0;
    o_host_read_data  = '0;
    o_host_read_error = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      o_host_read_done = o_host_read_done || host_done[port];
      if (host_done[port]) begin
        o_host_read_data  = o_host_read_data | host_data[port];
        o_host_read_error = o_host_read_error || host_error[port];
      end
    end
  end

  // ===========================================================================
  // Hints
  // ===========================================================================

  gdb_ingress_hints #(
      .PORTS (PORTS),
      .ALLOCS(ALLOCS)
  ) u_hints (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (!init_active),
      .i_init_write     (init_write),
      .i_init_index     (INDEX_W'(init_count_r)),
      .i_sleep_occupancy(i_sleep_occupancy),
      .i_frame_status   (i_frame_status),
      .i_hint_valid     (i_hint_valid),
      .o_hint_ready     (o_hint_ready),
      .i_hint_data      (i_hint_data),
      .i_bank_swap      (i_bank_swap),
      .i_sla_copy_valid (i_sla_copy_valid),
      .i_sla_copy_port  (i_sla_copy_port),
      .i_sla_copy_alloc (i_sla_copy_alloc),
      .i_lc_copy_valid  (i_lc_copy_valid),
      .i_lc_copy_port   (i_lc_copy_port),
      .i_lc_copy_alloc  (i_lc_copy_alloc),
      .i_read_valid     (i_hint_read_valid),
      .i_read_port      (i_hint_read_port),
      .i_read_alloc     (i_hint_read_alloc),
      .o_read_words     (o_hint_read_words),
      .o_malformed      (o_hint_malformed),
      .o_dropped        (o_hint_dropped),
      .o_active         (hints_active),
      .o_ram_active     (hints_ram_active),
      .i_slot_start     (i_scrub_start),
      .i_inject         (inject),
      .o_report         (hint_report)
  );

  // ===========================================================================
  // Error reports
  // ===========================================================================

  // The RAMs are listed in ascending instance order, so the first
  // uncorrectable lane of a cycle is the lowest listed one.
  localparam int unsigned RAMS = 4 * PORTS + 1;

  ram_report_t [RAMS-1:0]                     report;
  logic        [RAMS-1:0][RAM_INSTANCE_W-1:0] report_instance;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      report[port]                  = demand_report[port];
      report[PORTS+port]            = flight_report[port];
      report[2*PORTS+port]          = link_report[port];
      report[3*PORTS+port]          = kept_report[port];
      report_instance[port]         = RAM_INSTANCE_W'(INSTANCE_DEMAND + port);
      report_instance[PORTS+port]   = RAM_INSTANCE_W'(INSTANCE_FLIGHT + port);
      report_instance[2*PORTS+port] = RAM_INSTANCE_W'(INSTANCE_LINK + port);
      report_instance[3*PORTS+port] = RAM_INSTANCE_W'(INSTANCE_KEPT + port);
    end
    report[4*PORTS]          = hint_report;
    report_instance[4*PORTS] = RAM_INSTANCE_W'(INSTANCE_HINT);
  end

  always_comb begin
    o_ecc_corrected      = '0;
    o_ecc_uncorrectable  = '0;
    o_scrub_writes       = '0;
    o_inject_done        = 1'b0;
    o_ecc_first_valid    = 1'b0;
    o_ecc_first_instance = '0;
    o_ecc_first_word     = '0;
    o_ecc_first_lane     = '0;
    for (int ram = 0; ram < RAMS; ram++) begin
      o_ecc_corrected     = o_ecc_corrected + ERROR_COUNT_W'(report[ram].corrected);
      o_ecc_uncorrectable = o_ecc_uncorrectable + ERROR_COUNT_W'(report[ram].uncorrectable);
      o_scrub_writes      = o_scrub_writes + ERROR_COUNT_W'(report[ram].scrub_write);
      o_inject_done       = o_inject_done || report[ram].inject_done;
    end
    for (int ram = RAMS - 1; ram >= 0; ram--) begin
      if (report[ram].uncorrectable) begin
        o_ecc_first_valid    = 1'b1;
        o_ecc_first_instance = report_instance[ram];
        o_ecc_first_word     = report[ram].word;
      end
    end
  end

  // The write-back and walk start terms cover the flops of this level
  assign o_active = init_active || (|port_active) || hints_active || i_walk_start
                    || i_writeback_valid || writeback_valid_r || i_scrub_slot;

  // The occupancy group sleeps through cycles that only move the FIFOs and
  // control flops
  assign o_ram_active = init_active || (|port_ram_active) || hints_ram_active || i_scrub_slot;

  /* verilator lint_off UNUSEDSIGNAL */
  // Every ingress RAM has one lane, so the lane of a command is not used
  logic [ERROR_LANE_W-1:0] unused_inject_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_inject_lane = i_inject_lane;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_start |-> (walk_active == '0))
  else $error("gdb_report_ingress: walk start while a walk runs");

  a_walk_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(walk_valid | walk_empty))
  else $error("gdb_report_ingress: two ports walk at once");

  a_start_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_walk_start |-> (32'(i_walk_start_port) < PORTS))
  else $error("gdb_report_ingress: walk start of a missing port");

  a_ram_within_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_active |-> o_active)
  else $error("gdb_report_ingress: RAM access in a cycle that is not active");

  a_report_held :
  assert property (@(posedge i_clk) i_rst_n && (i_report_valid[0] && !o_report_ready[0])
                   |=> !i_rst_n || (i_report_valid[0] && $stable(
      i_report_data[0]
  )))
  else $error("gdb_report_ingress: report of port 0 changed before it was taken");

  a_writeback_held :
  assert property (@(posedge i_clk) i_rst_n && i_writeback_valid && !o_writeback_ready
                   |=> !i_rst_n || (i_writeback_valid && $stable(
      i_writeback
  )))
  else $error("gdb_report_ingress: write-back word changed before it was taken");

  a_rotation_held :
  assert property (@(posedge i_clk) i_rst_n && i_rotation_valid && !o_rotation_ready
                   |=> !i_rst_n || (i_rotation_valid && $stable(
      i_rotation_alloc
  )))
  else $error("gdb_report_ingress: rotation changed before it was taken");

  a_activation_held :
  assert property (@(posedge i_clk) i_rst_n && i_activate_valid && !o_activate_ready
                   |=> !i_rst_n || (i_activate_valid && $stable(
      i_activate_alloc
  )))
  else $error("gdb_report_ingress: activation changed before it was taken");
`endif

endmodule
