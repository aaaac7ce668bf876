// =============================================================================
// gdb_regs_store.sv : ONU and window RAMs of all ports and banks
// =============================================================================

module gdb_regs_store
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS        = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ONUS_PER_PORT    = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT = gdb_pkg::WINDOWS_PER_PORT,
    parameter  int unsigned SWEEP_W          = 9,
    localparam int unsigned PORT_W           = gdb_pkg::PORT_W,
    localparam int unsigned ONU_W            = $clog2(ONUS_PER_PORT),
    localparam int unsigned WINDOW_W         = $clog2(WINDOWS_PER_PORT),
    localparam int unsigned READ_PORTS       = 2
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_sweep,
    input logic [  SWEEP_W-1:0] i_sweep_address,
    input logic                 i_active_sleep,
    input logic                 i_shadow_sleep,
    input logic [NUM_PORTS-1:0] i_active_bank,

    // Host access to the shadow ONU and window tables
    input  logic                 i_request_valid,
    // Only the request fields of the two tables are decoded here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t        i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t       o_response,
    input  logic [NUM_PORTS-1:0] i_commit_busy,
    input  logic [NUM_PORTS-1:0] i_read_hold,

    // Commit walk over the shadow bank of one port
    input  logic [  PORT_W-1:0] i_walk_port,
    input  logic                i_walk_onu_read,
    input  logic [   ONU_W-1:0] i_walk_onu_index,
    output logic [        31:0] o_walk_onu_data,
    input  logic                i_walk_window_read,
    input  logic [WINDOW_W-1:0] i_walk_window_index,
    output logic [        63:0] o_walk_window_data,

    // Background copy of one port at a time, and its latency-critical words
    input  logic                                        i_copy_start,
    input  logic [   PORT_W-1:0]                        i_copy_port,
    output logic [NUM_PORTS-1:0]                        o_copy_running,
    output logic [NUM_PORTS-1:0]                        o_lc_copy_valid,
    output logic [NUM_PORTS-1:0][gdb_pkg::ALLOC_W-1:0] o_lc_copy_alloc,

    // Solver and placer reads, data one cycle later
    input  logic                   [READ_PORTS-1:0]               i_onu_read,
    input  logic                   [READ_PORTS-1:0][  PORT_W-1:0] i_onu_port,
    input  logic                   [READ_PORTS-1:0][   ONU_W-1:0] i_onu_index,
    output gdb_pkg::onu_entry_t    [READ_PORTS-1:0]               o_onu_data,
    input  logic                                                  i_window_read,
    input  logic                   [    PORT_W-1:0]               i_window_port,
    input  logic                   [  WINDOW_W-1:0]               i_window_index,
    output gdb_pkg::window_entry_t                                o_window_data,

    // Fallback reads, one per port, data one cycle later
    input  logic                [NUM_PORTS-1:0]            i_fallback_read,
    input  logic                [NUM_PORTS-1:0][ONU_W-1:0] i_fallback_index,
    output gdb_pkg::onu_entry_t [NUM_PORTS-1:0]            o_fallback_data,

    // Wake sweep reads on the shared copy, taken when ready
    output logic                                           o_power_ready,
    input  logic                                           i_power_read,
    input  logic                [   PORT_W-1:0]            i_power_port,
    input  logic                [    ONU_W-1:0]            i_power_index,
    output gdb_pkg::onu_entry_t                            o_power_data
);

  // ===========================================================================
  // Shapes
  // ===========================================================================

  // An ONU word holds four entries of one port and bank, a window word one
  // window. Addresses are {port, bank, index}.
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 16;
  localparam int unsigned LANE_SEL_W = $clog2(LANES);
  localparam int unsigned WORD_W = LANES * LANE_W;
  localparam int unsigned ONU_WORD_W = ONU_W - LANE_SEL_W;
  localparam int unsigned ONU_ADDR_W = PORT_W + 1 + ONU_WORD_W;
  localparam int unsigned ONU_WORDS = NUM_PORTS * 2 * (ONUS_PER_PORT / LANES);
  localparam int unsigned WINDOW_ADDR_W = PORT_W + 1 + WINDOW_W;
  localparam int unsigned WINDOW_WORDS = NUM_PORTS * 2 * WINDOWS_PER_PORT;
  localparam int unsigned FALLBACK_ADDR_W = 1 + ONU_WORD_W;
  localparam int unsigned FALLBACK_WORDS = 2 * (ONUS_PER_PORT / LANES);
  localparam int unsigned ONU_COPIES = 3;

  // ONU copies
  localparam int unsigned ONU_SOLVER = 0;
  localparam int unsigned ONU_PLACER = 1;
  localparam int unsigned ONU_SHARED = 2;

  // Window copies
  localparam int unsigned WINDOW_PLACER = 0;
  localparam int unsigned WINDOW_WALK = 1;

  if ((ONU_WORDS > 2 ** SWEEP_W) || (WINDOW_WORDS > 2 ** SWEEP_W)) begin : g_sweep_check
    $error("gdb_regs_store: the initialization sweep is shorter than the table RAMs");
  end

  // Stored ONU entry: enable, wake period, wake phase and profile. The
  // reserved bits are not stored, and an ONU address drops the lane bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LANE_W-1:0] onu_pack(gdb_pkg::onu_entry_t entry);
    return LANE_W'({entry.enable, entry.wake_log2, entry.wake_phase, entry.profile});
  endfunction

  function automatic gdb_pkg::onu_entry_t onu_unpack(logic [LANE_W-1:0] lane);
    gdb_pkg::onu_entry_t entry;
    entry            = '0;
    entry.profile    = lane[1:0];
    entry.wake_phase = lane[9:2];
    entry.wake_log2  = lane[13:10];
    entry.enable     = lane[14];
    return entry;
  endfunction

  function automatic logic [ONU_ADDR_W-1:0] onu_address(logic [PORT_W-1:0] port, logic bank,
                                                        logic [ONU_W-1:0] onu);
    return {port, bank, onu[ONU_W-1:LANE_SEL_W]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [WINDOW_ADDR_W-1:0] window_address(logic [PORT_W-1:0] port, logic bank,
                                                              logic [WINDOW_W-1:0] window);
    return {port, bank, window};
  endfunction

  function automatic gdb_pkg::onu_entry_t onu_lane(logic [WORD_W-1:0] word,
                                                   logic [LANE_SEL_W-1:0] lane);
    return onu_unpack(word[lane*LANE_W+:LANE_W]);
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                      sleep;

  // RAM read ports and data
  logic [  ONU_COPIES-1:0]                   onu_read;
  logic [  ONU_COPIES-1:0][  ONU_ADDR_W-1:0] onu_read_address;
  logic [  ONU_COPIES-1:0][      WORD_W-1:0] onu_rdata;
  logic [             1:0]                   window_read;
  logic [             1:0][WINDOW_ADDR_W-1:0] window_read_address;
  logic [             1:0][      WORD_W-1:0] window_rdata;
  logic [   NUM_PORTS-1:0][      WORD_W-1:0] fallback_rdata;
  logic [   NUM_PORTS-1:0][  LANE_SEL_W-1:0] fallback_lane_r;

  // Write ports, one schedule per table
  logic                                      onu_write;
  logic [  ONU_ADDR_W-1:0]                   onu_write_address;
  logic [      WORD_W-1:0]                   onu_wdata;
  logic [      WORD_W-1:0]                   onu_wmask;
  logic                                      window_write;
  logic [WINDOW_ADDR_W-1:0]                  window_write_address;
  logic [      WORD_W-1:0]                   window_wdata;
  logic [      WORD_W-1:0]                   window_wmask;

  // Writes as they reach the RAMs, one cycle after the write port
  logic                                      onu_write_r;
  logic [  ONU_ADDR_W-1:0]                   onu_write_address_r;
  logic                                      window_write_r;
  logic [WINDOW_ADDR_W-1:0]                  window_write_address_r;

  // Lane of each ONU read
  logic [  ONU_COPIES-1:0][  LANE_SEL_W-1:0] onu_lane_r;

  // Host
  logic                                      host_onu;
  logic                                      host_window;
  logic                                      host_table;
  logic                                      host_write;
  logic                                      host_refused;
  logic                                      host_read_onu;
  logic                                      host_read_window;
  logic                                      host_read_pending_r;
  logic                                      host_onu_landing;
  logic                                      host_window_landing;
  logic [   PORT_W-1:0]                      host_port;
  logic                                      host_bank;
  logic [       31:0]                        host_wdata;

  // Background copy
  logic [   PORT_W-1:0]                      copy_port_r;
  logic                                      copy_bank;
  logic                                      onu_copy_pending_r;
  logic [ ONU_WORD_W-1:0]                    onu_copy_address_r;
  logic                                      onu_copy_word_r;
  logic [ ONU_WORD_W-1:0]                    onu_copy_word_address_r;
  logic                                      onu_copy_held_r;
  logic [     WORD_W-1:0]                    onu_copy_held_data_r;
  logic                                      onu_copy_write;
  logic                                      onu_copy_blocked;
  logic                                      onu_copy_read;
  logic [     WORD_W-1:0]                    onu_copy_data;
  logic                                      window_copy_pending_r;
  logic [   WINDOW_W-1:0]                    window_copy_address_r;
  logic                                      window_copy_word_r;
  logic [   WINDOW_W-1:0]                    window_copy_word_address_r;
  logic                                      window_copy_held_r;
  logic [     WORD_W-1:0]                    window_copy_held_data_r;
  logic                                      window_copy_write;
  logic                                      window_copy_blocked;
  logic                                      window_copy_read;
  logic [     WORD_W-1:0]                    window_copy_data;
  logic                                      copy_running;

  // Every RAM here holds both banks, so it sleeps only when both groups do.
  assign sleep = i_active_sleep && i_shadow_sleep;

  // ===========================================================================
  // Host access
  // ===========================================================================

  assign host_port = i_request.port[PORT_W-1:0];
  assign host_bank = !i_active_bank[host_port];
  assign host_onu = i_request_valid && (region_e'(i_request.region) == REGION_ONU);
  assign host_window = i_request_valid && (region_e'(i_request.region) == REGION_WINDOW);
  assign host_table = host_onu || host_window;

  assign host_wdata = host_onu ? (i_request.wdata & ONU_MASK) :
                                 (i_request.wdata & WINDOW_MASK[i_request.word[0]]);

  // Writes are refused for the whole commit of their port, so the host never
  // waits for them. Reads wait for the port's walk and copy and for every
  // reader of higher priority on their RAM. A read also waits while its word
  // is being written into the RAMs, which can follow the last word of the
  // initialization sweep or of a copy.
  assign host_refused = host_table && i_request.write && i_commit_busy[host_port];
  assign host_write = host_table && i_request.write && !i_commit_busy[host_port] && !i_sweep;
  assign host_read_onu = host_onu && !i_request.write && !host_read_pending_r &&
                         !i_read_hold[host_port] && !i_walk_onu_read && !onu_copy_read &&
                         !i_power_read && !host_onu_landing;
  assign host_read_window = host_window && !i_request.write && !host_read_pending_r &&
                            !i_read_hold[host_port] && !i_window_read && !window_copy_read &&
                            !host_window_landing;

  assign host_onu_landing = onu_write_r && (onu_write_address_r == onu_address(
      host_port, host_bank, ONU_W'(i_request.index)
  ));
  assign host_window_landing = window_write_r && (window_write_address_r == window_address(
      host_port, host_bank, WINDOW_W'(i_request.index)
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_read_pending_r    <= 1'b0;
      onu_write_r            <= 1'b0;
      onu_write_address_r    <= '0;
      window_write_r         <= 1'b0;
      window_write_address_r <= '0;
    end else begin
      host_read_pending_r    <= host_read_onu || host_read_window;
      onu_write_r            <= onu_write;
      onu_write_address_r    <= onu_write_address;
      window_write_r         <= window_write;
      window_write_address_r <= window_write_address;
    end
  end

  always_comb begin
    o_response = '0;
    if (host_refused) begin
      o_response.done    = 1'b1;
      o_response.error   = 1'b1;
      o_response.refused = 1'b1;
    end else if (host_write) begin
      o_response.done = 1'b1;
    end else if (host_table && host_read_pending_r) begin
      o_response.done = 1'b1;
      if (host_onu) begin
        o_response.rdata = 32'(onu_lane(onu_rdata[ONU_SHARED], onu_lane_r[ONU_SHARED]));
      end else begin
        o_response.rdata = window_rdata[WINDOW_PLACER][i_request.word[0]*32+:32];
      end
    end
  end

  // ===========================================================================
  // Background copy
  // ===========================================================================

  // A copy reads a whole word of the active bank and writes it to the shadow
  // bank of every copy in the next cycle. A host write takes the write port
  // first, so the word is then held for a cycle and the copy reads nothing.
  assign copy_bank = i_active_bank[copy_port_r];

  assign onu_copy_data = onu_copy_held_r ? onu_copy_held_data_r : onu_rdata[ONU_SHARED];
  assign onu_copy_write = (onu_copy_word_r || onu_copy_held_r) && !i_sweep &&
                          !(host_write && host_onu);
  assign onu_copy_blocked = (onu_copy_word_r || onu_copy_held_r) && !onu_copy_write;
  assign onu_copy_read = onu_copy_pending_r && !i_walk_onu_read && !onu_copy_blocked;

  assign window_copy_data = window_copy_held_r ? window_copy_held_data_r :
                                                 window_rdata[WINDOW_PLACER];
  assign window_copy_write = (window_copy_word_r || window_copy_held_r) && !i_sweep &&
                             !(host_write && host_window);
  assign window_copy_blocked = (window_copy_word_r || window_copy_held_r) && !window_copy_write;
  assign window_copy_read = window_copy_pending_r && !i_window_read && !window_copy_blocked;

  assign copy_running = onu_copy_pending_r || onu_copy_word_r || onu_copy_held_r ||
                        window_copy_pending_r || window_copy_word_r || window_copy_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_port_r                <= '0;
      onu_copy_pending_r         <= 1'b0;
      onu_copy_address_r         <= '0;
      onu_copy_word_r            <= 1'b0;
      onu_copy_word_address_r    <= '0;
      onu_copy_held_r            <= 1'b0;
      window_copy_pending_r      <= 1'b0;
      window_copy_address_r      <= '0;
      window_copy_word_r         <= 1'b0;
      window_copy_word_address_r <= '0;
      window_copy_held_r         <= 1'b0;
    end else begin
      onu_copy_word_r    <= onu_copy_read;
      onu_copy_held_r    <= onu_copy_blocked;
      window_copy_word_r <= window_copy_read;
      window_copy_held_r <= window_copy_blocked;
      if (onu_copy_read) begin
        onu_copy_word_address_r <= onu_copy_address_r;
      end
      if (window_copy_read) begin
        window_copy_word_address_r <= window_copy_address_r;
      end

      if (i_copy_start) begin
        copy_port_r           <= i_copy_port;
        onu_copy_pending_r    <= 1'b1;
        onu_copy_address_r    <= '0;
        window_copy_pending_r <= 1'b1;
        window_copy_address_r <= '0;
      end else begin
        if (onu_copy_read) begin
          onu_copy_address_r <= onu_copy_address_r + 1'b1;
          if (onu_copy_address_r == '1) begin
            onu_copy_pending_r <= 1'b0;
          end
        end
        if (window_copy_read) begin
          window_copy_address_r <= window_copy_address_r + 1'b1;
          if (window_copy_address_r == '1) begin
            window_copy_pending_r <= 1'b0;
          end
        end
      end
    end
  end

  // Held words
  always_ff @(posedge i_clk) begin
    if (onu_copy_blocked) begin
      onu_copy_held_data_r <= onu_copy_data;
    end
    if (window_copy_blocked) begin
      window_copy_held_data_r <= window_copy_data;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_copy_running[port] = copy_running && (copy_port_r == PORT_W'(port));
    end
  end

  // Latency-critical words leave as their window is written.
  // Only the enable, kind and allocation of a copied window are sent.
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_pkg::window_entry_t copy_window;
  /* verilator lint_on UNUSEDSIGNAL */

  assign copy_window = gdb_pkg::window_entry_t'(window_copy_data);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_lc_copy_valid[port] = window_copy_write && (copy_port_r == PORT_W'(port)) &&
                              copy_window.enable && (copy_window.kind == gdb_pkg::WINDOW_LC);
      o_lc_copy_alloc[port] = copy_window.alloc;
    end
  end

  // ===========================================================================
  // Write ports: sweep, then host, then copy
  // ===========================================================================

  always_comb begin
    onu_write         = 1'b0;
    onu_write_address = '0;
    onu_wdata         = '0;
    onu_wmask         = '1;
    if (i_sweep) begin
      onu_write         = (32'(i_sweep_address) < ONU_WORDS);
      onu_write_address = ONU_ADDR_W'(i_sweep_address);
    end else if (host_write && host_onu) begin
      onu_write = 1'b1;
      onu_write_address = onu_address(host_port, host_bank, ONU_W'(i_request.index));
      onu_wdata = {LANES{onu_pack(gdb_pkg::onu_entry_t'(host_wdata))}};
      onu_wmask = WORD_W'({LANE_W{1'b1}}) << (i_request.index[LANE_SEL_W-1:0] * LANE_W);
    end else if (onu_copy_write) begin
      onu_write         = 1'b1;
      onu_write_address = {copy_port_r, !copy_bank, onu_copy_word_address_r};
      onu_wdata         = onu_copy_data;
    end
  end

  always_comb begin
    window_write         = 1'b0;
    window_write_address = '0;
    window_wdata         = '0;
    window_wmask         = '1;
    if (i_sweep) begin
      window_write         = (32'(i_sweep_address) < WINDOW_WORDS);
      window_write_address = WINDOW_ADDR_W'(i_sweep_address);
    end else if (host_write && host_window) begin
      window_write = 1'b1;
      window_write_address = window_address(host_port, host_bank, WINDOW_W'(i_request.index));
      window_wdata = {host_wdata, host_wdata};
      window_wmask = i_request.word[0] ? {32'hFFFF_FFFF, 32'h0} : {32'h0, 32'hFFFF_FFFF};
    end else if (window_copy_write) begin
      window_write         = 1'b1;
      window_write_address = {copy_port_r, !copy_bank, window_copy_word_address_r};
      window_wdata         = window_copy_data;
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // The wake sweep waits for the walk and the copy on the shared copy.
  assign o_power_ready = !i_sweep && !i_walk_onu_read && !onu_copy_read;

  // ONU copies: solver, placer, then walk, copy, wake sweep and host. A read
  // address that comes straight from a port is held at zero between reads.
  always_comb begin
    for (int read = 0; read < READ_PORTS; read++) begin
      onu_read[read]         = i_onu_read[read];
      onu_read_address[read] = '0;
      if (i_onu_read[read]) begin
        onu_read_address[read] = onu_address(
            i_onu_port[read], i_active_bank[i_onu_port[read]], i_onu_index[read]);
      end
    end

    onu_read[ONU_SHARED] = i_walk_onu_read || onu_copy_read || i_power_read || host_read_onu;
    if (i_walk_onu_read) begin
      onu_read_address[ONU_SHARED] = onu_address(
          i_walk_port, !i_active_bank[i_walk_port], i_walk_onu_index);
    end else if (onu_copy_read) begin
      onu_read_address[ONU_SHARED] = {copy_port_r, copy_bank, onu_copy_address_r};
    end else if (i_power_read) begin
      onu_read_address[ONU_SHARED] = onu_address(
          i_power_port, i_active_bank[i_power_port], i_power_index);
    end else begin
      onu_read_address[ONU_SHARED] = onu_address(host_port, host_bank, ONU_W'(i_request.index));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      onu_lane_r <= '0;
    end else begin
      if (i_onu_read[ONU_SOLVER]) begin
        onu_lane_r[ONU_SOLVER] <= i_onu_index[ONU_SOLVER][LANE_SEL_W-1:0];
      end
      if (i_onu_read[ONU_PLACER]) begin
        onu_lane_r[ONU_PLACER] <= i_onu_index[ONU_PLACER][LANE_SEL_W-1:0];
      end
      if (i_walk_onu_read) begin
        onu_lane_r[ONU_SHARED] <= i_walk_onu_index[LANE_SEL_W-1:0];
      end else if (i_power_read) begin
        onu_lane_r[ONU_SHARED] <= i_power_index[LANE_SEL_W-1:0];
      end else if (host_read_onu) begin
        onu_lane_r[ONU_SHARED] <= i_request.index[LANE_SEL_W-1:0];
      end
    end
  end

  // Window copies: placer, copy and host, then walk
  always_comb begin
    window_read[WINDOW_PLACER] = i_window_read || window_copy_read || host_read_window;
    if (i_window_read) begin
      window_read_address[WINDOW_PLACER] = window_address(
          i_window_port, i_active_bank[i_window_port], i_window_index);
    end else if (window_copy_read) begin
      window_read_address[WINDOW_PLACER] = {copy_port_r, copy_bank, window_copy_address_r};
    end else begin
      window_read_address[WINDOW_PLACER] = window_address(
          host_port, host_bank, WINDOW_W'(i_request.index));
    end

    window_read[WINDOW_WALK] = i_walk_window_read;
    window_read_address[WINDOW_WALK] = window_address(
        i_walk_port, !i_active_bank[i_walk_port], i_walk_window_index);
  end

  // ===========================================================================
  // RAMs
  // ===========================================================================

  for (genvar copy = 0; copy < ONU_COPIES; copy++) begin : g_onu
    gdb_ram_1r1w_mask #(
        .DEPTH(ONU_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_sleep     (sleep),
        .i_read      (onu_read[copy]),
        .i_read_addr (onu_read_address[copy]),
        .o_read_data (onu_rdata[copy]),
        .i_write     (onu_write),
        .i_write_addr(onu_write_address),
        .i_write_data(onu_wdata),
        .i_write_mask(onu_wmask)
    );
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_window
    gdb_ram_1r1w_mask #(
        .DEPTH(WINDOW_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_sleep     (sleep),
        .i_read      (window_read[copy]),
        .i_read_addr (window_read_address[copy]),
        .o_read_data (window_rdata[copy]),
        .i_write     (window_write),
        .i_write_addr(window_write_address),
        .i_write_data(window_wdata),
        .i_write_mask(window_wmask)
    );
  end

  // The fallbacks of all ports stream in the same cycles and cannot wait, so
  // each port has its own copy of the ONU table, which takes the ONU writes
  // of its port. Its 4,096 bits are at the wrapper's flop limit, but one
  // register file is much smaller than that many flops.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fallback
    logic                       write;
    logic [FALLBACK_ADDR_W-1:0] write_address;
    logic [FALLBACK_ADDR_W-1:0] read_address;

    // Held at zero between reads, as for the solver and placer copies
    assign read_address = i_fallback_read[port] ?
        {i_active_bank[port], i_fallback_index[port][ONU_W-1:LANE_SEL_W]} : '0;

    always_comb begin
      if (i_sweep) begin
        write         = (32'(i_sweep_address) < FALLBACK_WORDS);
        write_address = FALLBACK_ADDR_W'(i_sweep_address);
      end else begin
        write         = onu_write && (onu_write_address[ONU_ADDR_W-1-:PORT_W] == PORT_W'(port));
        write_address = onu_write_address[FALLBACK_ADDR_W-1:0];
      end
    end

    gdb_ram_1r1w_mask #(
        .DEPTH        (FALLBACK_WORDS),
        .WIDTH        (WORD_W),
        .FLOP_MAX_BITS(0)
    ) u_ram (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_sleep     (sleep),
        .i_read      (i_fallback_read[port]),
        .i_read_addr (read_address),
        .o_read_data (fallback_rdata[port]),
        .i_write     (write),
        .i_write_addr(write_address),
        .i_write_data(onu_wdata),
        .i_write_mask(onu_wmask)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fallback_lane_r[port] <= '0;
      end else if (i_fallback_read[port]) begin
        fallback_lane_r[port] <= i_fallback_index[port][LANE_SEL_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    for (int read = 0; read < READ_PORTS; read++) begin
      o_onu_data[read] = onu_lane(onu_rdata[read], onu_lane_r[read]);
    end
    o_power_data = onu_lane(onu_rdata[ONU_SHARED], onu_lane_r[ONU_SHARED]);
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_fallback_data[port] = onu_lane(fallback_rdata[port], fallback_lane_r[port]);
    end
    o_window_data      = gdb_pkg::window_entry_t'(window_rdata[WINDOW_PLACER]);
    o_walk_onu_data    = 32'(o_power_data);
    o_walk_window_data = window_rdata[WINDOW_WALK];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_power_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_power_read |-> o_power_ready)
  else $error("gdb_regs_store: wake sweep read taken while not ready");

  a_no_host_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !host_table)
  else $error("gdb_regs_store: host table access during the initialization sweep");

  a_copy_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_start |-> !copy_running)
  else $error("gdb_regs_store: copy started while another runs");

  a_copy_write_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (host_write && i_request.write) |-> !o_copy_running[host_port])
  else $error("gdb_regs_store: host write to the port being copied");

  // No word is read and written in one cycle outside the sweep.
  a_onu_no_read_of_written_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_sweep && onu_write |->
                   !(onu_read[ONU_SOLVER] && (onu_read_address[ONU_SOLVER] == onu_write_address)) &&
                   !(onu_read[ONU_PLACER] && (onu_read_address[ONU_PLACER] == onu_write_address)) &&
                   !(onu_read[ONU_SHARED] && (onu_read_address[ONU_SHARED] == onu_write_address)))
  else $error("gdb_regs_store: ONU word read and written in one cycle");

  a_window_no_read_of_written_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_sweep && window_write |->
                   !(window_read[WINDOW_PLACER] &&
                     (window_read_address[WINDOW_PLACER] == window_write_address)) &&
                   !(window_read[WINDOW_WALK] &&
                     (window_read_address[WINDOW_WALK] == window_write_address)))
  else $error("gdb_regs_store: window word read and written in one cycle");

  a_no_reads_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sweep |-> !(|onu_read) && !(|window_read) && !(|i_fallback_read))
  else $error("gdb_regs_store: table read during the initialization sweep");
`endif

endmodule
