// =============================================================================
// gdb_regs_reads.sv : active SLA read data of all ports
// =============================================================================

module gdb_regs_reads #(
    parameter  int unsigned NUM_PORTS = gdb_pkg::NUM_PORTS,
    localparam int unsigned PORT_W    = gdb_pkg::PORT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read requests
    input logic              i_sla_read,
    input logic [PORT_W-1:0] i_sla_port,

    // Data of each port's SLA banks
    input gdb_pkg::sla_entry_t [NUM_PORTS-1:0] i_sla_data,
    input logic                [NUM_PORTS-1:0] i_sla_bad,

    // Read data and uncorrectable flag two cycles after the read
    output gdb_pkg::sla_entry_t o_sla_data,
    output logic                o_sla_bad
);

  logic                             sla_valid_r;
  logic                [PORT_W-1:0] sla_port_r;
  gdb_pkg::sla_entry_t              sla_data_r;
  logic                             sla_bad_r;

  // ===========================================================================
  // Port of each read and its data
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sla_valid_r <= 1'b0;
      sla_port_r  <= '0;
      sla_data_r  <= '0;
      sla_bad_r   <= 1'b0;
    end else begin
      sla_valid_r <= i_sla_read;
      if (i_sla_read) begin
        sla_port_r <= i_sla_port;
      end
      if (sla_valid_r) begin
        sla_data_r <= i_sla_data[sla_port_r];
        sla_bad_r  <= i_sla_bad[sla_port_r];
      end
    end
  end

  assign o_sla_data = sla_data_r;
  assign o_sla_bad  = sla_bad_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_port_in_range :
  assert property (@(posedge i_clk) i_rst_n |-> !i_sla_read || (32'(i_sla_port) < NUM_PORTS))
  else $error("gdb_regs_reads: SLA read of a missing port");
`endif

endmodule
