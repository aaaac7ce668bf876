// =============================================================================
// gdb_regs_live.sv : ONU live state with held writes
// =============================================================================

module gdb_regs_live
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS       = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ONUS_PER_PORT   = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned LIVE_READ_PORTS = 4,
    localparam int unsigned PORT_W          = gdb_pkg::PORT_W,
    localparam int unsigned ONU_W           = $clog2(ONUS_PER_PORT),
    localparam int unsigned EQD_W           = gdb_pkg::EQD_W
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_ready,
    input logic [NUM_PORTS-1:0]            i_solve_busy,
    input logic [NUM_PORTS-1:0]            i_live_hold,
    input logic [NUM_PORTS-1:0][EQD_W-1:0] i_eqd_limit,

    // Host
    input  logic           i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t  i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t o_response,

    // Datapath reads, data one cycle later
    input  logic               [LIVE_READ_PORTS-1:0]             i_read_valid,
    input  logic               [LIVE_READ_PORTS-1:0][PORT_W-1:0] i_read_port,
    input  logic               [LIVE_READ_PORTS-1:0][ ONU_W-1:0] i_read_onu,
    output gdb_pkg::onu_live_t [LIVE_READ_PORTS-1:0]             o_read_data,

    // Commit walk read, data one cycle later
    input  logic               [PORT_W-1:0] i_walk_port,
    input  logic               [ ONU_W-1:0] i_walk_onu,
    output gdb_pkg::onu_live_t              o_walk_data,

    // Ranging results
    input  logic [NUM_PORTS-1:0]            i_ranging_valid,
    output logic [NUM_PORTS-1:0]            o_ranging_ready,
    input  logic [NUM_PORTS-1:0][ONU_W-1:0] i_ranging_onu,
    input  logic [NUM_PORTS-1:0][EQD_W-1:0] i_ranging_eqd,
    input  logic [NUM_PORTS-1:0]            i_ranging_ranged,

    // Wake flag from the power coordinator
    input  logic [NUM_PORTS-1:0]            i_wake_valid,
    output logic [NUM_PORTS-1:0]            o_wake_ready,
    input  logic [NUM_PORTS-1:0][ONU_W-1:0] i_wake_onu,
    input  logic [NUM_PORTS-1:0]            i_wake_awake
);

  localparam int unsigned WORD_EQD_LOW = 0;
  localparam int unsigned WORD_RANGED = 24;
  localparam int unsigned WORD_POWER_LOW = 0;
  localparam int unsigned WORD_MGMT = 4;
  localparam int unsigned WORD_WAKE = 8;
  localparam int unsigned WORD_AWAKE = 12;

  gdb_pkg::onu_live_t                 live_r            [NUM_PORTS][ONUS_PER_PORT];
  gdb_pkg::onu_live_t                 host_entry;
  logic                               host_live;
  logic                               host_held;
  logic                               host_out_of_range;
  logic                               host_write;
  logic               [         31:0] host_rdata;
  logic               [NUM_PORTS-1:0] host_open;
  logic               [NUM_PORTS-1:0] solve_busy_r;
  logic               [NUM_PORTS-1:0] solve_held;

  // ===========================================================================
  // Hold-off
  // ===========================================================================

  // Host writes to a port wait while its solve runs, ranging writes from the
  // cycle after its cutoff, and both while the power coordinator drains its
  // awake clears. Awake writes are never held, because a wake that a solve
  // must see arrives before its walk.
  //
  // The cutoff cycle is the first cycle of i_solve_busy. Ranging writes stay
  // open in it because the discovery unit offers a result one cycle after
  // accepting it, and no reader of a solve reads the live state before the
  // cycle after its cutoff.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      solve_busy_r <= '0;
    end else begin
      solve_busy_r <= i_solve_busy;
    end
  end

  assign solve_held = i_solve_busy & solve_busy_r;
  assign host_open = i_ready ? ~(i_solve_busy | i_live_hold) : '0;
  assign o_ranging_ready = i_ready ? ~(solve_held | i_live_hold) : '0;
  assign o_wake_ready = {NUM_PORTS{i_ready}};

  // ===========================================================================
  // Host access
  // ===========================================================================

  assign host_live = i_request_valid && (region_e'(i_request.region) == REGION_LIVE);
  assign host_entry = live_r[i_request.port][ONU_W'(i_request.index)];
  assign host_held = host_live && i_request.write && !host_open[i_request.port];
  assign host_out_of_range = (i_request.word[0] == 1'b0) &&
                             (i_request.wdata[EQD_W-1:0] > i_eqd_limit[i_request.port]);
  assign host_write = host_live && i_request.write && !host_held && !host_out_of_range;

  always_comb begin
    host_rdata = '0;
    if (i_request.word[0] == 1'b0) begin
      host_rdata[WORD_EQD_LOW+:EQD_W] = host_entry.eqd;
      host_rdata[WORD_RANGED]         = host_entry.ranged;
    end else begin
      host_rdata[WORD_POWER_LOW+:2] = host_entry.power;
      host_rdata[WORD_MGMT]         = host_entry.mgmt_req;
      host_rdata[WORD_AWAKE]        = host_entry.awake;
    end
  end

  always_comb begin
    o_response = '0;
    if (host_live && !host_held) begin
      o_response.done  = 1'b1;
      o_response.error = i_request.write && host_out_of_range;
      o_response.rdata = i_request.write ? '0 : host_rdata;
    end
  end

  // ===========================================================================
  // Live state
  // ===========================================================================

  // Writes that meet on one ONU apply in the order host, wake, ranging.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
          live_r[port][onu] <= '0;
        end
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
          gdb_pkg::onu_live_t entry;
          entry = live_r[port][onu];
          if (host_write && (32'(i_request.port) == port) && (32'(i_request.index) == onu)) begin
            if (i_request.word[0] == 1'b0) begin
              entry.eqd    = i_request.wdata[WORD_EQD_LOW+:EQD_W];
              entry.ranged = i_request.wdata[WORD_RANGED];
            end else begin
              entry.power = i_request.wdata[WORD_POWER_LOW+:2];
              entry.mgmt_req = i_request.wdata[WORD_MGMT];
              entry.awake    = i_request.wdata[WORD_WAKE] &&
                               ((entry.power == gdb_pkg::POWER_DOZE) ||
                                (entry.power == gdb_pkg::POWER_SLEEP));
            end
          end
          if (i_wake_valid[port] && o_wake_ready[port] && (32'(i_wake_onu[port]) == onu)) begin
            if (!i_wake_awake[port]) begin
              entry.awake = 1'b0;
            end else if ((entry.power == gdb_pkg::POWER_DOZE) ||
                         (entry.power == gdb_pkg::POWER_SLEEP)) begin
              entry.awake = 1'b1;
            end
          end
          if (i_ranging_valid[port] && o_ranging_ready[port] &&
              (32'(i_ranging_onu[port]) == onu)) begin
            entry.eqd    = i_ranging_eqd[port];
            entry.ranged = i_ranging_ranged[port];
          end
          live_r[port][onu] <= entry;
        end
      end
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_read_data <= '0;
      o_walk_data <= '0;
    end else begin
      for (int read = 0; read < LIVE_READ_PORTS; read++) begin
        if (i_read_valid[read]) begin
          o_read_data[read] <= live_r[i_read_port[read]][i_read_onu[read]];
        end
      end
      o_walk_data <= live_r[i_walk_port][i_walk_onu];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    a_ranging_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ranging_valid[port] && o_ranging_ready[port] && i_ranging_ranged[port] |->
        (i_ranging_eqd[port] <= i_eqd_limit[port]))
    else $error("gdb_regs_live: ranging delay above the limit on port %0d", port);

    a_ranging_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_solve_busy[port] ##1 i_solve_busy[port] |-> !o_ranging_ready[port])
    else $error("gdb_regs_live: ranging write open after the cutoff on port %0d", port);

    a_ranging_live_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_live_hold[port] |-> !o_ranging_ready[port])
    else $error("gdb_regs_live: ranging write open during the live hold on port %0d", port);

    a_ranging_after_cutoff :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_solve_busy[port] ##1 (i_solve_busy[port] && i_ranging_valid[port])
        |-> !o_ranging_ready[port])
    else $error("gdb_regs_live: ranging write taken during the solve on port %0d", port);

    a_ranging_cutoff_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_solve_busy[port] ##1 (i_solve_busy[port] && i_ready && !i_live_hold[port])
        |-> o_ranging_ready[port])
    else $error("gdb_regs_live: ranging write closed in the cutoff cycle on port %0d", port);

    a_wake_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready |-> o_wake_ready[port])
    else $error("gdb_regs_live: awake write not taken on port %0d", port);
  end

  a_host_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_live && i_request.write &&
      (i_solve_busy[i_request.port] || i_live_hold[i_request.port]) |-> !o_response.done)
  else $error("gdb_regs_live: host live write taken during a hold");

  a_host_read_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_live |-> (32'(i_request.port) < NUM_PORTS))
  else $error("gdb_regs_live: host access to a missing port");
`endif

endmodule
