// =============================================================================
// gdb_solver_capacity.sv : free capacity of each port at its cutoff
// =============================================================================

module gdb_solver_capacity
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter  int unsigned PORTS        = NUM_PORTS,
    parameter  int unsigned LIST_SIZE    = GRANTS_PER_LIST,
    parameter  int unsigned PROFILES     = PROFILES_PER_PORT,
    localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic           [       PORTS-1:0]                   i_cutoff,
    input  logic           [       PORTS-1:0]                   i_abandon,
    input  frame_status_t  [       PORTS-1:0]                   i_frame_status,
    /* verilator lint_off UNUSEDSIGNAL */
    // The capacity reads the grant sizes, poll slots and discovery sizes
    input  port_cfg_t      [       PORTS-1:0]                   i_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  profile_entry_t [       PORTS-1:0][    PROFILES-1:0] i_profiles,
    input  logic           [       PORTS-1:0][       ALLOC_W:0] i_assured_allocs,
    input  logic           [       PORTS-1:0][             1:0] i_discovery_open,
    // Phase table of the register unit, data one cycle after the read
    output logic                                                o_phase_read_valid,
    output logic           [PORT_INDEX_W-1:0]                   o_phase_read_port,
    output logic           [     PHASE_W-1:0]                   o_phase_read_frame,
    input  logic           [      WORD_W-1:0]                   i_phase_free,
    input  logic           [             7:0]                   i_phase_slots,
    input  logic                                                i_phase_bad,
    // Per-port results
    output logic           [       PORTS-1:0]                   o_ready,
    output logic           [       PORTS-1:0][       SFC_W-1:0] o_frame,
    output logic signed    [       PORTS-1:0][      POOL_W-1:0] o_free,
    output logic           [       PORTS-1:0][WORK_COUNT_W-1:0] o_extra_limit
);

  // ===========================================================================
  // Phase reads
  // ===========================================================================

  // A cutoff asks for one read, and reads of ports whose cutoffs meet go
  // out one per cycle, lowest port first. An abandon drops a read that has
  // not gone out, also in its own cycle, so no read of a dropped solve lands
  // after the solver is disabled.
  logic [       PORTS-1:0]            pending_r;
  logic [       PORTS-1:0][SFC_W-1:0] frame_r;
  logic [       PORTS-1:0]            asking;
  logic [       PORTS-1:0][SFC_W-1:0] frame_now;
  logic                               issue;
  logic [PORT_INDEX_W-1:0]            issue_port;

  always_comb begin
    issue      = 1'b0;
    issue_port = '0;
    for (int port = PORTS - 1; port >= 0; port--) begin
      asking[port]    = (pending_r[port] || i_cutoff[port]) && !i_abandon[port];
      frame_now[port] = i_cutoff[port] ? (i_frame_status[port].count + 1'b1) : frame_r[port];
      if (asking[port]) begin
        issue      = 1'b1;
        issue_port = PORT_INDEX_W'(port);
      end
    end
  end

  assign o_phase_read_valid = issue;
  assign o_phase_read_port  = issue_port;
  assign o_phase_read_frame = frame_now[issue_port][PHASE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= asking;
      if (issue) begin
        pending_r[issue_port] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (i_cutoff[port]) begin
        frame_r[port] <= frame_now[port];
      end
    end
  end

  // Largest profile overhead of each port, taken at its cutoff. The profiles
  // are those of the active bank, which holds still until the solve ends.
  logic                                data_valid_r;
  logic [PORT_INDEX_W-1:0]             data_port_r;
  logic [       PORTS-1:0][WORD_W-1:0] max_overhead_r;
  logic [       PORTS-1:0][WORD_W-1:0] max_overhead;
  logic [      WORD_W-1:0]             overhead;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      max_overhead[port] = '0;
      for (int profile = 0; profile < PROFILES; profile++) begin
        overhead = profile_overhead(i_profiles[port][profile]);
        if (overhead > max_overhead[port]) begin
          max_overhead[port] = overhead;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (i_cutoff[port]) begin
        max_overhead_r[port] <= max_overhead[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      data_port_r <= issue_port;
    end
  end

  // ===========================================================================
  // Free capacity and extra-only entries
  // ===========================================================================

  // The discovery flags are valid from the cycle after the cutoff, which is
  // the data cycle at the earliest. An open discovery window is a split
  // point (S) and a grant (D).
  /* verilator lint_off UNUSEDSIGNAL */
  // Settings of the port read, of which a part is used
  port_cfg_t                                        data_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [             1:0]                   open;
  logic        [             1:0]                   open_count;
  logic        [      POOL_W-1:0]                   split_unit;
  logic        [      POOL_W-1:0]                   discovery_words;
  logic signed [      POOL_W-1:0]                   free_nxt;
  logic        [      WORD_W-1:0]                   phase_free;
  logic        [WORK_COUNT_W+2:0]                   phase_slots;
  logic signed [WORK_COUNT_W+2:0]                   entries_left;
  logic        [       PORTS-1:0]                   ready_r;
  logic signed [       PORTS-1:0][      POOL_W-1:0] free_r;
  logic        [       PORTS-1:0][WORK_COUNT_W-1:0] extra_limit_r;

  assign data_cfg = i_port_cfg[data_port_r];
  assign open = i_discovery_open[data_port_r];
  assign open_count = 2'(open[0]) + 2'(open[1]);
  assign split_unit = POOL_W'(max_overhead_r[data_port_r]) + POOL_W'(data_cfg.mgmt_words)
      + POOL_W'(data_cfg.min_grant) - 1'b1;

  assign discovery_words = (open[0] ? POOL_W'(data_cfg.serial_size) : '0)
      + (open[1] ? POOL_W'(data_cfg.ranging_size) : '0)
      + (open_count[0] ? split_unit : '0) + (open_count[1] ? {split_unit[POOL_W-2:0], 1'b0} : '0);

  // An uncorrectable phase entry gives no free capacity and a full list of
  // reserved entries, so no entry is left for extra-only allocations.
  assign phase_free = i_phase_bad ? '0 : i_phase_free;
  assign phase_slots = i_phase_bad ? (WORK_COUNT_W + 3)'(LIST_SIZE)
                                    : (WORK_COUNT_W + 3)'(i_phase_slots);

  assign free_nxt = POOL_W'(phase_free) - discovery_words;

  assign entries_left = (WORK_COUNT_W + 3)'(LIST_SIZE) - phase_slots
      - (WORK_COUNT_W + 3)'({open_count, 1'b0}) - (WORK_COUNT_W + 3)'(i_assured_allocs[data_port_r])
      - (WORK_COUNT_W + 3)'(data_cfg.poll_slots);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (i_cutoff[port] || i_abandon[port]) begin
          ready_r[port] <= 1'b0;
        end else if (data_valid_r && (data_port_r == PORT_INDEX_W'(port))) begin
          ready_r[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_valid_r) begin
      free_r[data_port_r] <= free_nxt;
      extra_limit_r[data_port_r] <= entries_left[WORK_COUNT_W+2] ? '0 : WORK_COUNT_W'(entries_left);
    end
  end

  assign o_ready       = ready_r;
  assign o_frame       = frame_r;
  assign o_free        = free_r;
  assign o_extra_limit = extra_limit_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // A port whose read for its latest cutoff has not gone out is never ready
  a_ready_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ready_r & pending_r) == '0)
  else $error("gdb_solver_capacity: port ready while its phase read waits");

  a_cutoff_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cutoff & pending_r) == '0)
  else $error("gdb_solver_capacity: cutoff while the port's phase read waits");

  a_free_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   data_valid_r && !i_phase_bad |-> (32'(i_phase_free) <= FRAME_WORDS))
  else $error("gdb_solver_capacity: phase entry above the frame");
`endif

endmodule
