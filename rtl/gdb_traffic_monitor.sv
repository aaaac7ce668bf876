// =============================================================================
// gdb_traffic_monitor.sv : demand estimate of non-reporting allocations
// =============================================================================

module gdb_traffic_monitor
  import gdb_pkg::PORT_W, gdb_pkg::ALLOC_W, gdb_pkg::OCC_W, gdb_pkg::WORD_W, gdb_pkg::STREAM_W;
  import gdb_pkg::EVENT_USAGE, gdb_pkg::frame_status_t, gdb_pkg::burst_event_t;
#(
    parameter int unsigned NUM_PORTS = gdb_pkg::NUM_PORTS,
    parameter int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    parameter int unsigned GRANTS_PER_LIST = gdb_pkg::GRANTS_PER_LIST,
    parameter int unsigned USAGE_FIFO_DEPTH = 32,
    localparam int unsigned INIT_SWEEP_CYCLES = (ALLOCS_PER_PORT > 2 * GRANTS_PER_LIST) ?
                                                ALLOCS_PER_PORT : 2 * GRANTS_PER_LIST,
    localparam int unsigned INIT_COUNT_W = $clog2(INIT_SWEEP_CYCLES + 1),
    localparam int unsigned FIFO_COUNT_W = $clog2(USAGE_FIFO_DEPTH + 1),
    localparam int unsigned RAM_ADDR_W = (ALLOCS_PER_PORT > 1) ? $clog2(ALLOCS_PER_PORT) : 1
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // Power coordinator
    input  logic                                        i_enable,
    input  logic                                        i_sleep,
    output logic                                        o_active,
    // Frame timing and solver status
    input  frame_status_t [NUM_PORTS-1:0]               i_frame_status,
    input  logic          [NUM_PORTS-1:0]               i_gather_busy,
    output logic          [NUM_PORTS-1:0]               o_settled,
    // Usage events from the burst-event router
    input  logic          [NUM_PORTS-1:0]               i_usage_valid,
    output logic          [NUM_PORTS-1:0]               o_usage_ready,
    input  logic          [NUM_PORTS-1:0][STREAM_W-1:0] i_usage_event,
    output logic          [NUM_PORTS-1:0]               o_usage_error,
    // Configuration copy
    input  logic                                        i_sla_copy_valid,
    input  logic          [   PORT_W-1:0]               i_sla_copy_port,
    input  logic          [  ALLOC_W-1:0]               i_sla_copy_alloc,
    input  logic                                        i_sla_copy_enable,
    input  logic                                        i_sla_copy_reporting,
    // Solver lookup
    input  logic                                        i_lookup_valid,
    input  logic          [   PORT_W-1:0]               i_lookup_port,
    input  logic          [  ALLOC_W-1:0]               i_lookup_alloc,
    output logic          [    OCC_W-1:0]               o_lookup_estimate,
    input  logic                                        i_lookup_used,
    // Activations to the report ingress
    output logic                                        o_activate_valid,
    input  logic                                        i_activate_ready,
    output logic          [   PORT_W-1:0]               o_activate_port,
    output logic          [  ALLOC_W-1:0]               o_activate_alloc,
    // Host reads of the estimate window
    input  logic                                        i_host_read_valid,
    input  logic          [   PORT_W-1:0]               i_host_read_port,
    input  logic          [  ALLOC_W-1:0]               i_host_read_alloc,
    output logic                                        o_host_read_done,
    output logic          [         63:0]               o_host_read_data,
    output logic                                        o_host_read_error,
    // Scrub slot, injection and error report
    input  logic                                        i_scrub_slot,
    input  logic                                        i_scrub_start,
    input  logic                                        i_inject_valid,
    input  logic          [          6:0]               i_inject_instance,
    input  logic          [         11:0]               i_inject_word,
    input  logic          [          1:0]               i_inject_lane,
    input  logic          [          6:0]               i_inject_first,
    input  logic          [          6:0]               i_inject_second,
    input  logic                                        i_inject_two,
    output logic                                        o_inject_done,
    output logic          [          4:0]               o_ecc_corrected,
    output logic          [          4:0]               o_ecc_uncorrectable,
    output logic                                        o_ecc_first_valid,
    output logic          [          6:0]               o_ecc_first_instance,
    output logic          [         11:0]               o_ecc_first_word,
    output logic          [          1:0]               o_ecc_first_lane,
    output logic          [          4:0]               o_scrub_writes
);

  // ===========================================================================
  // Estimate format
  // ===========================================================================

  localparam int unsigned ESTIMATE_W = 24;
  localparam int unsigned FRACTION_W = 4;
  localparam int unsigned CODE_W = gdb_ram_code_pkg::code_width(1'b1, ESTIMATE_W, 64);
  localparam int unsigned ESTIMATE_INSTANCE = 79;
  localparam int unsigned COUNT_WAIT = 3;

  // A well-formed event never uses more than it was granted, so the used
  // words fit the width of the granted ones.
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [WORD_W-1:0]  granted;
    logic [WORD_W-1:0]  used;
  } usage_t;

  localparam int unsigned USAGE_W = $bits(usage_t);

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic [INIT_COUNT_W-1:0] init_count_r;
  logic                    sweeping;

  assign sweeping = (init_count_r != INIT_COUNT_W'(INIT_SWEEP_CYCLES));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (sweeping && i_enable) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Port lanes
  // ===========================================================================

  logic [NUM_PORTS-1:0][     ESTIMATE_W-1:0]                 read_data;
  logic [NUM_PORTS-1:0]                                      read_bad;
  logic [NUM_PORTS-1:0]                                      read_corrected;
  logic [NUM_PORTS-1:0]                                      counted;
  logic [NUM_PORTS-1:0][     RAM_ADDR_W-1:0]                 counted_addr_r;
  logic [NUM_PORTS-1:0][     COUNT_WAIT-1:0]                 count_valid_r;
  logic [NUM_PORTS-1:0][     COUNT_WAIT-1:0]                 count_lookup_r;
  logic [NUM_PORTS-1:0][     COUNT_WAIT-1:0]                 count_corrected_r;
  logic [NUM_PORTS-1:0][     COUNT_WAIT-1:0]                 count_bad_r;
  logic [NUM_PORTS-1:0][     COUNT_WAIT-1:0][RAM_ADDR_W-1:0] count_addr_r;
  logic [NUM_PORTS-1:0]                                      report_counted;
  logic [NUM_PORTS-1:0][     RAM_ADDR_W-1:0]                 report_addr;
  logic [NUM_PORTS-1:0]                                      report_corrected;
  logic [NUM_PORTS-1:0]                                      report_bad;
  logic [NUM_PORTS-1:0]                                      scrub_write;
  logic [NUM_PORTS-1:0]                                      inject_done;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0]                 activate_set;
  logic [NUM_PORTS-1:0]                                      lane_active;
  logic [NUM_PORTS-1:0]                                      error_waiting;
  logic [NUM_PORTS-1:0]                                      hold_change;
  logic [NUM_PORTS-1:0]                                      host_issue;
  logic                                                      host_inflight_r;
  logic [   PORT_W-1:0]                                      host_port_r;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lane

    // -------------------------------------------------------------------------
    // Usage FIFO
    // -------------------------------------------------------------------------

    // The monitor reads the index and the two values, and the kind in its
    // assertion.
    /* verilator lint_off UNUSEDSIGNAL */
    burst_event_t                    event_word;
    /* verilator lint_on UNUSEDSIGNAL */
    usage_t                          incoming;
    usage_t                          head;
    logic                            well_formed;
    logic                            accept;
    logic                            push_ready;
    logic                            head_valid;
    logic                            pop;
    logic         [FIFO_COUNT_W-1:0] fifo_count;
    logic                            error_r;

    assign event_word = burst_event_t'(i_usage_event[port]);
    assign incoming.alloc = event_word.alloc;
    assign incoming.granted = event_word.value_a;
    assign incoming.used = event_word.value_b[WORD_W-1:0];
    assign well_formed      = (event_word.value_a != '0)
                              && (event_word.value_b <= 24'(event_word.value_a))
                              && (32'(event_word.alloc) < ALLOCS_PER_PORT);

    assign o_usage_ready[port] = push_ready && !sweeping;
    assign accept = i_usage_valid[port] && o_usage_ready[port];

    gdb_fifo #(
        .WIDTH(USAGE_W),
        .DEPTH(USAGE_FIFO_DEPTH)
    ) u_usage_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_usage_valid[port] && !sweeping && well_formed),
        .o_push_ready(push_ready),
        .i_push_data (incoming),
        .o_pop_valid (head_valid),
        .i_pop_ready (pop),
        .o_pop_data  (head),
        .o_count     (fifo_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        error_r <= 1'b0;
      end else if (i_enable) begin
        error_r <= accept && !well_formed;
      end
    end

    assign o_usage_error[port] = error_r;

    // -------------------------------------------------------------------------
    // Hold from the cutoff
    // -------------------------------------------------------------------------

    // Events already queued at the cutoff are counted and still applied, so
    // the Gather phase sees every event taken before the cutoff cycle.
    logic                    held;
    logic [FIFO_COUNT_W-1:0] before_cutoff_r;
    logic                    cutoff;
    logic                    work_available;

    assign cutoff = i_frame_status[port].cutoff;
    assign held = i_gather_busy[port];
    assign work_available = head_valid && !sweeping
                            && (!held || (!cutoff && (before_cutoff_r != '0)));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        before_cutoff_r <= '0;
      end else if (i_enable) begin
        if (cutoff) begin
          before_cutoff_r <= fifo_count;
        end else if (held && pop) begin
          before_cutoff_r <= before_cutoff_r - 1'b1;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Monitored allocations
    // -------------------------------------------------------------------------

    logic [ALLOCS_PER_PORT-1:0] monitored_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        monitored_r <= '0;
      end else if (i_enable && i_sla_copy_valid && (i_sla_copy_port == PORT_W'(port))
                   && (32'(i_sla_copy_alloc) < ALLOCS_PER_PORT)) begin
        monitored_r[i_sla_copy_alloc] <= i_sla_copy_enable && !i_sla_copy_reporting;
      end
    end

    // -------------------------------------------------------------------------
    // Pipeline: read, load, update, write
    // -------------------------------------------------------------------------

    logic                  lookup_here;
    logic                  head_monitored;
    logic                  read_event;

    logic                  load_valid_r;
    logic [   ALLOC_W-1:0] load_alloc_r;
    logic                  load_full_r;
    logic [ESTIMATE_W-1:0] load_target_r;
    logic [ESTIMATE_W-1:0] load_estimate;

    logic                  update_valid_r;
    logic [   ALLOC_W-1:0] update_alloc_r;
    logic                  update_full_r;
    logic [ESTIMATE_W-1:0] update_target_r;
    logic [ESTIMATE_W-1:0] update_base_r;
    logic                  update_forward_r;
    logic [ESTIMATE_W-1:0] old_estimate;
    logic                  target_above;
    logic                  target_below;
    logic [ESTIMATE_W+1:0] quarter_sum;
    logic [ESTIMATE_W-1:0] quarter_floor;
    logic [ESTIMATE_W-1:0] quarter_ceiling;
    // The half step drops its last bit.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  ESTIMATE_W:0] half_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ESTIMATE_W-1:0] new_estimate;

    logic                  write_valid_r;
    logic [   ALLOC_W-1:0] write_alloc_r;
    logic [ESTIMATE_W-1:0] write_data_r;
    logic                  written_valid_r;
    logic [   ALLOC_W-1:0] written_alloc_r;
    logic [ESTIMATE_W-1:0] written_data_r;

    logic                  ram_read;
    logic [RAM_ADDR_W-1:0] ram_read_addr;
    logic                  ram_write;
    logic [RAM_ADDR_W-1:0] ram_write_addr;
    logic [ESTIMATE_W-1:0] ram_write_data;
    logic                  load_served;
    logic                  datapath_write;
    logic                  scrub_read;
    logic [RAM_ADDR_W-1:0] scrub_read_addr;
    logic                  scrub_counted;
    logic [RAM_ADDR_W-1:0] scrub_counted_addr;
    logic                  scrub_ram_write;
    logic [RAM_ADDR_W-1:0] scrub_write_addr;
    logic [ESTIMATE_W-1:0] scrub_write_data;
    logic                  scrub_write_raw;
    logic [    CODE_W-1:0] scrub_write_code;
    logic [    CODE_W-1:0] read_code;
    logic                  lookup_read_r;
    logic                  host_read_r;

    // Read stage
    assign lookup_here    = i_lookup_valid && (i_lookup_port == PORT_W'(port));
    assign pop            = work_available && !lookup_here;
    assign head_monitored = monitored_r[RAM_ADDR_W'(head.alloc)];
    assign read_event     = pop && head_monitored;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        load_valid_r    <= 1'b0;
        update_valid_r  <= 1'b0;
        write_valid_r   <= 1'b0;
        written_valid_r <= 1'b0;
      end else if (i_enable) begin
        load_valid_r    <= read_event;
        update_valid_r  <= load_valid_r;
        write_valid_r   <= update_valid_r;
        written_valid_r <= write_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable && read_event) begin
        load_alloc_r <= head.alloc;
        load_full_r <= head.used == head.granted;
        load_target_r <= (head.used == head.granted) ? ESTIMATE_W'({head.granted, 5'b00000})
                                                     : ESTIMATE_W'({head.used, 4'b0000});
      end
    end

    // Load stage. The RAM word misses the estimate being written now and
    // the one written in the last cycle, so those are taken instead. The
    // estimate of the event one stage ahead is passed on in the update
    // stage. An uncorrectable word reads as zero.
    always_comb begin
      load_estimate = read_bad[port] ? '0 : read_data[port];
      if (write_valid_r && (write_alloc_r == load_alloc_r)) begin
        load_estimate = write_data_r;
      end else if (written_valid_r && (written_alloc_r == load_alloc_r)) begin
        load_estimate = written_data_r;
      end
    end

    // The event one stage ahead is in the update stage now and in the write
    // stage next cycle, so the pass-on select is known a cycle early.
    always_ff @(posedge i_clk) begin
      if (i_enable && load_valid_r) begin
        update_alloc_r   <= load_alloc_r;
        update_full_r    <= load_full_r;
        update_target_r  <= load_target_r;
        update_base_r    <= load_estimate;
        update_forward_r <= update_valid_r && (update_alloc_r == load_alloc_r);
      end
    end

    // Update stage. It starts from flops and holds only the pass-on mux and
    // the arithmetic.
    assign old_estimate = update_forward_r ? write_data_r : update_base_r;

    // E + ((X - E) >> 1) is (E + X) >> 1, and E +- (|X - E| >> 2) is
    // (3E + X) >> 2 rounded down when rising and up when falling. The
    // rounding up adds the two low bits of the sum back, so the compare
    // drives only the final select and never an adder input.
    assign target_above = update_target_r > old_estimate;
    assign target_below = update_target_r < old_estimate;
    assign half_sum = (ESTIMATE_W + 1)'(old_estimate) + (ESTIMATE_W + 1)'(update_target_r);
    assign quarter_sum = (ESTIMATE_W + 2)'({old_estimate, 1'b0})
                         + (ESTIMATE_W + 2)'(old_estimate) + (ESTIMATE_W + 2)'(update_target_r);
    assign quarter_floor = quarter_sum[ESTIMATE_W+1:2];
    assign quarter_ceiling = quarter_floor + ESTIMATE_W'(quarter_sum[1:0] != 2'b00);

    always_comb begin
      if (update_full_r) begin
        new_estimate = target_above ? half_sum[ESTIMATE_W:1] : old_estimate;
      end else if (target_below) begin
        new_estimate = quarter_ceiling;
      end else begin
        new_estimate = quarter_floor;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable && update_valid_r) begin
        write_alloc_r <= update_alloc_r;
        write_data_r  <= new_estimate;
      end
      if (i_enable && write_valid_r) begin
        written_alloc_r <= write_alloc_r;
        written_data_r  <= write_data_r;
      end
    end

    // Write stage
    always_comb begin
      activate_set[port] = '0;
      if (write_valid_r && (write_data_r[ESTIMATE_W-1:FRACTION_W] != '0)) begin
        activate_set[port][write_alloc_r] = 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // Estimate RAM
    // -------------------------------------------------------------------------

    // Read priority: solver, event, host
    assign host_issue[port] = i_host_read_valid && (i_host_read_port == PORT_W'(port))
                              && !host_inflight_r && !sweeping && !lookup_here && !read_event;

    always_comb begin
      ram_read      = lookup_here || read_event || host_issue[port];
      ram_read_addr = RAM_ADDR_W'(i_host_read_alloc);
      if (lookup_here) begin
        ram_read_addr = RAM_ADDR_W'(i_lookup_alloc);
      end else if (read_event) begin
        ram_read_addr = RAM_ADDR_W'(head.alloc);
      end
    end

    assign ram_write      = sweeping ? ((32'(init_count_r) < ALLOCS_PER_PORT) && i_enable)
                                     : (write_valid_r && i_enable);
    // The write selects and the scrub agent leave out the enable, which
    // arrives late and is high in every slot
    assign datapath_write = sweeping ? (32'(init_count_r) < ALLOCS_PER_PORT) : write_valid_r;
    assign ram_write_addr = sweeping ? RAM_ADDR_W'(init_count_r) : RAM_ADDR_W'(write_alloc_r);
    assign ram_write_data = sweeping ? '0 : write_data_r;

    // Scrub and injection take the cycles that no other access uses
    gdb_ram_scrub #(
        .DEPTH   (ALLOCS_PER_PORT),
        .WIDTH   (ESTIMATE_W),
        .LANE_W  (64),
        .LATENCY (1),
        .INSTANCE(ESTIMATE_INSTANCE + port)
    ) u_scrub (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_slot_start        (i_scrub_start),
        .i_sleep             (1'b0),
        .i_inject_valid      (i_inject_valid),
        .i_inject_instance   (i_inject_instance),
        .i_inject_word       (i_inject_word),
        .i_inject_lane       (i_inject_lane),
        .i_inject_first      (i_inject_first),
        .i_inject_second     (i_inject_second),
        .i_inject_two        (i_inject_two),
        .i_read              (ram_read),
        .i_read_addr         (ram_read_addr),
        .i_write             (datapath_write),
        .i_write_addr        (ram_write_addr),
        .i_read_data         (read_data[port]),
        .i_read_corrected    (read_corrected[port]),
        .i_read_uncorrectable(read_bad[port]),
        .i_read_code         (read_code),
        .o_read              (scrub_read),
        .o_read_addr         (scrub_read_addr),
        .o_write             (scrub_ram_write),
        .o_write_addr        (scrub_write_addr),
        .o_write_data        (scrub_write_data),
        .o_write_raw         (scrub_write_raw),
        .o_write_code        (scrub_write_code),
        .o_counted           (scrub_counted),
        .o_counted_addr      (scrub_counted_addr),
        .o_scrub_write       (scrub_write[port]),
        .o_inject_done       (inject_done[port])
    );

    gdb_ram_1r1w #(
        .DEPTH (ALLOCS_PER_PORT),
        .WIDTH (ESTIMATE_W),
        .SECDED(1'b1),
        .LANE_W(64)
    ) u_estimate_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (i_sleep),
        .i_read              (ram_read || scrub_read),
        .i_read_addr         (ram_read ? ram_read_addr : scrub_read_addr),
        .o_read_data         (read_data[port]),
        .o_read_corrected    (read_corrected[port]),
        .o_read_uncorrectable(read_bad[port]),
        .o_read_code         (read_code),
        .i_write             (ram_write || scrub_ram_write),
        .i_write_addr        (datapath_write ? ram_write_addr : scrub_write_addr),
        .i_write_data        (datapath_write ? ram_write_data : scrub_write_data),
        .i_write_raw         (!datapath_write && scrub_write_raw),
        .i_write_code        (scrub_write_code)
    );

    // Reads that count their errors. An event read counts unless a pass-on
    // serves the event instead, and injection reads never count.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lookup_read_r <= 1'b0;
        host_read_r   <= 1'b0;
      end else if (i_enable) begin
        lookup_read_r <= lookup_here;
        host_read_r   <= host_issue[port];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable && ram_read) begin
        counted_addr_r[port] <= ram_read_addr;
      end
    end

    assign load_served = (write_valid_r && (write_alloc_r == load_alloc_r))
                         || (written_valid_r && (written_alloc_r == load_alloc_r))
                         || (update_valid_r && (update_alloc_r == load_alloc_r));
    assign counted[port] = lookup_read_r || host_read_r || scrub_counted
                           || (load_valid_r && !load_served);

    // A lookup counts only when the solver takes its estimate, which the
    // solver tells COUNT_WAIT cycles after the read data. Every count of the
    // port waits as long, so two counts of a port never meet.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_valid_r[port] <= '0;
      end else if (i_enable) begin
        count_valid_r[port] <= {count_valid_r[port][COUNT_WAIT-2:0], counted[port]};
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        count_lookup_r[port]    <= {count_lookup_r[port][COUNT_WAIT-2:0], lookup_read_r};
        count_corrected_r[port] <= {count_corrected_r[port][COUNT_WAIT-2:0], read_corrected[port]};
        count_bad_r[port]       <= {count_bad_r[port][COUNT_WAIT-2:0], read_bad[port]};
        count_addr_r[port][0]   <= scrub_counted ? scrub_counted_addr : counted_addr_r[port];
        for (int stage = 1; stage < COUNT_WAIT; stage++) begin
          count_addr_r[port][stage] <= count_addr_r[port][stage-1];
        end
      end
    end

    // Clean counts report nothing, so only a waiting error keeps the lane
    // active. A clean count left in the stages while the unit is disabled
    // moves on in later enabled cycles and reports nothing.
    assign error_waiting[port] = |(count_valid_r[port]
                                   & (count_corrected_r[port] | count_bad_r[port]));

    assign report_counted[port] = count_valid_r[port][COUNT_WAIT-1]
                                  && !(count_lookup_r[port][COUNT_WAIT-1] && !i_lookup_used);
    assign report_addr[port] = count_addr_r[port][COUNT_WAIT-1];
    assign report_corrected[port] = count_corrected_r[port][COUNT_WAIT-1];
    assign report_bad[port] = count_bad_r[port][COUNT_WAIT-1];

    assign o_settled[port] = held && !cutoff && (before_cutoff_r == '0) && !load_valid_r
                             && !update_valid_r && !write_valid_r;

    assign lane_active[port] = accept || work_available || load_valid_r || update_valid_r
                               || write_valid_r || written_valid_r || error_r || cutoff
                               || hold_change[port] || lookup_read_r || error_waiting[port];

    // -------------------------------------------------------------------------
    // Assertions
    // -------------------------------------------------------------------------

`ifndef SYNTHESIS
    a_usage_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_usage_valid[port] |-> (event_word.kind == EVENT_USAGE))
    else $error("gdb_traffic_monitor: port %0d offered a word of another kind", port);

    a_usage_held :
    assert property (@(posedge i_clk) i_rst_n && i_usage_valid[port] && !o_usage_ready[port]
                     |=> !i_rst_n || (i_usage_valid[port] && $stable(
        i_usage_event[port]
    )))
    else $error("gdb_traffic_monitor: port %0d usage word withdrawn", port);

    a_before_cutoff_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     held |-> (before_cutoff_r <= fifo_count))
    else $error("gdb_traffic_monitor: port %0d counts more held events than it holds", port);

    a_lookup_after_settle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_here |-> o_settled[port])
    else
      $error("gdb_traffic_monitor: port %0d estimate read before the events of the cutoff", port);

    a_estimate_direction :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     update_valid_r |-> (target_above ? (new_estimate >= old_estimate)
                                                      : (new_estimate <= old_estimate))
                     && (!update_full_r || (new_estimate >= old_estimate)))
    else $error("gdb_traffic_monitor: port %0d estimate moved away from its target", port);

    a_forward_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     update_valid_r |-> (update_forward_r
                                         == (write_valid_r && (write_alloc_r == update_alloc_r))))
    else $error("gdb_traffic_monitor: port %0d pass-on select disagrees", port);

    a_estimate_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     update_valid_r |-> (new_estimate <= old_estimate)
                     || (new_estimate <= update_target_r))
    else $error("gdb_traffic_monitor: port %0d estimate passed its target", port);
`endif
  end

  // ===========================================================================
  // Solver lookup
  // ===========================================================================

  logic [PORT_W-1:0] lookup_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_port_r <= '0;
    end else if (i_enable && i_lookup_valid) begin
      lookup_port_r <= i_lookup_port;
    end
  end

  assign o_lookup_estimate = read_bad[lookup_port_r] ? '0 : OCC_W'(read_data[lookup_port_r]);

  // ===========================================================================
  // Host reads
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_inflight_r <= 1'b0;
      host_port_r     <= '0;
    end else if (i_enable) begin
      host_inflight_r <= host_issue != '0;
      if (host_issue != '0) begin
        host_port_r <= i_host_read_port;
      end
    end
  end

  assign o_host_read_done = host_inflight_r;
  assign o_host_read_error = host_inflight_r && read_bad[host_port_r];
  assign o_host_read_data = read_bad[host_port_r] ? '0 : {
    32'(read_data[host_port_r][ESTIMATE_W-1:FRACTION_W]), 32'(read_data[host_port_r])
  };

  // ===========================================================================
  // Error report
  // ===========================================================================

  gdb_ecc_report #(
      .RAMS         (NUM_PORTS),
      .LANES        (1),
      .ADDR_W       (RAM_ADDR_W),
      .INSTANCE_BASE(ESTIMATE_INSTANCE)
  ) u_report (
      .i_counted           (report_counted),
      .i_addr              (report_addr),
      .i_corrected         (report_corrected),
      .i_uncorrectable     (report_bad),
      .i_scrub_write       (scrub_write),
      .o_ecc_corrected     (o_ecc_corrected),
      .o_ecc_uncorrectable (o_ecc_uncorrectable),
      .o_ecc_first_valid   (o_ecc_first_valid),
      .o_ecc_first_instance(o_ecc_first_instance),
      .o_ecc_first_word    (o_ecc_first_word),
      .o_ecc_first_lane    (o_ecc_first_lane),
      .o_scrub_writes      (o_scrub_writes)
  );

  assign o_inject_done = |inject_done;

  // ===========================================================================
  // Activations
  // ===========================================================================

  // A pending bit per allocation never blocks the estimate pipeline, and a
  // second activation of a waiting allocation merges with the first.
  localparam int unsigned GROUP_SIZE = 32;
  localparam int unsigned GROUPS = (ALLOCS_PER_PORT + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam int unsigned PADDED = GROUPS * GROUP_SIZE;

  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0]                 pending_r;
  logic [NUM_PORTS-1:0][ALLOCS_PER_PORT-1:0]                 pending_nxt;
  logic [NUM_PORTS-1:0][         GROUPS-1:0]                 summary_r;
  logic [NUM_PORTS-1:0][         GROUPS-1:0]                 summary_nxt;
  logic [NUM_PORTS-1:0][         GROUPS-1:0][GROUP_SIZE-1:0] pending_groups;
  logic [NUM_PORTS-1:0][         GROUPS-1:0][GROUP_SIZE-1:0] set_groups;
  logic [NUM_PORTS-1:0][         GROUPS-1:0]                 first_group;
  logic [NUM_PORTS-1:0][     GROUP_SIZE-1:0]                 first_member;
  logic [NUM_PORTS-1:0]                                      more_in_group;
  logic [NUM_PORTS-1:0][        ALLOC_W-1:0]                 first_alloc;
  logic [NUM_PORTS-1:0]                                      candidate;
  logic [NUM_PORTS-1:0]                                      choice_one_hot;
  logic                                                      offer_valid_r;
  logic [   PORT_W-1:0]                                      offer_port_r;
  logic [  ALLOC_W-1:0]                                      offer_alloc_r;
  logic [   PORT_W-1:0]                                      turn_r;
  logic                                                      offer_load;
  logic                                                      choice_found;
  logic [   PORT_W-1:0]                                      choice_port;
  logic [  ALLOC_W-1:0]                                      choice_alloc;

  // Bit i of the result is set when any of bits 0..i is set
  function automatic logic [GROUPS-1:0] group_prefix(logic [GROUPS-1:0] bits);
    for (int shift = 1; shift < GROUPS; shift = shift * 2) begin
      bits = bits | (bits << shift);
    end
    return bits;
  endfunction

  function automatic logic [GROUP_SIZE-1:0] member_prefix(logic [GROUP_SIZE-1:0] bits);
    for (int shift = 1; shift < GROUP_SIZE; shift = shift * 2) begin
      bits = bits | (bits << shift);
    end
    return bits;
  endfunction

  function automatic logic [ALLOC_W-1:0] alloc_number(logic [GROUPS-1:0] group_one_hot,
                                                      logic [GROUP_SIZE-1:0] member_one_hot);
    logic [ GROUP_W-1:0] group_number;
    logic [MEMBER_W-1:0] member_number;
    group_number  = '0;
    member_number = '0;
    for (int group = 0; group < GROUPS; group++) begin
      group_number = group_number | (group_one_hot[group] ? GROUP_W'(group) : '0);
    end
    for (int member = 0; member < GROUP_SIZE; member++) begin
      member_number = member_number | (member_one_hot[member] ? MEMBER_W'(member) : '0);
    end
    return ALLOC_W'(32'(group_number) * GROUP_SIZE + 32'(member_number));
  endfunction

  // Activation hold of every port, from its cutoff through its deadline
  // Marks wait for the deadline, which the ports show, and never for the end
  // of the write-back. An offer taken while the ingress is still frozen waits
  // in its FIFO behind the held words, so the order does not depend on the
  // solve's length. The cutoff strobe itself holds the port in its own cycle,
  // before the register follows.
  logic [NUM_PORTS-1:0] hold_r;
  logic [NUM_PORTS-1:0] hold_nxt;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      hold_nxt[port] = hold_r[port];
      if (!i_frame_status[port].in_sync || i_frame_status[port].deadline) begin
        hold_nxt[port] = 1'b0;
      end else if (i_frame_status[port].cutoff) begin
        hold_nxt[port] = 1'b1;
      end
    end
  end

  assign hold_change = hold_nxt ^ hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (i_enable) begin
      hold_r <= hold_nxt;
    end
  end

  // Lowest marked allocation of every port
  // The summary holds one bit per group of marks, so the port's first group
  // comes from the flops and only one group of marks is searched.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [    GROUPS-1:0] group_bits;
      logic [GROUP_SIZE-1:0] member_bits;
      logic [GROUP_SIZE-1:0] member_seen;

      pending_groups[port] = PADDED'(pending_r[port]);
      group_bits = summary_r[port];
      first_group[port] = group_bits & ~(group_prefix(group_bits) << 1);
      member_bits = '0;
      for (int group = 0; group < GROUPS; group++) begin
        member_bits = member_bits | (first_group[port][group] ? pending_groups[port][group] : '0);
      end
      member_seen = member_prefix(member_bits);
      first_member[port] = member_bits & ~(member_seen << 1);
      more_in_group[port] = (member_bits & (member_seen << 1)) != '0;
      first_alloc[port] = alloc_number(first_group[port], first_member[port]);
      candidate[port] = (summary_r[port] != '0) && !hold_r[port] && !i_frame_status[port].cutoff;
    end
  end

  // Ports take turns from the one after the last offered
  always_comb begin
    choice_found = 1'b0;
    choice_port  = '0;
    for (int offset = NUM_PORTS; offset >= 1; offset--) begin
      if (candidate[(32'(turn_r)+offset)%NUM_PORTS]) begin
        choice_found = 1'b1;
        choice_port  = PORT_W'((32'(turn_r) + offset) % NUM_PORTS);
      end
    end
    choice_alloc = first_alloc[choice_port];
    choice_one_hot = '0;
    choice_one_hot[choice_port] = choice_found;
  end

  assign offer_load = (!offer_valid_r || i_activate_ready) && choice_found;

  // Marks and summary after the offer and the new marks
  // The offered mark is the lowest of its group, so the group keeps a mark
  // only when it held more than that one.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic                              taken;
      logic [GROUPS-1:0][GROUP_SIZE-1:0] kept;

      taken = offer_load && choice_one_hot[port];
      set_groups[port] = PADDED'(activate_set[port]);
      for (int group = 0; group < GROUPS; group++) begin
        if (taken && first_group[port][group]) begin
          kept[group] = pending_groups[port][group] & ~first_member[port];
          summary_nxt[port][group] = more_in_group[port];
        end else begin
          kept[group] = pending_groups[port][group];
          summary_nxt[port][group] = summary_r[port][group];
        end
        summary_nxt[port][group] = summary_nxt[port][group] || (set_groups[port][group] != '0);
      end
      pending_nxt[port] = ALLOCS_PER_PORT'(kept | set_groups[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      summary_r     <= '0;
      offer_valid_r <= 1'b0;
      offer_port_r  <= '0;
      offer_alloc_r <= '0;
      turn_r        <= PORT_W'(NUM_PORTS - 1);
    end else if (i_enable) begin
      pending_r <= pending_nxt;
      summary_r <= summary_nxt;
      if (offer_load) begin
        offer_valid_r <= 1'b1;
        offer_port_r  <= choice_port;
        offer_alloc_r <= choice_alloc;
        turn_r        <= choice_port;
      end else if (i_activate_ready) begin
        offer_valid_r <= 1'b0;
      end
    end
  end

  assign o_activate_valid = offer_valid_r;
  assign o_activate_port = offer_port_r;
  assign o_activate_alloc = offer_alloc_r;

  // ===========================================================================
  // Activity
  // ===========================================================================

  assign o_active = sweeping || (lane_active != '0) || (candidate != '0) || offer_valid_r
                    || (i_host_read_valid && !host_inflight_r) || host_inflight_r
                    || i_lookup_valid || i_sla_copy_valid || i_scrub_slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enabled_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_active |-> i_enable)
  else $error("gdb_traffic_monitor: work pending while the unit is disabled");

  a_activate_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_activate_valid && !i_activate_ready |=> o_activate_valid && $stable(
      {o_activate_port, o_activate_alloc}
  ))
  else $error("gdb_traffic_monitor: activation withdrawn before it was taken");

  a_activate_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_activate_valid |-> (32'(o_activate_alloc) < ALLOCS_PER_PORT)
                   && (32'(o_activate_port) < NUM_PORTS))
  else $error("gdb_traffic_monitor: activation names no allocation");

  a_lookup_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lookup_valid |-> (32'(i_lookup_alloc) < ALLOCS_PER_PORT)
                   && (32'(i_lookup_port) < NUM_PORTS))
  else $error("gdb_traffic_monitor: lookup names no allocation");

  logic [NUM_PORTS-1:0][GROUPS-1:0] summary_now;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int group = 0; group < GROUPS; group++) begin
        summary_now[port][group] = pending_groups[port][group] != '0;
      end
    end
  end

  a_summary_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> (summary_r == summary_now))
  else $error("gdb_traffic_monitor: mark summary %h, marks %h", summary_r, summary_now);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_hold_assert
    a_no_offer_in_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     offer_load |-> !(choice_one_hot[port]
                                      && (hold_r[port] || i_frame_status[port].cutoff)))
    else $error("gdb_traffic_monitor: port %0d offered between its cutoff and deadline", port);
  end

  a_one_host_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(host_issue))
  else $error("gdb_traffic_monitor: two host reads issued at once");
`endif

endmodule
