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
    output logic                                      o_busy
);

  logic [PORTS-1:0] write_ready;
  logic [PORTS-1:0] busy;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    grant_t grant;

    gdb_grant_output_port #(
        .LIST_ENTRIES(LIST_ENTRIES)
    ) u_port (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_enable             (i_enable),
        .i_list_sleep         (i_list_sleep),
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
        .i_onu_live           (i_onu_live[port]),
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
  end

  assign o_list_write_ready = write_ready[PORT_SEL_W'(i_list_write_port)];
  assign o_busy             = |busy;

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
