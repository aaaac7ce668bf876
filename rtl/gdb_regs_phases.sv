// =============================================================================
// gdb_regs_phases.sv : reserved capacity per port, bank and frame phase
// =============================================================================

module gdb_regs_phases
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = gdb_pkg::NUM_PORTS,
    parameter  int unsigned FRAME_WORDS = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned INSTANCE    = 57,
    parameter  int unsigned SWEEP_W     = 9,
    localparam int unsigned PORT_W      = gdb_pkg::PORT_W,
    localparam int unsigned PHASE_W     = gdb_pkg::PHASE_W,
    localparam int unsigned FREE_W      = 16,
    localparam int unsigned SLOTS_W     = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_sleep,
    input  logic                 i_sweep,
    input  logic [  SWEEP_W-1:0] i_sweep_address,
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
    output logic [  SLOTS_W-1:0] o_read_slots,
    output logic                 o_read_bad,

    // Scrub slot and injection
    input  logic                  i_scrub_first,
    input  logic                  i_inject_valid,
    input  logic [INSTANCE_W-1:0] i_inject_instance,
    input  logic [ECC_WORD_W-1:0] i_inject_word,
    input  logic [ECC_LANE_W-1:0] i_inject_lane,
    input  logic [ ECC_BIT_W-1:0] i_inject_first,
    input  logic [ ECC_BIT_W-1:0] i_inject_second,
    input  logic                  i_inject_two,
    output logic                  o_inject_done,

    // Counted lane and scrub write
    output logic                  o_ecc_corrected,
    output logic                  o_ecc_uncorrectable,
    output logic [ECC_WORD_W-1:0] o_ecc_word,
    output logic                  o_scrub_write
);

  localparam int unsigned PHASES = 1 << PHASE_W;
  localparam int unsigned DEPTH = NUM_PORTS * 2 * PHASES;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = FREE_W + SLOTS_W;
  localparam int unsigned CODE_W = ENTRY_W + gdb_secded_pkg::check_width(ENTRY_W);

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
  logic [ CODE_W-1:0] read_code;
  logic               read_corrected;
  logic               read_uncorrectable;
  logic               read_filled_r;
  logic               ram_read;
  logic [ ADDR_W-1:0] ram_read_addr;
  logic               ram_write;
  logic [ ADDR_W-1:0] ram_write_addr;
  logic [ENTRY_W-1:0] ram_write_data;

  assign write_addr  = {i_walk_port, !active_region_r[i_walk_port], i_write_phase};
  assign period_mask = PHASE_W'((8'd1 << active_period_r[i_read_port]) - 8'd1);
  assign read_addr   = {i_read_port, active_region_r[i_read_port], i_read_frame & period_mask};

  // ===========================================================================
  // Scrub and injection
  // ===========================================================================

  // The solver's read and the walk's write come first. A slot reads in s,
  // takes the data in s + 1 and writes in s + 2.
  logic              inject_here;
  logic              scrub_read;
  logic              inject_read;
  logic [ADDR_W-1:0] scrub_address_r;
  logic              scrub_data_r;
  logic              scrub_stage_r;
  logic              scrub_inject_r;
  logic              scrub_fix_r;
  logic              scrub_dropped_r;
  logic [ADDR_W-1:0] scrub_word_r;
  logic [ENTRY_W-1:0] scrub_wdata_r;
  logic [CODE_W-1:0] scrub_code_r;
  logic [CODE_W-1:0] flip;
  logic              scrub_write;
  logic              counted_r;
  logic [ADDR_W-1:0] counted_addr_r;

  assign inject_here = i_inject_valid && (32'(i_inject_instance) == INSTANCE) &&
      (32'(i_inject_word) < DEPTH) && (i_inject_lane == '0) && (32'(i_inject_first) < CODE_W) &&
      (!i_inject_two || ((32'(i_inject_second) < CODE_W) && (i_inject_second != i_inject_first)));

  logic [ADDR_W-1:0] slot_address;
  assign slot_address = inject_here ? ADDR_W'(i_inject_word) : scrub_address_r;

  logic slot_free;
  assign slot_free = i_scrub_first && !i_sleep && !i_read_valid &&
                     !(i_write && (write_addr == slot_address));

  assign inject_read = slot_free && inject_here;
  assign scrub_read  = slot_free && !inject_here;

  always_comb begin
    flip = '0;
    flip[i_inject_first[$clog2(CODE_W)-1:0]] = 1'b1;
    if (i_inject_two) begin
      flip[i_inject_second[$clog2(CODE_W)-1:0]] = 1'b1;
    end
  end

  assign scrub_write = scrub_stage_r && !i_write && !scrub_dropped_r && !i_sleep &&
                       !(i_read_valid && (read_addr == scrub_word_r)) &&
                       (scrub_inject_r ? i_inject_valid : scrub_fix_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_address_r <= '0;
      scrub_data_r    <= 1'b0;
      scrub_stage_r   <= 1'b0;
      scrub_inject_r  <= 1'b0;
      scrub_fix_r     <= 1'b0;
      scrub_dropped_r <= 1'b0;
      scrub_word_r    <= '0;
      counted_r       <= 1'b0;
      counted_addr_r  <= '0;
    end else begin
      scrub_data_r  <= scrub_read || inject_read;
      scrub_stage_r <= scrub_data_r;
      counted_r     <= (i_read_valid && active_filled_r[i_read_port]) || scrub_read;
      if (i_read_valid) begin
        counted_addr_r <= read_addr;
      end else if (scrub_read) begin
        counted_addr_r <= scrub_address_r;
      end
      if (scrub_read) begin
        scrub_address_r <= scrub_address_r + 1'b1;
      end
      if (scrub_read || inject_read) begin
        scrub_inject_r  <= inject_read;
        scrub_word_r    <= slot_address;
        scrub_dropped_r <= 1'b0;
      end else if (i_write && (write_addr == scrub_word_r)) begin
        scrub_dropped_r <= 1'b1;
      end
      if (scrub_data_r) begin
        scrub_fix_r <= read_corrected;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_data_r) begin
      scrub_wdata_r <= read_data;
      scrub_code_r  <= read_code ^ flip;
    end
  end

  assign ram_read       = i_read_valid || scrub_read || inject_read;
  assign ram_read_addr  = i_read_valid ? read_addr : slot_address;
  assign ram_write      = i_write || scrub_write;
  assign ram_write_addr = i_write ? write_addr : scrub_word_r;
  assign ram_write_data = i_write ? {i_write_slots, i_write_free} : scrub_wdata_r;

  // The sweep writes one word of each slice per cycle, so the table is cut
  // into slices no deeper than the sweep, which clear together.
  localparam int unsigned SLICE_DEPTH = (DEPTH < 2 ** SWEEP_W) ? DEPTH : 2 ** SWEEP_W;
  localparam int unsigned SLICES = (DEPTH + SLICE_DEPTH - 1) / SLICE_DEPTH;
  localparam int unsigned SLICE_ADDR_W = $clog2(SLICE_DEPTH);
  localparam int unsigned SLICE_SEL_W = (SLICES > 1) ? $clog2(SLICES) : 1;

  logic [ SLICE_SEL_W-1:0] read_slice;
  logic [ SLICE_SEL_W-1:0] read_slice_r;
  logic [ SLICE_SEL_W-1:0] write_slice;
  logic [ ENTRY_W-1:0]     slice_data         [SLICES];
  logic [  CODE_W-1:0]     slice_code         [SLICES];
  logic                    slice_corrected    [SLICES];
  logic                    slice_uncorrectable[SLICES];

  if (SLICES > 1) begin : g_slice_select
    assign read_slice  = ram_read_addr[ADDR_W-1:SLICE_ADDR_W];
    assign write_slice = ram_write_addr[ADDR_W-1:SLICE_ADDR_W];
  end else begin : g_one_slice
    assign read_slice  = '0;
    assign write_slice = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_slice_r <= '0;
    end else if (ram_read) begin
      read_slice_r <= read_slice;
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic                    read;
    logic                    write;
    logic [SLICE_ADDR_W-1:0] slice_write_addr;

    assign read = ram_read && (read_slice == SLICE_SEL_W'(slice));
    always_comb begin
      if (i_sweep) begin
        write      = (32'(i_sweep_address) < SLICE_DEPTH);
        slice_write_addr = SLICE_ADDR_W'(i_sweep_address);
      end else begin
        write      = ram_write && (write_slice == SLICE_SEL_W'(slice));
        slice_write_addr = ram_write_addr[SLICE_ADDR_W-1:0];
      end
    end

    gdb_ram_1r1w #(
        .DEPTH (SLICE_DEPTH),
        .WIDTH (ENTRY_W),
        .SECDED(1'b1),
        .LANE_W(ENTRY_W)
    ) u_table (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (i_sleep),
        .i_read              (read),
        .i_read_addr         (ram_read_addr[SLICE_ADDR_W-1:0]),
        .o_read_data         (slice_data[slice]),
        .o_read_corrected    (slice_corrected[slice]),
        .o_read_uncorrectable(slice_uncorrectable[slice]),
        .o_read_code         (slice_code[slice]),
        .i_write             (write),
        .i_write_addr        (slice_write_addr),
        .i_write_data        (i_sweep ? '0 : ram_write_data),
        .i_write_raw         (!i_sweep && !i_write && scrub_inject_r),
        .i_write_code        (scrub_code_r)
    );
  end

  assign read_data          = slice_data[read_slice_r];
  assign read_code          = slice_code[read_slice_r];
  assign read_corrected     = slice_corrected[read_slice_r];
  assign read_uncorrectable = slice_uncorrectable[read_slice_r];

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
  assign o_read_bad   = read_filled_r && read_uncorrectable;

  assign o_ecc_corrected     = counted_r && read_corrected;
  assign o_ecc_uncorrectable = counted_r && read_uncorrectable;
  assign o_ecc_word          = ECC_WORD_W'(counted_addr_r);
  assign o_scrub_write       = scrub_write && !scrub_inject_r;
  assign o_inject_done       = scrub_write && scrub_inject_r;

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
