// =============================================================================
// gdb_burst_supervisor.sv : burst-event routing and burst supervision
// =============================================================================

module gdb_burst_supervisor
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter int unsigned PORTS = NUM_PORTS,
    parameter int unsigned ONUS = ONUS_PER_PORT,
    parameter int unsigned ALLOCS = ALLOCS_PER_PORT,
    parameter int unsigned PROFILES = PROFILES_PER_PORT,
    parameter  int unsigned INIT_CYCLES      = (ALLOCS > 2 * GRANTS_PER_LIST) ? ALLOCS
                                               : 2 * GRANTS_PER_LIST,
    parameter int unsigned EVENT_FIFO_DEPTH = 16,
    localparam int unsigned ONU_INDEX_W = (ONUS > 1) ? $clog2(ONUS) : 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_enable,
    input  logic i_sleep,
    output logic o_active,
    output logic o_init_done,

    // Frame timing, settings and discovery windows
    input frame_status_t  [PORTS-1:0]               i_frame_status,
    input port_cfg_t      [PORTS-1:0]               i_port_cfg,
    input profile_entry_t [PORTS-1:0][PROFILES-1:0] i_profiles,
    input logic           [PORTS-1:0]               i_serial_open,
    input logic           [PORTS-1:0]               i_ranging_open,

    // Governing lists from the grant output
    input  list_view_t  [PORTS-1:0]              i_current,
    input  list_view_t  [PORTS-1:0]              i_previous,
    output logic        [PORTS-1:0]              o_list_read,
    output logic        [PORTS-1:0]              o_list_read_previous,
    output logic        [PORTS-1:0][ENTRY_W-1:0] o_list_read_index,
    input  list_entry_t [PORTS-1:0]              i_list_entry,

    // Burst-event streams
    input  logic [PORTS-1:0]               i_burst_event_valid,
    output logic [PORTS-1:0]               o_burst_event_ready,
    input  logic [PORTS-1:0][STREAM_W-1:0] i_burst_event_data,

    // Usage and ranging words for their own units
    output logic         [PORTS-1:0] o_usage_valid,
    input  logic         [PORTS-1:0] i_usage_ready,
    output logic         [PORTS-1:0] o_ranging_valid,
    input  logic         [PORTS-1:0] i_ranging_ready,
    output burst_event_t [PORTS-1:0] o_routed_event,

    // Host reads of the supervisor window
    input  logic                  i_host_read_valid,
    input  logic [    PORT_W-1:0] i_host_read_port,
    input  logic [     ONU_W-1:0] i_host_read_onu,
    input  logic                  i_host_read_word,
    output logic                  o_host_read_done,
    output logic [APB_DATA_W-1:0] o_host_read_data,
    output logic                  o_host_read_error,

    // Burst-event errors found by the monitor and the discovery unit
    input logic [PORTS-1:0] i_usage_error,
    input logic [PORTS-1:0] i_ranging_error,

    // Port events
    output logic [PORTS-1:0] o_lost,
    output logic [PORTS-1:0] o_late,
    output logic [PORTS-1:0] o_rogue,
    output logic [PORTS-1:0] o_event_error,

    // Scrub slot, injection and error report
    input  logic        i_scrub_slot,
    input  logic        i_scrub_start,
    input  logic        i_inject_valid,
    input  logic [ 6:0] i_inject_instance,
    input  logic [11:0] i_inject_word,
    input  logic [ 1:0] i_inject_lane,
    input  logic [ 6:0] i_inject_first,
    input  logic [ 6:0] i_inject_second,
    input  logic        i_inject_two,
    output logic        o_inject_done,
    output logic [ 4:0] o_ecc_corrected,
    output logic [ 4:0] o_ecc_uncorrectable,
    output logic        o_ecc_first_valid,
    output logic [ 6:0] o_ecc_first_instance,
    output logic [11:0] o_ecc_first_word,
    output logic [ 1:0] o_ecc_first_lane,
    output logic [ 4:0] o_scrub_writes
);

  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int unsigned FIFO_CNT_W = $clog2(EVENT_FIFO_DEPTH + 1);
  localparam int unsigned BACKLOG_W = 16;
  localparam int unsigned ERROR_SRC = 4;
  localparam int unsigned INSTANCE_BASE = 92;

  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  // Supervisor FIFO word
  typedef struct packed {
    logic              ahead;
    logic [WORD_W-1:0] value_a;
    logic [ONU_W-1:0]  onu;
    logic [TAG_W-1:0]  rx_tag;
    logic [3:0]        kind;
  } supervisor_event_t;

  localparam int unsigned FIFO_W = $bits(supervisor_event_t);

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic [INIT_W-1:0] init_count_r;
  logic              init_active;
  logic              init_write;

  assign init_active = init_count_r != INIT_W'(INIT_CYCLES);
  assign init_write  = init_active && (32'(init_count_r) < ONUS);
  assign o_init_done = !init_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (init_active) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic [PORTS-1:0]                  port_active;
  logic [PORTS-1:0]                  host_done;
  logic [PORTS-1:0][ APB_DATA_W-1:0] host_data;
  logic [PORTS-1:0]                  host_error;
  logic [PORTS-1:0]                  inject_done;
  logic [PORTS-1:0]                  count_corrected;
  logic [PORTS-1:0]                  count_uncorrectable;
  logic [PORTS-1:0][ONU_INDEX_W-1:0] count_word;
  logic [PORTS-1:0]                  scrub_written;

  for (genvar port = 0; port < PORTS; port++) begin : g_port

    // Only the kind, tag, ONU, allocation and value_a of a word are checked
    // or kept here. value_b goes to the other units whole.
    burst_event_t                       stream_word;
    logic                               kind_known;
    logic                               kind_supervisor;
    logic                               malformed;
    logic                               to_supervisor;
    logic                               to_usage;
    logic                               to_ranging;
    logic                               event_ready;
    logic                               accept;
    logic              [     TAG_W-1:0] tag_ahead;
    logic                               fifo_push_ready;
    logic                               fifo_pop_valid;
    logic                               fifo_pop_ready;
    supervisor_event_t                  fifo_push_data;
    supervisor_event_t                  fifo_pop_data;
    burst_event_t                       port_event;
    logic              [FIFO_CNT_W-1:0] fifo_count;
    logic                               port_error;
    logic              [ ERROR_SRC-1:0] error_sources;
    logic              [ BACKLOG_W-1:0] backlog_r;
    logic              [   BACKLOG_W:0] backlog_sum;
    logic                               error_out;
    logic                               in_sync;
    logic                               sync_r;
    logic                               sync_stop;
    logic                               fifo_pop;
    logic              [FIFO_CNT_W-1:0] drain_r;
    logic                               held_r;
    logic                               checking;
    logic                               forget;

    // =========================================================================
    // Routing by kind
    // =========================================================================

    assign stream_word = burst_event_t'(i_burst_event_data[port]);

    assign kind_known = (stream_word.kind >= 4'(EVENT_START))
                        && (stream_word.kind <= 4'(EVENT_RANGING));
    assign kind_supervisor = (stream_word.kind == 4'(EVENT_START))
                             || (stream_word.kind == 4'(EVENT_END))
                             || (stream_word.kind == 4'(EVENT_LOSS))
                             || (stream_word.kind == 4'(EVENT_IDLE_ENERGY));

    assign malformed = !kind_known || (32'(stream_word.onu) >= ONUS)
                       || ((stream_word.kind == 4'(EVENT_USAGE)) && (32'(stream_word.alloc) >= ALLOCS));

    assign to_supervisor = !malformed && kind_supervisor;
    assign to_usage = !malformed && (stream_word.kind == 4'(EVENT_USAGE));
    assign to_ranging = !malformed && (stream_word.kind == 4'(EVENT_RANGING));

    // Ready follows the FIFO the offered word would enter. A malformed word
    // is taken and dropped. The reset gate sits at the port only, and a word
    // taken inside in the first reset cycle is cleared with the FIFOs.
    always_comb begin
      if (init_active) begin
        event_ready = 1'b0;
      end else if (to_usage) begin
        event_ready = i_usage_ready[port];
      end else if (to_ranging) begin
        event_ready = i_ranging_ready[port];
      end else if (to_supervisor) begin
        event_ready = fifo_push_ready;
      end else begin
        event_ready = 1'b1;
      end
    end

    assign o_burst_event_ready[port] = event_ready && i_rst_n;
    assign accept                    = i_burst_event_valid[port] && event_ready;
    assign o_usage_valid[port]       = i_burst_event_valid[port] && !init_active && to_usage;
    assign o_ranging_valid[port]     = i_burst_event_valid[port] && !init_active && to_ranging;
    assign o_routed_event[port]      = stream_word;

    // A tag one frame ahead of the count is stale however long the event
    // waits in the FIFO.
    assign tag_ahead                 = i_frame_status[port].count[TAG_W-1:0] + 1'b1;

    assign fifo_push_data.ahead      = stream_word.rx_tag == tag_ahead;
    assign fifo_push_data.value_a    = stream_word.value_a;
    assign fifo_push_data.onu        = stream_word.onu;
    assign fifo_push_data.rx_tag     = stream_word.rx_tag;
    assign fifo_push_data.kind       = stream_word.kind;

    gdb_fifo #(
        .WIDTH(FIFO_W),
        .DEPTH(EVENT_FIFO_DEPTH)
    ) u_events (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(accept && to_supervisor),
        .o_push_ready(fifo_push_ready),
        .i_push_data (fifo_push_data),
        .o_pop_valid (fifo_pop_valid),
        .i_pop_ready (fifo_pop_ready),
        .o_pop_data  (fifo_pop_data),
        .o_count     (fifo_count)
    );

    always_comb begin
      port_event         = '0;
      port_event.kind    = fifo_pop_data.kind;
      port_event.rx_tag  = fifo_pop_data.rx_tag;
      port_event.onu     = fifo_pop_data.onu;
      port_event.value_a = fifo_pop_data.value_a;
    end

    // =========================================================================
    // Drain at a sync loss
    // =========================================================================

    // The events taken from the stream while the port was in sync are still
    // checked after it leaves sync, so the port keeps its frames until they
    // have left the FIFO. An acquisition does not end the drain. Its frame
    // start moves the frames on as in sync, and once the drain ends the port
    // forgets the frames from before the loss, keeping the acquisition frame.
    assign in_sync   = i_frame_status[port].in_sync;
    assign sync_stop = sync_r && !in_sync;
    assign fifo_pop  = fifo_pop_valid && fifo_pop_ready;
    assign checking  = in_sync || sync_stop || (drain_r != '0);
    assign forget    = held_r && (drain_r == '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sync_r  <= 1'b0;
        drain_r <= '0;
        held_r  <= 1'b0;
      end else begin
        sync_r <= in_sync;
        if (sync_stop) begin
          drain_r <= fifo_count - FIFO_CNT_W'(fifo_pop);
        end else if (fifo_pop && (drain_r != '0)) begin
          drain_r <= drain_r - 1'b1;
        end
        if (sync_stop) begin
          held_r <= 1'b1;
        end else if (drain_r == '0) begin
          held_r <= 1'b0;
        end
      end
    end

    // =========================================================================
    // Matching and counters
    // =========================================================================

    gdb_burst_port #(
        .ONUS    (ONUS),
        .PROFILES(PROFILES),
        .INSTANCE(INSTANCE_BASE + port)
    ) u_port (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_enable             (i_enable),
        .i_sleep              (i_sleep),
        .i_init               (init_active),
        .i_init_write         (init_write),
        .i_init_index         (ONU_INDEX_W'(init_count_r)),
        .i_checking           (checking),
        .i_forget             (forget),
        .i_frame_status       (i_frame_status[port]),
        .i_port_cfg           (i_port_cfg[port]),
        .i_profiles           (i_profiles[port]),
        .i_serial_open        (i_serial_open[port]),
        .i_ranging_open       (i_ranging_open[port]),
        .i_current            (i_current[port]),
        .i_previous           (i_previous[port]),
        .i_event_valid        (fifo_pop_valid),
        .o_event_ready        (fifo_pop_ready),
        .i_event              (port_event),
        .i_event_ahead        (fifo_pop_data.ahead),
        .o_list_read          (o_list_read[port]),
        .o_list_read_previous (o_list_read_previous[port]),
        .o_list_read_index    (o_list_read_index[port]),
        .i_list_entry         (i_list_entry[port]),
        .i_host_valid         (i_host_read_valid && (i_host_read_port == PORT_W'(port))),
        .i_host_onu           (ONU_INDEX_W'(i_host_read_onu)),
        .i_host_word          (i_host_read_word),
        .o_host_done          (host_done[port]),
        .o_host_data          (host_data[port]),
        .o_host_error         (host_error[port]),
        .i_slot_start         (i_scrub_start),
        .i_inject_valid       (i_inject_valid),
        .i_inject_instance    (i_inject_instance),
        .i_inject_word        (i_inject_word),
        .i_inject_lane        (i_inject_lane),
        .i_inject_first       (i_inject_first),
        .i_inject_second      (i_inject_second),
        .i_inject_two         (i_inject_two),
        .o_inject_done        (inject_done[port]),
        .o_count_corrected    (count_corrected[port]),
        .o_count_uncorrectable(count_uncorrectable[port]),
        .o_count_word         (count_word[port]),
        .o_scrub_written      (scrub_written[port]),
        .o_lost               (o_lost[port]),
        .o_late               (o_late[port]),
        .o_rogue              (o_rogue[port]),
        .o_error              (port_error),
        .o_active             (port_active[port])
    );

    // =========================================================================
    // Burst-event errors
    // =========================================================================

    // Four sources can find an error in one cycle. The backlog gives them out
    // one per cycle, so the port's counter sees every one.
    assign error_sources = {
      accept && malformed, port_error, i_usage_error[port], i_ranging_error[port]
    };
    assign error_out = backlog_r != '0;
    assign backlog_sum = {1'b0, backlog_r} - (BACKLOG_W + 1)'(error_out)
                         + (BACKLOG_W + 1)'($countones(
        error_sources
    ));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        backlog_r <= '0;
      end else if (backlog_sum[BACKLOG_W]) begin
        backlog_r <= BACKLOG_MAX;
      end else begin
        backlog_r <= backlog_sum[BACKLOG_W-1:0];
      end
    end

    assign o_event_error[port] = error_out;

    // =========================================================================
    // Assertions
    // =========================================================================

`ifndef SYNTHESIS
    a_event_held :
    assert property (@(posedge i_clk)
        i_rst_n && i_burst_event_valid[port] && !o_burst_event_ready[port]
        |=> !i_rst_n || (i_burst_event_valid[port] && $stable(
        i_burst_event_data[port]
    )))
    else $error("gdb_burst_supervisor: burst event changed before acceptance on port %0d", port);

    a_one_route :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {to_supervisor, to_usage, to_ranging, malformed}
    ))
    else $error("gdb_burst_supervisor: word routed twice on port %0d", port);

    a_drain_in_fifo :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r <= fifo_count)
    else $error("gdb_burst_supervisor: drain past the FIFO level on port %0d", port);

    // Bound of a drain: one take per FIFO word, and two list walks and the
    // bursts of two lists after a disable, with the unit enabled throughout
    localparam int unsigned DRAIN_CYCLES = 1100;

    a_drain_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sync_stop |-> ##[1:DRAIN_CYCLES] !held_r)
    else $error("gdb_burst_supervisor: drain past its bound on port %0d", port);

    a_drain_in_acquisition_frame :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r && sync_r |-> !i_frame_status[port].frame_start)
    else $error("gdb_burst_supervisor: drain past the frame of the acquisition on port %0d", port);

    a_fifo_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) <= EVENT_FIFO_DEPTH)
    else $error("gdb_burst_supervisor: event FIFO past its depth on port %0d", port);

    a_no_ready_in_sweep :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        init_active |-> !o_burst_event_ready[port])
    else $error("gdb_burst_supervisor: stream ready during the sweep on port %0d", port);
`endif

  end

  // ===========================================================================
  // Host answer and activity
  // ===========================================================================

  always_comb begin
    o_host_read_data  = '0;
    o_host_read_error = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      if (host_done[port]) begin
        o_host_read_data  = host_data[port];
        o_host_read_error = host_error[port];
      end
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  always_comb begin
    o_ecc_corrected      = '0;
    o_ecc_uncorrectable  = '0;
    o_ecc_first_valid    = 1'b0;
    o_ecc_first_instance = '0;
    o_ecc_first_word     = '0;
    o_ecc_first_lane     = '0;
    o_scrub_writes       = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      o_ecc_corrected += 5'(count_corrected[port]);
      o_ecc_uncorrectable += 5'(count_uncorrectable[port]);
      o_scrub_writes += 5'(scrub_written[port]);
      if (count_uncorrectable[port]) begin
        o_ecc_first_valid    = 1'b1;
        o_ecc_first_instance = 7'(INSTANCE_BASE + port);
        o_ecc_first_word     = 12'(count_word[port]);
      end
    end
  end

  assign o_inject_done    = |inject_done;

  assign o_host_read_done = |host_done;
  assign o_active         = init_active || (|port_active) || i_scrub_slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_host_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(host_done))
  else $error("gdb_burst_supervisor: two host answers in one cycle");

  a_host_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_read_valid |-> (32'(i_host_read_port) < PORTS))
  else $error("gdb_burst_supervisor: host read of a missing port");
`endif

endmodule
