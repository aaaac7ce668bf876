// =============================================================================
// gdb_grant_output.sv : per-port grant lists, deadline publish and fallback
// =============================================================================

module gdb_grant_output
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned PORTS        = NUM_PORTS,
    parameter  int unsigned LIST_ENTRIES = GRANTS_PER_LIST,
    localparam int unsigned PORT_SEL_W   = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned COUNT_W      = $clog2(LIST_ENTRIES + 1)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_enable,
    input  logic                                      i_list_sleep,
    input  frame_status_t [  PORTS-1:0]               i_frame_status,
    input  port_cfg_t     [  PORTS-1:0]               i_port_cfg,
    // Solver and placer
    input  logic                                      i_solve_start,
    input  logic          [ PORT_W-1:0]               i_solve_port,
    input  logic                                      i_list_write,
    output logic                                      o_list_write_ready,
    input  logic          [ PORT_W-1:0]               i_list_write_port,
    input  logic          [ENTRY_W-1:0]               i_list_write_index,
    input  list_entry_t                               i_list_write_entry,
    input  logic                                      i_list_done,
    input  logic          [ PORT_W-1:0]               i_list_done_port,
    input  logic          [COUNT_W-1:0]               i_list_done_count,
    output logic          [  PORTS-1:0]               o_abandon,
    output logic          [  PORTS-1:0]               o_fallback_event,
    // Register unit reads for the fallback, data in the next cycle
    output logic          [  PORTS-1:0]               o_onu_read,
    output logic          [  PORTS-1:0][   ONU_W-1:0] o_onu_read_index,
    input  onu_entry_t    [  PORTS-1:0]               i_onu_entry,
    input  logic          [  PORTS-1:0]               i_onu_read_bad,
    input  onu_live_t     [  PORTS-1:0]               i_onu_live,
    // Framer streams
    output logic          [  PORTS-1:0]               o_grant_valid,
    input  logic          [  PORTS-1:0]               i_grant_ready,
    output logic          [  PORTS-1:0][STREAM_W-1:0] o_grant_data,
    output logic          [  PORTS-1:0]               o_grant_last,
    output logic          [  PORTS-1:0]               o_grant_fallback,
    // Burst supervisor, data in the next cycle
    input  logic          [  PORTS-1:0]               i_supervisor_read,
    input  logic          [  PORTS-1:0]               i_supervisor_previous,
    input  logic          [  PORTS-1:0][ ENTRY_W-1:0] i_supervisor_index,
    output list_entry_t   [  PORTS-1:0]               o_supervisor_entry,
    output list_view_t    [  PORTS-1:0]               o_current,
    output list_view_t    [  PORTS-1:0]               o_previous,
    output logic                                      o_busy,
    // Scrub slot, injection and error report
    input  logic                                      i_scrub_slot,
    input  logic                                      i_scrub_start,
    input  logic                                      i_inject_valid,
    input  logic          [        6:0]               i_inject_instance,
    input  logic          [       11:0]               i_inject_word,
    input  logic          [        1:0]               i_inject_lane,
    input  logic          [        6:0]               i_inject_first,
    input  logic          [        6:0]               i_inject_second,
    input  logic                                      i_inject_two,
    output logic                                      o_inject_done,
    output logic          [        4:0]               o_ecc_corrected,
    output logic          [        4:0]               o_ecc_uncorrectable,
    output logic                                      o_ecc_first_valid,
    output logic          [        6:0]               o_ecc_first_instance,
    output logic          [       11:0]               o_ecc_first_word,
    output logic          [        1:0]               o_ecc_first_lane,
    output logic          [        4:0]               o_scrub_writes
);

  localparam int unsigned INDEX_W = (LIST_ENTRIES > 1) ? $clog2(LIST_ENTRIES) : 1;
  localparam int unsigned LANES = 2;
  localparam int unsigned INSTANCE_BASE = 84;
  localparam int unsigned BUFFERS = 2 * PORTS;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic [INDEX_W:0] init_count_r;
  logic             init_active;

  assign init_active = init_count_r != (INDEX_W + 1)'(LIST_ENTRIES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (init_active) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  logic [  PORTS-1:0]              write_ready;
  logic [  PORTS-1:0]              busy;
  logic [  PORTS-1:0]              inject_done;
  logic [BUFFERS-1:0][  LANES-1:0] count_corrected;
  logic [BUFFERS-1:0][  LANES-1:0] count_uncorrectable;
  logic [BUFFERS-1:0][INDEX_W-1:0] count_word;
  logic [BUFFERS-1:0]              scrub_written;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    grant_t               grant;
    logic   [  LANES-1:0] corrected    [2];
    logic   [  LANES-1:0] uncorrectable[2];
    logic   [INDEX_W-1:0] word         [2];

    gdb_grant_output_port #(
        .LIST_ENTRIES (LIST_ENTRIES),
        .INSTANCE_BASE(INSTANCE_BASE + 2 * port)
    ) u_port (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_enable             (i_enable),
        .i_list_sleep         (i_list_sleep),
        .i_init               (init_active),
        .i_init_index         (init_count_r[INDEX_W-1:0]),
        .i_frame_status       (i_frame_status[port]),
        .i_eqd_max            (i_port_cfg[port].eqd_max),
        .i_solve_start        (i_solve_start && (i_solve_port == PORT_W'(port))),
        .i_list_write         (i_list_write && (i_list_write_port == PORT_W'(port))),
        .o_list_write_ready   (write_ready[port]),
        .i_list_write_index   (i_list_write_index),
        .i_list_write_entry   (i_list_write_entry),
        .i_list_done          (i_list_done && (i_list_done_port == PORT_W'(port))),
        .i_list_done_count    (i_list_done_count),
        .o_abandon            (o_abandon[port]),
        .o_fallback_event     (o_fallback_event[port]),
        .o_onu_read           (o_onu_read[port]),
        .o_onu_read_index     (o_onu_read_index[port]),
        .i_onu_entry          (i_onu_entry[port]),
        .i_onu_bad            (i_onu_read_bad[port]),
        .i_onu_live           (i_onu_live[port]),
        .i_slot_start         (i_scrub_start),
        .i_inject_valid       (i_inject_valid),
        .i_inject_instance    (i_inject_instance),
        .i_inject_word        (i_inject_word),
        .i_inject_lane        (i_inject_lane),
        .i_inject_first       (i_inject_first),
        .i_inject_second      (i_inject_second),
        .i_inject_two         (i_inject_two),
        .o_inject_done        (inject_done[port]),
        .o_count_corrected    (corrected),
        .o_count_uncorrectable(uncorrectable),
        .o_count_word         (word),
        .o_scrub_written      (scrub_written[2*port+:2]),
        .o_grant_valid        (o_grant_valid[port]),
        .i_grant_ready        (i_grant_ready[port]),
        .o_grant_data         (grant),
        .o_grant_last         (o_grant_last[port]),
        .o_grant_fallback     (o_grant_fallback[port]),
        .i_supervisor_read    (i_supervisor_read[port]),
        .i_supervisor_previous(i_supervisor_previous[port]),
        .i_supervisor_index   (i_supervisor_index[port]),
        .o_supervisor_entry   (o_supervisor_entry[port]),
        .o_current            (o_current[port]),
        .o_previous           (o_previous[port]),
        .o_busy               (busy[port])
    );

    assign o_grant_data[port] = grant;

    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      assign count_corrected[2*port+buffer]     = corrected[buffer];
      assign count_uncorrectable[2*port+buffer] = uncorrectable[buffer];
      assign count_word[2*port+buffer]          = word[buffer];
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
    for (int buffer = BUFFERS - 1; buffer >= 0; buffer--) begin
      o_ecc_corrected += 5'($countones(count_corrected[buffer]));
      o_ecc_uncorrectable += 5'($countones(count_uncorrectable[buffer]));
      o_scrub_writes += 5'(scrub_written[buffer]);
      if (count_uncorrectable[buffer] != '0) begin
        o_ecc_first_valid    = 1'b1;
        o_ecc_first_instance = 7'(INSTANCE_BASE + buffer);
        o_ecc_first_word     = 12'(count_word[buffer]);
        o_ecc_first_lane     = count_uncorrectable[buffer][0] ? 2'd0 : 2'd1;
      end
    end
  end

  assign o_inject_done      = |inject_done;

  assign o_list_write_ready = write_ready[PORT_SEL_W'(i_list_write_port)];
  // Every scrub slot accesses the list buffers
  assign o_busy             = (|busy) || i_scrub_slot;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_list_write |-> (32'(i_list_write_port) < PORTS))
  else $error("gdb_grant_output: list write for port %0d", i_list_write_port);

  a_write_held :
  assert property (@(posedge i_clk) i_rst_n && i_list_write && !o_list_write_ready
                   |=> !i_rst_n || (i_list_write && $stable(
      i_list_write_entry
  ) && $stable(
      i_list_write_index
  ) && $stable(
      i_list_write_port
  )))
  else $error("gdb_grant_output: list write changed before it was taken");
`endif

endmodule
