// =============================================================================
// gdb_regs_copy.sv : configuration copy turns and stream outputs
// =============================================================================

module gdb_regs_copy #(
    parameter  int unsigned NUM_PORTS       = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    localparam int unsigned PORT_W          = gdb_pkg::PORT_W,
    localparam int unsigned ALLOC_W         = gdb_pkg::ALLOC_W,
    localparam int unsigned ONU_W           = gdb_pkg::ONU_W,
    localparam int unsigned T_ALLOC_W       = $clog2(ALLOCS_PER_PORT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Copy turns
    input  logic [NUM_PORTS-1:0] i_waiting,
    input  logic [NUM_PORTS-1:0] i_running,
    output logic [NUM_PORTS-1:0] o_start,

    // Words of each port's copy
    input logic [NUM_PORTS-1:0]                i_sla_valid,
    input logic [NUM_PORTS-1:0][T_ALLOC_W-1:0] i_sla_alloc,
    input logic [NUM_PORTS-1:0]                i_sla_enable,
    input logic [NUM_PORTS-1:0][    ONU_W-1:0] i_sla_onu,
    input logic [NUM_PORTS-1:0]                i_sla_reporting,
    input logic [NUM_PORTS-1:0]                i_lc_valid,
    input logic [NUM_PORTS-1:0][  ALLOC_W-1:0] i_lc_alloc,

    // Streams
    output logic               o_sla_copy_valid,
    output logic [ PORT_W-1:0] o_sla_copy_port,
    output logic [ALLOC_W-1:0] o_sla_copy_alloc,
    output logic               o_sla_copy_enable,
    output logic [  ONU_W-1:0] o_sla_copy_onu,
    output logic               o_sla_copy_reporting,
    output logic               o_lc_copy_valid,
    output logic [ PORT_W-1:0] o_lc_copy_port,
    output logic [ALLOC_W-1:0] o_lc_copy_alloc
);

  logic [ PORT_W-1:0] copy_port_r;
  logic               sla_copy_valid_r;
  logic [ PORT_W-1:0] sla_copy_port_r;
  logic [ALLOC_W-1:0] sla_copy_alloc_r;
  logic               sla_copy_enable_r;
  logic [  ONU_W-1:0] sla_copy_onu_r;
  logic               sla_copy_reporting_r;
  logic               lc_copy_valid_r;
  logic [ PORT_W-1:0] lc_copy_port_r;
  logic [ALLOC_W-1:0] lc_copy_alloc_r;

  function automatic logic [PORT_W-1:0] port_after(logic [PORT_W-1:0] port, int unsigned offset);
    int unsigned next;
    next = 32'(port) + offset;
    if (next >= NUM_PORTS) begin
      next = next - NUM_PORTS;
    end
    return PORT_W'(next);
  endfunction

  // ===========================================================================
  // Turns
  // ===========================================================================

  // One port copies at a time because the copies share the two streams.
  // Waiting ports start in turn from the port after the last one, which
  // bounds the wait of every port.
  always_comb begin
    o_start = '0;
    if (!(|i_running)) begin
      for (int offset = NUM_PORTS; offset >= 1; offset--) begin
        if (i_waiting[port_after(copy_port_r, offset)]) begin
          o_start = '0;
          o_start[port_after(copy_port_r, offset)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_port_r <= PORT_W'(NUM_PORTS - 1);
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (o_start[port]) begin
          copy_port_r <= PORT_W'(port);
        end
      end
    end
  end

  // ===========================================================================
  // Streams
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sla_copy_valid_r     <= 1'b0;
      sla_copy_port_r      <= '0;
      sla_copy_alloc_r     <= '0;
      sla_copy_enable_r    <= 1'b0;
      sla_copy_onu_r       <= '0;
      sla_copy_reporting_r <= 1'b0;
      lc_copy_valid_r      <= 1'b0;
      lc_copy_port_r       <= '0;
      lc_copy_alloc_r      <= '0;
    end else begin
      sla_copy_valid_r <= |i_sla_valid;
      lc_copy_valid_r  <= |i_lc_valid;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_sla_valid[port]) begin
          sla_copy_port_r      <= PORT_W'(port);
          sla_copy_alloc_r     <= ALLOC_W'(i_sla_alloc[port]);
          sla_copy_enable_r    <= i_sla_enable[port];
          sla_copy_onu_r       <= i_sla_onu[port];
          sla_copy_reporting_r <= i_sla_reporting[port];
        end
        if (i_lc_valid[port]) begin
          lc_copy_port_r  <= PORT_W'(port);
          lc_copy_alloc_r <= i_lc_alloc[port];
        end
      end
    end
  end

  assign o_sla_copy_valid     = sla_copy_valid_r;
  assign o_sla_copy_port      = sla_copy_port_r;
  assign o_sla_copy_alloc     = sla_copy_alloc_r;
  assign o_sla_copy_enable    = sla_copy_enable_r;
  assign o_sla_copy_onu       = sla_copy_onu_r;
  assign o_sla_copy_reporting = sla_copy_reporting_r;
  assign o_lc_copy_valid      = lc_copy_valid_r;
  assign o_lc_copy_port       = lc_copy_port_r;
  assign o_lc_copy_alloc      = lc_copy_alloc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_copy :
  assert property (@(posedge i_clk) i_rst_n |-> $onehot0(i_running))
  else $error("gdb_regs_copy: two configuration copies at once");

  a_copy_words_one_port :
  assert property (@(posedge i_clk) i_rst_n |-> $onehot0(i_sla_valid) && $onehot0(i_lc_valid))
  else $error("gdb_regs_copy: copy words of two ports in one cycle");

  a_start_waiting :
  assert property (@(posedge i_clk) i_rst_n |-> (o_start & ~i_waiting) == '0)
  else $error("gdb_regs_copy: copy started for a port that does not wait");
`endif

endmodule
