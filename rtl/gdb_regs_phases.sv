// =============================================================================
// gdb_regs_phases.sv : reserved capacity per port, bank and frame phase
// =============================================================================

module gdb_regs_phases #(
    parameter  int unsigned NUM_PORTS   = gdb_pkg::NUM_PORTS,
    parameter  int unsigned FRAME_WORDS = gdb_pkg::FRAME_WORDS,
    localparam int unsigned PORT_W      = gdb_pkg::PORT_W,
    localparam int unsigned PHASE_W     = gdb_pkg::PHASE_W,
    localparam int unsigned FREE_W      = 16,
    localparam int unsigned SLOTS_W     = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_sleep,
    // Commit walk
    input  logic                 i_walk_start,
    input  logic [   PORT_W-1:0] i_walk_port,
    input  logic                 i_write,
    input  logic [  PHASE_W-1:0] i_write_phase,
    input  logic [   FREE_W-1:0] i_write_free,
    input  logic [  SLOTS_W-1:0] i_write_slots,
    input  logic [          2:0] i_period_max,
    input  logic [NUM_PORTS-1:0] i_placed_valid,
    input  logic [NUM_PORTS-1:0] i_swap,
    // Solver read, data one cycle later
    input  logic                 i_read_valid,
    input  logic [   PORT_W-1:0] i_read_port,
    input  logic [  PHASE_W-1:0] i_read_frame,
    output logic [   FREE_W-1:0] o_read_free,
    output logic [  SLOTS_W-1:0] o_read_slots
);

  localparam int unsigned PHASES = 1 << PHASE_W;
  localparam int unsigned DEPTH = NUM_PORTS * 2 * PHASES;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = FREE_W + SLOTS_W;

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Each port owns two regions of the RAM. The walk writes the region of the
  // shadow bank and the swap makes it the active one, together with the
  // period and the filled flag that the walk left.
  logic [NUM_PORTS-1:0]      active_region_r;
  logic [NUM_PORTS-1:0][2:0] placed_period_r;
  logic [NUM_PORTS-1:0]      placed_filled_r;
  logic [NUM_PORTS-1:0][2:0] active_period_r;
  logic [NUM_PORTS-1:0]      active_filled_r;
  logic                      wrote_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrote_r <= 1'b0;
    end else if (i_walk_start) begin
      wrote_r <= 1'b0;
    end else if (i_write) begin
      wrote_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_region_r <= '0;
      placed_period_r <= '0;
      placed_filled_r <= '0;
      active_period_r <= '0;
      active_filled_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_placed_valid[port]) begin
          placed_period_r[port] <= i_period_max;
          placed_filled_r[port] <= wrote_r;
        end
        if (i_swap[port]) begin
          active_region_r[port] <= !active_region_r[port];
          active_period_r[port] <= placed_period_r[port];
          active_filled_r[port] <= placed_filled_r[port];
        end
      end
    end
  end

  // ===========================================================================
  // Table
  // ===========================================================================

  logic [ ADDR_W-1:0] write_addr;
  logic [ ADDR_W-1:0] read_addr;
  logic [PHASE_W-1:0] period_mask;
  logic [ENTRY_W-1:0] read_data;
  logic               read_filled_r;

  assign write_addr  = {i_walk_port, !active_region_r[i_walk_port], i_write_phase};
  assign period_mask = PHASE_W'((8'd1 << active_period_r[i_read_port]) - 8'd1);
  assign read_addr   = {i_read_port, active_region_r[i_read_port], i_read_frame & period_mask};

  gdb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_table (
      .i_clk       (i_clk),
      .i_sleep     (i_sleep),
      .i_read      (i_read_valid),
      .i_read_addr (read_addr),
      .o_read_data (read_data),
      .i_write     (i_write),
      .i_write_addr(write_addr),
      .i_write_data({i_write_slots, i_write_free})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_filled_r <= 1'b0;
    end else if (i_read_valid) begin
      read_filled_r <= active_filled_r[i_read_port];
    end
  end

  // A bank without a passed walk has no reserved window
  assign o_read_free  = read_filled_r ? read_data[FREE_W-1:0] : FREE_W'(FRAME_WORDS);
  assign o_read_slots = read_filled_r ? read_data[ENTRY_W-1:FREE_W] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_valid |-> !i_sleep)
  else $error("gdb_regs_phases: phase read while the table sleeps");

  a_write_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !i_sleep)
  else $error("gdb_regs_phases: phase write while the table sleeps");

  a_free_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_write |-> (32'(i_write_free) <= FRAME_WORDS))
  else $error("gdb_regs_phases: free capacity above the frame");

  a_write_not_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_write && i_read_valid && (i_walk_port == i_read_port)
                   |-> (write_addr != read_addr))
  else $error("gdb_regs_phases: walk wrote the active entry being read");
`endif

endmodule
