// =============================================================================
// gdb_regs_reads.sv : active table read data of all ports
// =============================================================================

module gdb_regs_reads #(
    parameter  int unsigned NUM_PORTS   = gdb_pkg::NUM_PORTS,
    parameter  int unsigned TABLE_READS = 2,
    localparam int unsigned PORT_W      = gdb_pkg::PORT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read requests
    input logic                               i_sla_read,
    input logic [     PORT_W-1:0]             i_sla_port,
    input logic [TABLE_READS-1:0]             i_onu_read,
    input logic [TABLE_READS-1:0][PORT_W-1:0] i_onu_port,
    input logic                               i_window_read,
    input logic [     PORT_W-1:0]             i_window_port,
    input logic                               i_power_read,
    input logic [     PORT_W-1:0]             i_power_port,

    // Data of each port's tables
    input gdb_pkg::sla_entry_t [NUM_PORTS-1:0]                        i_sla_data,
    input logic                [NUM_PORTS-1:0][TABLE_READS-1:0][31:0] i_onu_data,
    input logic                [NUM_PORTS-1:0][           63:0]       i_window_data,
    input logic                [NUM_PORTS-1:0][           63:0]       i_scan_data,
    input logic                [NUM_PORTS-1:0][           31:0]       i_power_data,

    // Read data: SLA two cycles after the read, the others one
    output gdb_pkg::sla_entry_t                      o_sla_data,
    output gdb_pkg::onu_entry_t    [TABLE_READS-1:0] o_onu_data,
    output gdb_pkg::window_entry_t                   o_window_data,
    output gdb_pkg::window_entry_t [  NUM_PORTS-1:0] o_scan_data,
    output gdb_pkg::onu_entry_t                      o_power_data,
    output gdb_pkg::onu_entry_t    [  NUM_PORTS-1:0] o_fallback_data
);

  logic                                              sla_valid_r;
  logic                [     PORT_W-1:0]             sla_port_r;
  gdb_pkg::sla_entry_t                               sla_data_r;
  logic                [TABLE_READS-1:0][PORT_W-1:0] onu_port_r;
  logic                [     PORT_W-1:0]             window_port_r;
  logic                [     PORT_W-1:0]             power_port_r;

  // ===========================================================================
  // Port of each read
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sla_valid_r   <= 1'b0;
      sla_port_r    <= '0;
      sla_data_r    <= '0;
      onu_port_r    <= '0;
      window_port_r <= '0;
      power_port_r  <= '0;
    end else begin
      sla_valid_r <= i_sla_read;
      if (i_sla_read) begin
        sla_port_r <= i_sla_port;
      end
      if (sla_valid_r) begin
        sla_data_r <= i_sla_data[sla_port_r];
      end
      for (int read = 0; read < TABLE_READS; read++) begin
        if (i_onu_read[read]) begin
          onu_port_r[read] <= i_onu_port[read];
        end
      end
      if (i_window_read) begin
        window_port_r <= i_window_port;
      end
      if (i_power_read) begin
        power_port_r <= i_power_port;
      end
    end
  end

  // ===========================================================================
  // Data select
  // ===========================================================================

  always_comb begin
    o_sla_data    = sla_data_r;
    o_window_data = gdb_pkg::window_entry_t'(i_window_data[window_port_r]);
    o_power_data  = gdb_pkg::onu_entry_t'(i_power_data[power_port_r]);
    for (int read = 0; read < TABLE_READS; read++) begin
      o_onu_data[read] = gdb_pkg::onu_entry_t'(i_onu_data[onu_port_r[read]][read]);
    end
  end

  // Scan and fallback reads have a port of their own, so need no select.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_scan_data[port]     = gdb_pkg::window_entry_t'(i_scan_data[port]);
      o_fallback_data[port] = gdb_pkg::onu_entry_t'(i_power_data[port]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_ports_in_range :
  assert property (@(posedge i_clk) i_rst_n |->
                   (!i_sla_read || (32'(i_sla_port) < NUM_PORTS)) &&
                   (!i_window_read || (32'(i_window_port) < NUM_PORTS)) &&
                   (!i_power_read || (32'(i_power_port) < NUM_PORTS)))
  else $error("gdb_regs_reads: read of a missing port");
`endif

endmodule
