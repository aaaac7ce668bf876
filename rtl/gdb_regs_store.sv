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
  localparam int unsigned ONU_COPIES = 3;
  localparam int unsigned WINDOW_COPIES = 2;
  localparam int unsigned WINDOW_LANES = 2;
  localparam int unsigned ONU_CODE_LANE_W = LANE_W + gdb_secded_pkg::check_width(LANE_W);
  localparam int unsigned WINDOW_CODE_LANE_W =
      WINDOW_LANE_W + gdb_secded_pkg::check_width(WINDOW_LANE_W);
  localparam int unsigned ONU_CODE_W = LANES * ONU_CODE_LANE_W;
  localparam int unsigned WINDOW_CODE_W = WINDOW_LANES * WINDOW_CODE_LANE_W;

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
  logic [  ONU_COPIES-1:0][  ONU_ADDR_W-1:0] onu_ram_address;
  logic [WINDOW_COPIES-1:0][WINDOW_ADDR_W-1:0] window_ram_address;
  logic [   NUM_PORTS-1:0][      WORD_W-1:0] fallback_rdata;
  logic [   NUM_PORTS-1:0][       LANES-1:0] fallback_rcorrected;
  logic [   NUM_PORTS-1:0][       LANES-1:0] fallback_runcorrectable;
  logic [   NUM_PORTS-1:0][  ONU_CODE_W-1:0] fallback_rcode;
  logic [   NUM_PORTS-1:0][  LANE_SEL_W-1:0] fallback_lane;
  logic [   NUM_PORTS-1:0][FALLBACK_ADDR_W-1:0] fallback_ram_address;
  logic [   NUM_PORTS-1:0]                   fallback_slot_read;
  logic [ONU_COPIES:0]                       onu_landed;
  logic [WINDOW_COPIES-1:0]                  window_landed;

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
  logic                     onu_copy_read;
  logic [   ONU_ADDR_W-1:0] onu_copy_read_address;
  logic                     onu_copy_write;
  logic [   ONU_ADDR_W-1:0] onu_copy_write_address;
  logic [       WORD_W-1:0] onu_copy_data;
  logic [        LANES-1:0] onu_copy_bad;
  logic [   ONU_CODE_W-1:0] onu_copy_code;
  logic                     window_copy_read;
  logic [WINDOW_ADDR_W-1:0] window_copy_read_address;
  logic                     window_copy_write;
  logic [WINDOW_ADDR_W-1:0] window_copy_write_address;
  logic [       WORD_W-1:0] window_copy_data;
  logic [ WINDOW_LANES-1:0] window_copy_bad;
  logic [WINDOW_CODE_W-1:0] window_copy_code;

  // Scrub slots and repair requests of the two tables
  logic                                       onu_slot_read;
  logic [  ONU_ADDR_W-1:0]                    onu_slot_word;
  logic [  ONU_COPIES:0]                      onu_slot_copies;
  logic [  ONU_ADDR_W-1:0]                    onu_slot_word_r;
  logic [  ONU_COPIES:0]                      onu_scrub_write;
  logic [  ONU_COPIES:0][       LANES-1:0]    onu_scrub_mask;
  logic [      WORD_W-1:0]                    onu_scrub_data;
  logic [  ONU_CODE_W-1:0]                    onu_scrub_code;
  logic                                       onu_scrub_raw;
  logic [  ONU_COPIES:0]                      onu_scrub_landing;
  logic                                       window_slot_read;
  logic [WINDOW_ADDR_W-1:0]                   window_slot_word;
  logic [WINDOW_COPIES-1:0]                   window_slot_copies;
  logic [WINDOW_ADDR_W-1:0]                   window_slot_word_r;
  logic [WINDOW_COPIES-1:0]                   window_scrub_write;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0] window_scrub_mask;
  logic [      WORD_W-1:0]                    window_scrub_data;
  logic [WINDOW_CODE_W-1:0]                   window_scrub_code;
  logic                                       window_scrub_raw;
  logic [WINDOW_COPIES-1:0]                   window_scrub_landing;

  // Reads of the word of the last scrub write, as it reaches the copies
  logic [   ONU_COPIES-1:0]                   onu_scrub_word_read;
  logic [WINDOW_COPIES-1:0]                   window_scrub_word_read;

  // Lanes that each reader uses, zero for a copy that no reader takes
  logic [ONU_COPIES+NUM_PORTS-1:0][LANES-1:0] onu_read_lanes;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0] window_read_lanes;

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
      onu_write_r            <= onu_write || (onu_scrub_write != '0);
      onu_write_address_r    <= onu_write ? onu_write_address : onu_slot_word_r;
      window_write_r         <= window_write || (window_scrub_write != '0);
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

  gdb_regs_store_copy #(
      .NUM_PORTS       (NUM_PORTS),
      .ONUS_PER_PORT   (ONUS_PER_PORT),
      .WINDOWS_PER_PORT(WINDOWS_PER_PORT)
  ) u_copy (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_sweep                (i_sweep),
      .i_active_bank          (i_active_bank),
      .i_copy_start           (i_copy_start),
      .i_copy_port            (i_copy_port),
      .o_copy_running         (o_copy_running),
      .o_lc_copy_valid        (o_lc_copy_valid),
      .o_lc_copy_alloc        (o_lc_copy_alloc),
      .i_walk_onu_read        (i_walk_onu_read),
      .i_window_read          (i_window_read),
      .i_host_onu_write       (host_write && host_onu),
      .i_host_window_write    (host_write && host_window),
      .o_onu_read             (onu_copy_read),
      .o_onu_read_address     (onu_copy_read_address),
      .i_onu_rdata            (onu_rdata[ONU_SHARED]),
      .i_onu_runcorrectable   (onu_runcorrectable[ONU_SHARED]),
      .i_onu_rcode            (onu_rcode[ONU_SHARED]),
      .o_window_read          (window_copy_read),
      .o_window_read_address  (window_copy_read_address),
      .i_window_rdata         (window_rdata[WINDOW_PLACER]),
      .i_window_runcorrectable(window_runcorrectable[WINDOW_PLACER]),
      .i_window_rcode         (window_rcode[WINDOW_PLACER]),
      .o_onu_write            (onu_copy_write),
      .o_onu_write_address    (onu_copy_write_address),
      .o_onu_data             (onu_copy_data),
      .o_onu_bad              (onu_copy_bad),
      .o_onu_code             (onu_copy_code),
      .o_window_write         (window_copy_write),
      .o_window_write_address (window_copy_write_address),
      .o_window_data          (window_copy_data),
      .o_window_bad           (window_copy_bad),
      .o_window_code          (window_copy_code)
  );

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
      onu_write_address = onu_copy_write_address;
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
      window_write_address = window_copy_write_address;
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
      onu_read_address[ONU_SHARED] = onu_copy_read_address;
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
      window_read_address[WINDOW_PLACER] = window_copy_read_address;
    end else begin
      window_read_address[WINDOW_PLACER] = window_address(
          host_port, host_bank, WINDOW_W'(i_request.index));
    end

    window_read[WINDOW_WALK] = i_walk_window_read;
    window_read_address[WINDOW_WALK] = window_address(
        i_walk_port, !i_active_bank[i_walk_port], i_walk_window_index);
  end

  // ===========================================================================
  // Reads of the scrub word in its landing cycle
  // ===========================================================================

  // Each reader's address is matched on its own, and only then qualified by
  // its read, whose arbitration comes late in the cycle. No slot reads in
  // the landing cycle, and a host read never takes a landing word.
  always_comb begin
    for (int read = 0; read < READ_PORTS; read++) begin
      onu_scrub_word_read[read] = i_onu_read[read] && (onu_slot_word_r == onu_address(
          i_onu_port[read], i_active_bank[i_onu_port[read]], i_onu_index[read]));
    end
    onu_scrub_word_read[ONU_SHARED] =
        (i_walk_onu_read && (onu_slot_word_r == onu_address(
             i_walk_port, !i_active_bank[i_walk_port], i_walk_onu_index))) ||
        (onu_copy_read && (onu_slot_word_r == onu_copy_read_address)) ||
        (i_power_read && (onu_slot_word_r == onu_address(
             i_power_port, i_active_bank[i_power_port], i_power_index))) ||
        (host_read_onu && (onu_slot_word_r == onu_address(
             host_port, host_bank, ONU_W'(i_request.index))));

    window_scrub_word_read[WINDOW_PLACER] =
        (i_window_read && (window_slot_word_r == window_address(
             i_window_port, i_active_bank[i_window_port], i_window_index))) ||
        (window_copy_read && (window_slot_word_r == window_copy_read_address)) ||
        (host_read_window && (window_slot_word_r == window_address(
             host_port, host_bank, WINDOW_W'(i_request.index))));
    window_scrub_word_read[WINDOW_WALK] =
        i_walk_window_read && (window_slot_word_r == window_address(
            i_walk_port, !i_active_bank[i_walk_port], i_walk_window_index));
  end

  // ===========================================================================
  // Scrub slot, repair and injection
  // ===========================================================================

  gdb_regs_store_scrub #(
      .NUM_PORTS       (NUM_PORTS),
      .ONUS_PER_PORT   (ONUS_PER_PORT),
      .WINDOWS_PER_PORT(WINDOWS_PER_PORT)
  ) u_scrub (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_sweep                  (i_sweep),
      .i_sleep                  (sleep),
      .i_scrub_first            (i_scrub_first),
      .i_inject_valid           (i_inject_valid),
      .i_inject_instance        (i_inject_instance),
      .i_inject_word            (i_inject_word),
      .i_inject_lane            (i_inject_lane),
      .i_inject_first           (i_inject_first),
      .i_inject_second          (i_inject_second),
      .i_inject_two             (i_inject_two),
      .i_onu_busy               (onu_read),
      .i_window_busy            (window_read),
      .i_fallback_read          (i_fallback_read),
      .i_onu_read_lanes         (onu_read_lanes),
      .i_window_read_lanes      (window_read_lanes),
      .i_onu_write              (onu_write),
      .i_onu_write_address      (onu_write_address),
      .i_onu_landing            (onu_write_r),
      .i_onu_landing_address    (onu_write_address_r),
      .i_window_write           (window_write),
      .i_window_write_address   (window_write_address),
      .i_window_landing         (window_write_r),
      .i_window_landing_address (window_write_address_r),
      .i_onu_ram_address        (onu_ram_address),
      .i_onu_rdata              (onu_rdata),
      .i_onu_rcorrected         (onu_rcorrected),
      .i_onu_runcorrectable     (onu_runcorrectable),
      .i_onu_rcode              (onu_rcode),
      .i_window_ram_address     (window_ram_address),
      .i_window_rdata           (window_rdata),
      .i_window_rcorrected      (window_rcorrected),
      .i_window_runcorrectable  (window_runcorrectable),
      .i_window_rcode           (window_rcode),
      .i_fallback_slot_read     (fallback_slot_read),
      .i_fallback_ram_address   (fallback_ram_address),
      .i_fallback_rdata         (fallback_rdata),
      .i_fallback_rcorrected    (fallback_rcorrected),
      .i_fallback_runcorrectable(fallback_runcorrectable),
      .i_fallback_rcode         (fallback_rcode),
      .i_onu_landed             (onu_landed),
      .i_window_landed          (window_landed),
      .o_onu_slot_read          (onu_slot_read),
      .o_onu_slot_word          (onu_slot_word),
      .o_onu_slot_copies        (onu_slot_copies),
      .o_window_slot_read       (window_slot_read),
      .o_window_slot_word       (window_slot_word),
      .o_window_slot_copies     (window_slot_copies),
      .o_onu_scrub_word         (onu_slot_word_r),
      .o_onu_scrub_write        (onu_scrub_write),
      .o_onu_scrub_lanes        (onu_scrub_mask),
      .o_onu_scrub_data         (onu_scrub_data),
      .o_onu_scrub_code         (onu_scrub_code),
      .o_onu_scrub_raw          (onu_scrub_raw),
      .o_onu_scrub_landing      (onu_scrub_landing),
      .o_window_scrub_word      (window_slot_word_r),
      .o_window_scrub_write     (window_scrub_write),
      .o_window_scrub_lanes     (window_scrub_mask),
      .o_window_scrub_data      (window_scrub_data),
      .o_window_scrub_code      (window_scrub_code),
      .o_window_scrub_raw       (window_scrub_raw),
      .o_window_scrub_landing   (window_scrub_landing),
      .o_ecc_corrected          (o_ecc_corrected),
      .o_ecc_uncorrectable      (o_ecc_uncorrectable),
      .o_ecc_first_valid        (o_ecc_first_valid),
      .o_ecc_first_instance     (o_ecc_first_instance),
      .o_ecc_first_word         (o_ecc_first_word),
      .o_ecc_first_lane         (o_ecc_first_lane),
      .o_scrub_writes           (o_scrub_writes),
      .o_inject_done            (o_inject_done)
  );

  // ===========================================================================
  // RAMs
  // ===========================================================================

  gdb_regs_store_rams #(
      .NUM_PORTS       (NUM_PORTS),
      .ONUS_PER_PORT   (ONUS_PER_PORT),
      .WINDOWS_PER_PORT(WINDOWS_PER_PORT),
      .SWEEP_W         (SWEEP_W)
  ) u_rams (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_sweep                  (i_sweep),
      .i_sweep_address          (i_sweep_address),
      .i_sleep                  (sleep),
      .i_active_bank            (i_active_bank),
      .i_onu_read               (onu_read),
      .i_onu_read_address       (onu_read_address),
      .i_window_read            (window_read),
      .i_window_read_address    (window_read_address),
      .i_fallback_read          (i_fallback_read),
      .i_fallback_index         (i_fallback_index),
      .i_onu_slot_read          (onu_slot_read),
      .i_onu_slot_word          (onu_slot_word),
      .i_onu_slot_copies        (onu_slot_copies),
      .i_window_slot_read       (window_slot_read),
      .i_window_slot_word       (window_slot_word),
      .i_window_slot_copies     (window_slot_copies),
      .i_onu_write              (onu_write),
      .i_onu_write_address      (onu_write_address),
      .i_onu_wdata              (onu_wdata),
      .i_onu_wmask              (onu_wmask),
      .i_onu_wraw               (onu_wraw),
      .i_onu_wcode              (onu_wcode),
      .i_window_write           (window_write),
      .i_window_write_address   (window_write_address),
      .i_window_wdata           (window_wdata),
      .i_window_wmask           (window_wmask),
      .i_window_wraw            (window_wraw),
      .i_window_wcode           (window_wcode),
      .i_onu_scrub_word         (onu_slot_word_r),
      .i_onu_scrub_write        (onu_scrub_write),
      .i_onu_scrub_lanes        (onu_scrub_mask),
      .i_onu_scrub_data         (onu_scrub_data),
      .i_onu_scrub_code         (onu_scrub_code),
      .i_onu_scrub_raw          (onu_scrub_raw),
      .i_onu_scrub_landing      (onu_scrub_landing),
      .i_onu_scrub_word_read    (onu_scrub_word_read),
      .i_window_scrub_word      (window_slot_word_r),
      .i_window_scrub_write     (window_scrub_write),
      .i_window_scrub_lanes     (window_scrub_mask),
      .i_window_scrub_data      (window_scrub_data),
      .i_window_scrub_code      (window_scrub_code),
      .i_window_scrub_raw       (window_scrub_raw),
      .i_window_scrub_landing   (window_scrub_landing),
      .i_window_scrub_word_read (window_scrub_word_read),
      .o_onu_ram_address        (onu_ram_address),
      .o_onu_rdata              (onu_rdata),
      .o_onu_rcorrected         (onu_rcorrected),
      .o_onu_runcorrectable     (onu_runcorrectable),
      .o_onu_rcode              (onu_rcode),
      .o_window_ram_address     (window_ram_address),
      .o_window_rdata           (window_rdata),
      .o_window_rcorrected      (window_rcorrected),
      .o_window_runcorrectable  (window_runcorrectable),
      .o_window_rcode           (window_rcode),
      .o_fallback_slot_read     (fallback_slot_read),
      .o_fallback_ram_address   (fallback_ram_address),
      .o_fallback_lane          (fallback_lane),
      .o_fallback_rdata         (fallback_rdata),
      .o_fallback_rcorrected    (fallback_rcorrected),
      .o_fallback_runcorrectable(fallback_runcorrectable),
      .o_fallback_rcode         (fallback_rcode),
      .o_onu_landed             (onu_landed),
      .o_window_landed          (window_landed)
  );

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
      o_fallback_data[port] = onu_lane(fallback_rdata[port], fallback_lane[port]);
      o_fallback_bad[port]  = fallback_runcorrectable[port][fallback_lane[port]];
    end
    o_window_data      = gdb_pkg::window_entry_t'(window_rdata[WINDOW_PLACER]);
    o_window_bad       = |window_runcorrectable[WINDOW_PLACER];
    o_walk_onu_data    = 32'(o_power_data);
    o_walk_onu_bad     = o_power_bad;
    o_walk_window_data = window_rdata[WINDOW_WALK];
    o_walk_window_bad  = |window_runcorrectable[WINDOW_WALK];
  end

  // ===========================================================================
  // Lanes used by each read
  // ===========================================================================

  always_comb begin
    onu_read_lanes = '0;
    for (int read = 0; read < READ_PORTS; read++) begin
      if (i_onu_read[read]) begin
        onu_read_lanes[read] = LANES'(1) << i_onu_index[read][LANE_SEL_W-1:0];
      end
    end
    if (onu_copy_read) begin
      onu_read_lanes[ONU_SHARED] = '1;
    end else if (i_walk_onu_read) begin
      onu_read_lanes[ONU_SHARED] = LANES'(1) << i_walk_onu_index[LANE_SEL_W-1:0];
    end else if (i_power_read) begin
      onu_read_lanes[ONU_SHARED] = LANES'(1) << i_power_index[LANE_SEL_W-1:0];
    end else if (host_read_onu) begin
      onu_read_lanes[ONU_SHARED] = LANES'(1) << i_request.index[LANE_SEL_W-1:0];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_fallback_read[port]) begin
        onu_read_lanes[ONU_COPIES+port] = LANES'(1) << i_fallback_index[port][LANE_SEL_W-1:0];
      end
    end

    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      window_read_lanes[copy] = window_read[copy] ? '1 : '0;
    end
    if (host_read_window) begin
      window_read_lanes[WINDOW_PLACER] = WINDOW_LANES'(1) << i_request.word[0];
    end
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
