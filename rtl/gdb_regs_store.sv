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
    output logic                o_walk_onu_bad,
    input  logic                i_walk_window_read,
    input  logic [WINDOW_W-1:0] i_walk_window_index,
    output logic [        63:0] o_walk_window_data,
    output logic                o_walk_window_bad,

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
    output logic                   [READ_PORTS-1:0]               o_onu_bad,
    input  logic                                                  i_window_read,
    input  logic                   [    PORT_W-1:0]               i_window_port,
    input  logic                   [  WINDOW_W-1:0]               i_window_index,
    output gdb_pkg::window_entry_t                                o_window_data,
    output logic                                                  o_window_bad,

    // Fallback reads, one per port, data one cycle later
    input  logic                [NUM_PORTS-1:0]            i_fallback_read,
    input  logic                [NUM_PORTS-1:0][ONU_W-1:0] i_fallback_index,
    output gdb_pkg::onu_entry_t [NUM_PORTS-1:0]            o_fallback_data,
    output logic                [NUM_PORTS-1:0]            o_fallback_bad,

    // Wake sweep reads on the shared copy, taken when ready
    output logic                                           o_power_ready,
    input  logic                                           i_power_read,
    input  logic                [   PORT_W-1:0]            i_power_port,
    input  logic                [    ONU_W-1:0]            i_power_index,
    output gdb_pkg::onu_entry_t                            o_power_data,
    output logic                                           o_power_bad,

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

    // Counted lanes and scrub writes of the ONU and window copies
    output logic [             5:0] o_ecc_corrected,
    output logic [             5:0] o_ecc_uncorrectable,
    output logic                    o_ecc_first_valid,
    output logic [  INSTANCE_W-1:0] o_ecc_first_instance,
    output logic [  ECC_WORD_W-1:0] o_ecc_first_word,
    output logic [  ECC_LANE_W-1:0] o_ecc_first_lane,
    output logic [             3:0] o_scrub_writes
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
  localparam int unsigned WINDOW_COPIES = 2;
  localparam int unsigned WINDOW_LANES = 2;
  localparam int unsigned ONU_CODE_LANE_W = LANE_W + gdb_secded_pkg::check_width(LANE_W);
  localparam int unsigned WINDOW_CODE_LANE_W =
      WINDOW_LANE_W + gdb_secded_pkg::check_width(WINDOW_LANE_W);
  localparam int unsigned ONU_CODE_W = LANES * ONU_CODE_LANE_W;
  localparam int unsigned WINDOW_CODE_W = WINDOW_LANES * WINDOW_CODE_LANE_W;

  // Instances of section 18.8
  localparam int unsigned INSTANCE_ONU = 48;
  localparam int unsigned INSTANCE_FALLBACK = INSTANCE_ONU + ONU_COPIES;
  localparam int unsigned INSTANCE_WINDOW = INSTANCE_FALLBACK + 4;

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
  logic [  ONU_COPIES-1:0][       LANES-1:0] onu_rcorrected;
  logic [  ONU_COPIES-1:0][       LANES-1:0] onu_runcorrectable;
  logic [  ONU_COPIES-1:0][  ONU_CODE_W-1:0] onu_rcode;
  logic [WINDOW_COPIES-1:0]                   window_read;
  logic [WINDOW_COPIES-1:0][WINDOW_ADDR_W-1:0] window_read_address;
  logic [WINDOW_COPIES-1:0][      WORD_W-1:0] window_rdata;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0] window_rcorrected;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0] window_runcorrectable;
  logic [WINDOW_COPIES-1:0][WINDOW_CODE_W-1:0] window_rcode;
  logic [  ONU_COPIES-1:0]                   onu_ram_read;
  logic [  ONU_COPIES-1:0][  ONU_ADDR_W-1:0] onu_ram_address;
  logic [WINDOW_COPIES-1:0]                   window_ram_read;
  logic [WINDOW_COPIES-1:0][WINDOW_ADDR_W-1:0] window_ram_address;
  logic [   NUM_PORTS-1:0][      WORD_W-1:0] fallback_rdata;
  logic [   NUM_PORTS-1:0][       LANES-1:0] fallback_rcorrected;
  logic [   NUM_PORTS-1:0][       LANES-1:0] fallback_runcorrectable;
  logic [   NUM_PORTS-1:0][  ONU_CODE_W-1:0] fallback_rcode;
  logic [   NUM_PORTS-1:0][  LANE_SEL_W-1:0] fallback_lane_r;
  logic [   NUM_PORTS-1:0][FALLBACK_ADDR_W-1:0] fallback_ram_address;

  // Write ports, one schedule per table
  logic                                      onu_write;
  logic [  ONU_ADDR_W-1:0]                   onu_write_address;
  logic [      WORD_W-1:0]                   onu_wdata;
  logic [      WORD_W-1:0]                   onu_wmask;
  logic [       LANES-1:0]                   onu_wraw;
  logic [  ONU_CODE_W-1:0]                   onu_wcode;
  logic                                      window_write;
  logic [WINDOW_ADDR_W-1:0]                  window_write_address;
  logic [      WORD_W-1:0]                   window_wdata;
  logic [      WORD_W-1:0]                   window_wmask;
  logic [WINDOW_LANES-1:0]                   window_wraw;
  logic [WINDOW_CODE_W-1:0]                  window_wcode;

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
  logic                                      host_rbad;

  // Background copy
  logic [   PORT_W-1:0]                      copy_port_r;
  logic                                      copy_bank;
  logic                                      onu_copy_pending_r;
  logic [ ONU_WORD_W-1:0]                    onu_copy_address_r;
  logic                                      onu_copy_word_r;
  logic [ ONU_WORD_W-1:0]                    onu_copy_word_address_r;
  logic                                      onu_copy_held_r;
  logic [     WORD_W-1:0]                    onu_copy_held_data_r;
  logic [      LANES-1:0]                    onu_copy_held_bad_r;
  logic [ ONU_CODE_W-1:0]                    onu_copy_held_code_r;
  logic                                      onu_copy_write;
  logic                                      onu_copy_blocked;
  logic                                      onu_copy_read;
  logic [     WORD_W-1:0]                    onu_copy_data;
  logic [      LANES-1:0]                    onu_copy_bad;
  logic [ ONU_CODE_W-1:0]                    onu_copy_code;
  logic                                      window_copy_pending_r;
  logic [   WINDOW_W-1:0]                    window_copy_address_r;
  logic                                      window_copy_word_r;
  logic [   WINDOW_W-1:0]                    window_copy_word_address_r;
  logic                                      window_copy_held_r;
  logic [     WORD_W-1:0]                    window_copy_held_data_r;
  logic [WINDOW_LANES-1:0]                   window_copy_held_bad_r;
  logic [WINDOW_CODE_W-1:0]                  window_copy_held_code_r;
  logic                                      window_copy_write;
  logic                                      window_copy_blocked;
  logic                                      window_copy_read;
  logic [     WORD_W-1:0]                    window_copy_data;
  logic [WINDOW_LANES-1:0]                   window_copy_bad;
  logic [WINDOW_CODE_W-1:0]                  window_copy_code;
  logic                                      copy_running;

  // Scrub slots and repair requests of the two tables
  logic                                      onu_scrub_write_any;
  logic [  ONU_ADDR_W-1:0]                   onu_slot_word_r;
  logic                                      onu_repair_request;
  logic [  ONU_ADDR_W-1:0]                   onu_repair_word;
  logic                                      window_scrub_write_any;
  logic [WINDOW_ADDR_W-1:0]                  window_slot_word_r;
  logic                                      window_repair_request;
  logic [WINDOW_ADDR_W-1:0]                  window_repair_word;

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
  // initialization sweep, of a copy or of a scrub.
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
      onu_write_r            <= onu_write || onu_scrub_write_any;
      onu_write_address_r    <= onu_write ? onu_write_address : onu_slot_word_r;
      window_write_r         <= window_write || window_scrub_write_any;
      window_write_address_r <= window_write ? window_write_address : window_slot_word_r;
    end
  end

  // An uncorrectable lane ends the read with an error and reads as 0.
  always_comb begin
    host_rbad = host_onu ? onu_runcorrectable[ONU_SHARED][onu_lane_r[ONU_SHARED]] :
                           window_runcorrectable[WINDOW_PLACER][i_request.word[0]];
    o_response = '0;
    if (host_refused) begin
      o_response.done    = 1'b1;
      o_response.error   = 1'b1;
      o_response.refused = 1'b1;
    end else if (host_write) begin
      o_response.done = 1'b1;
    end else if (host_table && host_read_pending_r) begin
      o_response.done  = 1'b1;
      o_response.error = host_rbad;
      if (host_rbad) begin
        o_response.rdata = '0;
      end else if (host_onu) begin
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
  // A lane that reads uncorrectable is written as stored.
  assign copy_bank = i_active_bank[copy_port_r];

  assign onu_copy_data = onu_copy_held_r ? onu_copy_held_data_r : onu_rdata[ONU_SHARED];
  assign onu_copy_bad  = onu_copy_held_r ? onu_copy_held_bad_r : onu_runcorrectable[ONU_SHARED];
  assign onu_copy_code = onu_copy_held_r ? onu_copy_held_code_r : onu_rcode[ONU_SHARED];
  assign onu_copy_write = (onu_copy_word_r || onu_copy_held_r) && !i_sweep &&
                          !(host_write && host_onu);
  assign onu_copy_blocked = (onu_copy_word_r || onu_copy_held_r) && !onu_copy_write;
  assign onu_copy_read = onu_copy_pending_r && !i_walk_onu_read && !onu_copy_blocked;

  assign window_copy_data = window_copy_held_r ? window_copy_held_data_r :
                                                 window_rdata[WINDOW_PLACER];
  assign window_copy_bad = window_copy_held_r ? window_copy_held_bad_r :
                                                window_runcorrectable[WINDOW_PLACER];
  assign window_copy_code = window_copy_held_r ? window_copy_held_code_r :
                                                 window_rcode[WINDOW_PLACER];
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
      onu_copy_held_bad_r  <= onu_copy_bad;
      onu_copy_held_code_r <= onu_copy_code;
    end
    if (window_copy_blocked) begin
      window_copy_held_data_r <= window_copy_data;
      window_copy_held_bad_r  <= window_copy_bad;
      window_copy_held_code_r <= window_copy_code;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_copy_running[port] = copy_running && (copy_port_r == PORT_W'(port));
    end
  end

  // Latency-critical words leave as their window is written. A window with
  // an unreadable word sends none.
  // Only the enable, kind and allocation of a copied window are sent.
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_pkg::window_entry_t copy_window;
  /* verilator lint_on UNUSEDSIGNAL */

  assign copy_window = gdb_pkg::window_entry_t'(window_copy_data);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_lc_copy_valid[port] = window_copy_write && (copy_port_r == PORT_W'(port)) &&
                              (window_copy_bad == '0) && copy_window.enable &&
                              (copy_window.kind == gdb_pkg::WINDOW_LC);
      o_lc_copy_alloc[port] = copy_window.alloc;
    end
  end

  // ===========================================================================
  // Write ports: sweep, then host, then copy, then scrub
  // ===========================================================================

  always_comb begin
    onu_write         = 1'b0;
    onu_write_address = '0;
    onu_wdata         = '0;
    onu_wmask         = '1;
    onu_wraw          = '0;
    onu_wcode         = '0;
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
      onu_wraw          = onu_copy_bad;
      onu_wcode         = onu_copy_code;
    end
  end

  always_comb begin
    window_write         = 1'b0;
    window_write_address = '0;
    window_wdata         = '0;
    window_wmask         = '1;
    window_wraw          = '0;
    window_wcode         = '0;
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
      window_wraw          = window_copy_bad;
      window_wcode         = window_copy_code;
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
  // Scrub slot, repair and injection
  // ===========================================================================

  // Each table keeps one scrub address for all of its copies. A slot reads
  // the word of every copy in s, decides each lane in s + 1 and writes in
  // s + 2, and the RAM's write stage lands it in s + 3. A repair request
  // replaces the scrub word, and an injection replaces both in its own copy.
  localparam int unsigned ONU_TABLE_COPIES = ONU_COPIES + 1;
  localparam int unsigned FALLBACK_COPY = ONU_COPIES;


  // Injection target
  logic                       inject_onu;
  logic [ONU_TABLE_COPIES-1:0] inject_onu_copy;
  logic                       inject_window;
  logic [WINDOW_COPIES-1:0]   inject_window_copy;
  logic [ONU_ADDR_W-1:0]      inject_onu_word;
  logic [   ONU_CODE_W-1:0]   inject_onu_flip;
  logic [WINDOW_CODE_W-1:0]   inject_window_flip;
  // Only the bits of the widest lane codeword can be named.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 127:0]              inject_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    inject_bits = '0;
    inject_bits[i_inject_first] = 1'b1;
    if (i_inject_two) begin
      inject_bits[i_inject_second] = 1'b1;
    end
  end

  always_comb begin
    logic bits_onu;
    logic bits_window;
    bits_onu    = (32'(i_inject_first) < ONU_CODE_LANE_W) &&
                  (!i_inject_two || ((32'(i_inject_second) < ONU_CODE_LANE_W) &&
                                     (i_inject_second != i_inject_first)));
    bits_window = (32'(i_inject_first) < WINDOW_CODE_LANE_W) &&
                  (!i_inject_two || ((32'(i_inject_second) < WINDOW_CODE_LANE_W) &&
                                     (i_inject_second != i_inject_first)));
    inject_onu_copy      = '0;
    inject_onu_word      = ONU_ADDR_W'(i_inject_word);
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      inject_onu_copy[copy] = i_inject_valid && bits_onu &&
                              (32'(i_inject_instance) == INSTANCE_ONU + copy) &&
                              (32'(i_inject_word) < ONU_WORDS) && (32'(i_inject_lane) < LANES);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_inject_valid && bits_onu && (32'(i_inject_instance) == INSTANCE_FALLBACK + port) &&
          (32'(i_inject_word) < FALLBACK_WORDS) && (32'(i_inject_lane) < LANES)) begin
        inject_onu_copy[FALLBACK_COPY] = 1'b1;
        inject_onu_word = {PORT_W'(port), FALLBACK_ADDR_W'(i_inject_word)};
      end
    end
    inject_onu = |inject_onu_copy;
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      inject_window_copy[copy] = i_inject_valid && bits_window &&
                                 (32'(i_inject_instance) == INSTANCE_WINDOW + copy) &&
                                 (32'(i_inject_word) < WINDOW_WORDS) &&
                                 (32'(i_inject_lane) < WINDOW_LANES);
    end
    inject_window = |inject_window_copy;
    inject_onu_flip = ONU_CODE_W'(ONU_CODE_W'(inject_bits[ONU_CODE_LANE_W-1:0]) <<
                                  (32'(i_inject_lane) * ONU_CODE_LANE_W));
    inject_window_flip = WINDOW_CODE_W'(WINDOW_CODE_W'(inject_bits[WINDOW_CODE_LANE_W-1:0]) <<
                                        (32'(i_inject_lane) * WINDOW_CODE_LANE_W));
  end

  // ONU table: the three ONU copies, then the fallback copy of the slot's port
  logic [  ONU_ADDR_W-1:0]                   onu_slot_word;
  logic [ONU_TABLE_COPIES-1:0]               onu_slot_copies;
  logic [ONU_TABLE_COPIES-1:0]               onu_copy_busy;
  logic                                      onu_slot_read;
  logic [      PORT_W-1:0]                   onu_slot_port;
  logic [      PORT_W-1:0]                   onu_write_port;
  logic [ONU_TABLE_COPIES-1:0]               onu_scrub_write;
  logic [ONU_TABLE_COPIES-1:0][ LANES-1:0]   onu_scrub_mask;
  logic [      WORD_W-1:0]                   onu_scrub_data;
  logic [  ONU_CODE_W-1:0]                   onu_scrub_code;
  logic                                      onu_scrub_raw;
  logic [ONU_TABLE_COPIES-1:0]               onu_scrub_landing;
  logic                                      onu_scrub_landing_inject;
  logic [ONU_TABLE_COPIES-1:0][WORD_W-1:0]   onu_slot_data;
  logic [ONU_TABLE_COPIES-1:0][ LANES-1:0]   onu_slot_corrected;
  logic [ONU_TABLE_COPIES-1:0][ LANES-1:0]   onu_slot_uncorrectable;
  logic [ONU_TABLE_COPIES-1:0][ONU_CODE_W-1:0] onu_slot_code;

  assign onu_slot_port  = onu_slot_word[ONU_ADDR_W-1-:PORT_W];
  assign onu_write_port = onu_slot_word_r[ONU_ADDR_W-1-:PORT_W];

  always_comb begin
    onu_copy_busy                = '0;
    onu_copy_busy[ONU_SOLVER]    = onu_read[ONU_SOLVER];
    onu_copy_busy[ONU_PLACER]    = onu_read[ONU_PLACER];
    onu_copy_busy[ONU_SHARED]    = onu_read[ONU_SHARED];
    onu_copy_busy[FALLBACK_COPY] = i_fallback_read[onu_slot_port];
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_slot_data[copy]          = onu_rdata[copy];
      onu_slot_corrected[copy]     = onu_rcorrected[copy];
      onu_slot_uncorrectable[copy] = onu_runcorrectable[copy];
      onu_slot_code[copy]          = onu_rcode[copy];
    end
    onu_slot_data[FALLBACK_COPY]          = fallback_rdata[onu_write_port];
    onu_slot_corrected[FALLBACK_COPY]     = fallback_rcorrected[onu_write_port];
    onu_slot_uncorrectable[FALLBACK_COPY] = fallback_runcorrectable[onu_write_port];
    onu_slot_code[FALLBACK_COPY]          = fallback_rcode[onu_write_port];
  end

  gdb_regs_table_scrub #(
      .COPIES(ONU_TABLE_COPIES),
      .LANES (LANES),
      .LANE_W(LANE_W),
      .WORDS (ONU_WORDS)
  ) u_onu_scrub (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sweep             (i_sweep),
      .i_sleep             (sleep),
      .i_scrub_first       (i_scrub_first),
      .i_inject_valid      (i_inject_valid),
      .i_inject_copies     (inject_onu_copy),
      .i_inject_word       (inject_onu_word),
      .i_inject_lane       (i_inject_lane),
      .i_inject_flip       (inject_onu_flip),
      .i_copy_busy         (onu_copy_busy),
      .i_write             (onu_write),
      .i_write_address     (onu_write_address),
      .i_landing           (onu_write_r),
      .i_landing_address   (onu_write_address_r),
      .i_repair_request    (onu_repair_request),
      .i_repair_word       (onu_repair_word),
      .i_read_data         (onu_slot_data),
      .i_read_corrected    (onu_slot_corrected),
      .i_read_uncorrectable(onu_slot_uncorrectable),
      .i_read_code         (onu_slot_code),
      .o_read              (onu_slot_read),
      .o_read_word         (onu_slot_word),
      .o_read_copies       (onu_slot_copies),
      .o_word              (onu_slot_word_r),
      .o_write             (onu_scrub_write),
      .o_write_lanes       (onu_scrub_mask),
      .o_write_data        (onu_scrub_data),
      .o_write_code        (onu_scrub_code),
      .o_write_raw         (onu_scrub_raw),
      .o_landing           (onu_scrub_landing),
      .o_landing_inject    (onu_scrub_landing_inject)
  );

  assign onu_scrub_write_any = |onu_scrub_write;

  // Window table: window copies 0 and 1
  logic [WINDOW_ADDR_W-1:0]                     window_slot_word;
  logic [WINDOW_COPIES-1:0]                     window_slot_copies;
  logic                                         window_slot_read;
  logic [WINDOW_COPIES-1:0]                     window_scrub_write;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0]   window_scrub_mask;
  logic [       WORD_W-1:0]                     window_scrub_data;
  logic [WINDOW_CODE_W-1:0]                     window_scrub_code;
  logic                                         window_scrub_raw;
  logic [WINDOW_COPIES-1:0]                     window_scrub_landing;
  logic                                         window_scrub_landing_inject;

  gdb_regs_table_scrub #(
      .COPIES(WINDOW_COPIES),
      .LANES (WINDOW_LANES),
      .LANE_W(WINDOW_LANE_W),
      .WORDS (WINDOW_WORDS)
  ) u_window_scrub (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sweep             (i_sweep),
      .i_sleep             (sleep),
      .i_scrub_first       (i_scrub_first),
      .i_inject_valid      (i_inject_valid),
      .i_inject_copies     (inject_window_copy),
      .i_inject_word       (WINDOW_ADDR_W'(i_inject_word)),
      .i_inject_lane       (i_inject_lane),
      .i_inject_flip       (inject_window_flip),
      .i_copy_busy         (window_read),
      .i_write             (window_write),
      .i_write_address     (window_write_address),
      .i_landing           (window_write_r),
      .i_landing_address   (window_write_address_r),
      .i_repair_request    (window_repair_request),
      .i_repair_word       (window_repair_word),
      .i_read_data         (window_rdata),
      .i_read_corrected    (window_rcorrected),
      .i_read_uncorrectable(window_runcorrectable),
      .i_read_code         (window_rcode),
      .o_read              (window_slot_read),
      .o_read_word         (window_slot_word),
      .o_read_copies       (window_slot_copies),
      .o_word              (window_slot_word_r),
      .o_write             (window_scrub_write),
      .o_write_lanes       (window_scrub_mask),
      .o_write_data        (window_scrub_data),
      .o_write_code        (window_scrub_code),
      .o_write_raw         (window_scrub_raw),
      .o_landing           (window_scrub_landing),
      .o_landing_inject    (window_scrub_landing_inject)
  );

  assign window_scrub_write_any = |window_scrub_write;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  // A slot reads the copies that no reader takes in s.
  always_comb begin
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_ram_read[copy]    = onu_read[copy] || (onu_slot_read && onu_slot_copies[copy]);
      onu_ram_address[copy] = onu_read[copy] ? onu_read_address[copy] : onu_slot_word;
    end
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      window_ram_read[copy]    = window_read[copy] ||
                                 (window_slot_read && window_slot_copies[copy]);
      window_ram_address[copy] = window_read[copy] ? window_read_address[copy] :
                                                     window_slot_word;
    end
  end

  // A scrub write is dropped when its word is read in the cycle in which it
  // would reach the array, so the read returns the word as stored before.
  logic [     ONU_COPIES-1:0] onu_cancel;
  logic [  WINDOW_COPIES-1:0] window_cancel;
  logic [      NUM_PORTS-1:0] fallback_cancel;
  logic [ONU_TABLE_COPIES-1:0] onu_landed;
  logic [  WINDOW_COPIES-1:0] window_landed;

  always_comb begin
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_cancel[copy] = onu_scrub_landing[copy] && onu_ram_read[copy] &&
                         (onu_ram_address[copy] == onu_slot_word_r);
    end
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      window_cancel[copy] = window_scrub_landing[copy] && window_ram_read[copy] &&
                            (window_ram_address[copy] == window_slot_word_r);
    end
    onu_landed    = onu_scrub_landing & ~{|fallback_cancel, onu_cancel};
    window_landed = window_scrub_landing & ~window_cancel;
  end

  function automatic logic [WORD_W-1:0] lane_mask(logic [LANES-1:0] lanes);
    logic [WORD_W-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane*LANE_W+:LANE_W] = {LANE_W{lanes[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [WORD_W-1:0] window_lane_mask(logic [WINDOW_LANES-1:0] lanes);
    logic [WORD_W-1:0] mask;
    for (int lane = 0; lane < WINDOW_LANES; lane++) begin
      mask[lane*WINDOW_LANE_W+:WINDOW_LANE_W] = {WINDOW_LANE_W{lanes[lane]}};
    end
    return mask;
  endfunction

  for (genvar copy = 0; copy < ONU_COPIES; copy++) begin : g_onu
    logic                  write;
    logic [ONU_ADDR_W-1:0] write_address;
    logic [    WORD_W-1:0] wdata;
    logic [    WORD_W-1:0] wmask;
    logic [     LANES-1:0] wraw;
    logic [ONU_CODE_W-1:0] wcode;

    always_comb begin
      write         = onu_write || onu_scrub_write[copy];
      write_address = onu_write ? onu_write_address : onu_slot_word_r;
      wdata         = onu_write ? onu_wdata : onu_scrub_data;
      wmask         = onu_write ? onu_wmask : lane_mask(onu_scrub_mask[copy]);
      wraw          = onu_write ? onu_wraw : (onu_scrub_raw ? onu_scrub_mask[copy] : '0);
      wcode         = onu_write ? onu_wcode : onu_scrub_code;
    end

    gdb_ram_1r1w_mask #(
        .DEPTH (ONU_WORDS),
        .WIDTH (WORD_W),
        .SECDED(1'b1),
        .LANE_W(LANE_W)
    ) u_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (sleep),
        .i_read              (onu_ram_read[copy]),
        .i_read_addr         (onu_ram_address[copy]),
        .o_read_data         (onu_rdata[copy]),
        .o_read_corrected    (onu_rcorrected[copy]),
        .o_read_uncorrectable(onu_runcorrectable[copy]),
        .o_read_code         (onu_rcode[copy]),
        .i_write             (write),
        .i_write_addr        (write_address),
        .i_write_data        (wdata),
        .i_write_mask        (wmask),
        .i_write_raw         (wraw),
        .i_write_code        (wcode),
        .i_write_cancel      (onu_cancel[copy])
    );
  end

  for (genvar copy = 0; copy < WINDOW_COPIES; copy++) begin : g_window
    logic                     write;
    logic [WINDOW_ADDR_W-1:0] write_address;
    logic [       WORD_W-1:0] wdata;
    logic [       WORD_W-1:0] wmask;
    logic [ WINDOW_LANES-1:0] wraw;
    logic [WINDOW_CODE_W-1:0] wcode;

    always_comb begin
      write         = window_write || window_scrub_write[copy];
      write_address = window_write ? window_write_address : window_slot_word_r;
      wdata         = window_write ? window_wdata : window_scrub_data;
      wmask         = window_write ? window_wmask : window_lane_mask(window_scrub_mask[copy]);
      wraw          = window_write ? window_wraw : (window_scrub_raw ? window_scrub_mask[copy] : '0);
      wcode         = window_write ? window_wcode : window_scrub_code;
    end

    gdb_ram_1r1w_mask #(
        .DEPTH (WINDOW_WORDS),
        .WIDTH (WORD_W),
        .SECDED(1'b1),
        .LANE_W(WINDOW_LANE_W)
    ) u_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (sleep),
        .i_read              (window_ram_read[copy]),
        .i_read_addr         (window_ram_address[copy]),
        .o_read_data         (window_rdata[copy]),
        .o_read_corrected    (window_rcorrected[copy]),
        .o_read_uncorrectable(window_runcorrectable[copy]),
        .o_read_code         (window_rcode[copy]),
        .i_write             (write),
        .i_write_addr        (write_address),
        .i_write_data        (wdata),
        .i_write_mask        (wmask),
        .i_write_raw         (wraw),
        .i_write_code        (wcode),
        .i_write_cancel      (window_cancel[copy])
    );
  end

  // The fallbacks of all ports stream in the same cycles and cannot wait, so
  // each port has its own copy of the ONU table, which takes the ONU writes
  // of its port. Its 4,096 bits are at the wrapper's flop limit, but one
  // register file is much smaller than that many flops.
  logic [NUM_PORTS-1:0] fallback_slot_read;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fallback
    logic                       write;
    logic                       scrub_write;
    logic [FALLBACK_ADDR_W-1:0] write_address;
    logic [FALLBACK_ADDR_W-1:0] read_address;
    logic                       read;
    logic [         WORD_W-1:0] wdata;
    logic [         WORD_W-1:0] wmask;
    logic [          LANES-1:0] wraw;
    logic [     ONU_CODE_W-1:0] wcode;
    logic                       port_write;

    assign fallback_slot_read[port] = onu_slot_read && onu_slot_copies[FALLBACK_COPY] &&
                                      (onu_slot_port == PORT_W'(port));
    assign scrub_write = onu_scrub_write[FALLBACK_COPY] &&
                         (onu_slot_word_r[ONU_ADDR_W-1-:PORT_W] == PORT_W'(port));
    assign port_write = onu_write && (onu_write_address[ONU_ADDR_W-1-:PORT_W] == PORT_W'(port));
    assign fallback_cancel[port] = onu_scrub_landing[FALLBACK_COPY] &&
                                   (onu_write_port == PORT_W'(port)) && read &&
                                   (read_address == onu_slot_word_r[FALLBACK_ADDR_W-1:0]);

    // Held at zero between reads, as for the solver and placer copies
    assign read = i_fallback_read[port] || fallback_slot_read[port];
    assign fallback_ram_address[port] = read_address;
    assign read_address = i_fallback_read[port] ?
        {i_active_bank[port], i_fallback_index[port][ONU_W-1:LANE_SEL_W]} :
        fallback_slot_read[port] ? onu_slot_word[FALLBACK_ADDR_W-1:0] : '0;

    always_comb begin
      wdata = onu_wdata;
      wmask = onu_wmask;
      wraw  = onu_wraw;
      wcode = onu_wcode;
      if (i_sweep) begin
        write         = (32'(i_sweep_address) < FALLBACK_WORDS);
        write_address = FALLBACK_ADDR_W'(i_sweep_address);
      end else if (port_write) begin
        write         = 1'b1;
        write_address = onu_write_address[FALLBACK_ADDR_W-1:0];
      end else begin
        write         = scrub_write;
        write_address = onu_slot_word_r[FALLBACK_ADDR_W-1:0];
        wdata         = onu_scrub_data;
        wmask         = lane_mask(onu_scrub_mask[FALLBACK_COPY]);
        wraw          = onu_scrub_raw ? onu_scrub_mask[FALLBACK_COPY] : '0;
        wcode         = onu_scrub_code;
      end
    end

    gdb_ram_1r1w_mask #(
        .DEPTH        (FALLBACK_WORDS),
        .WIDTH        (WORD_W),
        .FLOP_MAX_BITS(0),
        .SECDED       (1'b1),
        .LANE_W       (LANE_W)
    ) u_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (sleep),
        .i_read              (read),
        .i_read_addr         (read_address),
        .o_read_data         (fallback_rdata[port]),
        .o_read_corrected    (fallback_rcorrected[port]),
        .o_read_uncorrectable(fallback_runcorrectable[port]),
        .o_read_code         (fallback_rcode[port]),
        .i_write             (write),
        .i_write_addr        (write_address),
        .i_write_data        (wdata),
        .i_write_mask        (wmask),
        .i_write_raw         (wraw),
        .i_write_code        (wcode),
        .i_write_cancel      (fallback_cancel[port])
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
      o_onu_bad[read]  = onu_runcorrectable[read][onu_lane_r[read]];
    end
    o_power_data = onu_lane(onu_rdata[ONU_SHARED], onu_lane_r[ONU_SHARED]);
    o_power_bad  = onu_runcorrectable[ONU_SHARED][onu_lane_r[ONU_SHARED]];
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_fallback_data[port] = onu_lane(fallback_rdata[port], fallback_lane_r[port]);
      o_fallback_bad[port]  = fallback_runcorrectable[port][fallback_lane_r[port]];
    end
    o_window_data      = gdb_pkg::window_entry_t'(window_rdata[WINDOW_PLACER]);
    o_window_bad       = |window_runcorrectable[WINDOW_PLACER];
    o_walk_onu_data    = 32'(o_power_data);
    o_walk_onu_bad     = o_power_bad;
    o_walk_window_data = window_rdata[WINDOW_WALK];
    o_walk_window_bad  = |window_runcorrectable[WINDOW_WALK];
  end

  // ===========================================================================
  // Counted lanes and repair requests
  // ===========================================================================

  // Each read names the lanes that its reader uses. Scrub and repair reads
  // use every lane, injection reads none. The fallback copy's word is named
  // by its ONU table address.
  localparam int unsigned ONU_RAMS = ONU_COPIES + NUM_PORTS;

  logic [ONU_RAMS-1:0][LANES-1:0]             onu_used;
  logic [ONU_RAMS-1:0]                        onu_repairs;
  logic [ONU_RAMS-1:0][ONU_ADDR_W-1:0]        onu_table_word;
  logic [ONU_RAMS-1:0][ECC_WORD_W-1:0]        onu_ecc_word;
  logic [ONU_RAMS-1:0][LANES-1:0]             onu_flag_corrected;
  logic [ONU_RAMS-1:0][LANES-1:0]             onu_flag_uncorrectable;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0] window_used;
  logic [WINDOW_COPIES-1:0][ECC_WORD_W-1:0]   window_ecc_word;
  logic [$clog2(ONU_RAMS*LANES+1)-1:0]        onu_ecc_corrected;
  logic [$clog2(ONU_RAMS*LANES+1)-1:0]        onu_ecc_uncorrectable;
  logic                                       onu_first_valid;
  logic [INSTANCE_W-1:0]                      onu_first_instance;
  logic [ECC_WORD_W-1:0]                      onu_first_word;
  logic [ECC_LANE_W-1:0]                      onu_first_lane;
  logic [2:0]                                 window_ecc_corrected;
  logic [2:0]                                 window_ecc_uncorrectable;
  logic                                       window_first_valid;
  logic [INSTANCE_W-1:0]                      window_first_instance;
  logic [ECC_WORD_W-1:0]                      window_first_word;
  logic [ECC_LANE_W-1:0]                      window_first_lane;

  always_comb begin
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_used[copy]               = (onu_slot_read && !inject_onu) ? '1 : '0;
      onu_repairs[copy]            = onu_read[copy];
      onu_table_word[copy]         = onu_ram_address[copy];
      onu_ecc_word[copy]           = ECC_WORD_W'(onu_ram_address[copy]);
      onu_flag_corrected[copy]     = onu_rcorrected[copy];
      onu_flag_uncorrectable[copy] = onu_runcorrectable[copy];
    end
    for (int read = 0; read < READ_PORTS; read++) begin
      if (i_onu_read[read]) begin
        onu_used[read] = LANES'(1) << i_onu_index[read][LANE_SEL_W-1:0];
      end
    end
    if (onu_copy_read) begin
      onu_used[ONU_SHARED] = '1;
    end else if (i_walk_onu_read) begin
      onu_used[ONU_SHARED] = LANES'(1) << i_walk_onu_index[LANE_SEL_W-1:0];
    end else if (i_power_read) begin
      onu_used[ONU_SHARED] = LANES'(1) << i_power_index[LANE_SEL_W-1:0];
    end else if (host_read_onu) begin
      onu_used[ONU_SHARED] = LANES'(1) << i_request.index[LANE_SEL_W-1:0];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      onu_used[ONU_COPIES+port] = '0;
      if (i_fallback_read[port]) begin
        onu_used[ONU_COPIES+port] = LANES'(1) << i_fallback_index[port][LANE_SEL_W-1:0];
      end else if (fallback_slot_read[port] && !inject_onu) begin
        onu_used[ONU_COPIES+port] = '1;
      end
      onu_repairs[ONU_COPIES+port]            = i_fallback_read[port];
      onu_table_word[ONU_COPIES+port]         = {PORT_W'(port), fallback_ram_address[port]};
      onu_ecc_word[ONU_COPIES+port]           = ECC_WORD_W'(fallback_ram_address[port]);
      onu_flag_corrected[ONU_COPIES+port]     = fallback_rcorrected[port];
      onu_flag_uncorrectable[ONU_COPIES+port] = fallback_runcorrectable[port];
    end
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      window_used[copy] = (window_read[copy] || (window_slot_read && !inject_window)) ? '1 : '0;
      window_ecc_word[copy] = ECC_WORD_W'(window_ram_address[copy]);
    end
    if (host_read_window) begin
      window_used[WINDOW_PLACER] = WINDOW_LANES'(1) << i_request.word[0];
    end
  end

  gdb_regs_table_report #(
      .RAMS          (ONU_RAMS),
      .LANES         (LANES),
      .ADDR_W        (ONU_ADDR_W),
      .FIRST_INSTANCE(INSTANCE_ONU)
  ) u_onu_report (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_used          (onu_used),
      .i_repairs       (onu_repairs),
      .i_word          (onu_table_word),
      .i_ecc_word      (onu_ecc_word),
      .i_corrected     (onu_flag_corrected),
      .i_uncorrectable (onu_flag_uncorrectable),
      .o_corrected     (onu_ecc_corrected),
      .o_uncorrectable (onu_ecc_uncorrectable),
      .o_first_valid   (onu_first_valid),
      .o_first_instance(onu_first_instance),
      .o_first_word    (onu_first_word),
      .o_first_lane    (onu_first_lane),
      .o_repair_request(onu_repair_request),
      .o_repair_word   (onu_repair_word)
  );

  gdb_regs_table_report #(
      .RAMS          (WINDOW_COPIES),
      .LANES         (WINDOW_LANES),
      .ADDR_W        (WINDOW_ADDR_W),
      .FIRST_INSTANCE(INSTANCE_WINDOW)
  ) u_window_report (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_used          (window_used),
      .i_repairs       (window_read),
      .i_word          (window_ram_address),
      .i_ecc_word      (window_ecc_word),
      .i_corrected     (window_rcorrected),
      .i_uncorrectable (window_runcorrectable),
      .o_corrected     (window_ecc_corrected),
      .o_uncorrectable (window_ecc_uncorrectable),
      .o_first_valid   (window_first_valid),
      .o_first_instance(window_first_instance),
      .o_first_word    (window_first_word),
      .o_first_lane    (window_first_lane),
      .o_repair_request(window_repair_request),
      .o_repair_word   (window_repair_word)
  );

  // The ONU table's instances come before the window table's.
  assign o_ecc_corrected      = 6'(onu_ecc_corrected) + 6'(window_ecc_corrected);
  assign o_ecc_uncorrectable  = 6'(onu_ecc_uncorrectable) + 6'(window_ecc_uncorrectable);
  assign o_ecc_first_valid    = onu_first_valid || window_first_valid;
  assign o_ecc_first_instance = onu_first_valid ? onu_first_instance : window_first_instance;
  assign o_ecc_first_word     = onu_first_valid ? onu_first_word : window_first_word;
  assign o_ecc_first_lane     = onu_first_valid ? onu_first_lane : window_first_lane;

  // Scrub writes and injections count as they reach the arrays
  assign o_scrub_writes = (onu_scrub_landing_inject ? '0 : 4'($countones(onu_landed))) +
                          (window_scrub_landing_inject ? '0 : 4'($countones(window_landed)));
  assign o_inject_done = ((onu_landed != '0) && onu_scrub_landing_inject) ||
                         ((window_landed != '0) && window_scrub_landing_inject);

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

  a_one_slot_read_per_fallback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   $countones(fallback_slot_read) <= 1)
  else $error("gdb_regs_store: slot read of two fallback copies");
`endif

endmodule
