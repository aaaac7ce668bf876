// =============================================================================
// gdb_regs.sv : register and tables unit
// =============================================================================

module gdb_regs
  import gdb_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = gdb_pkg::NUM_PORTS,
    parameter int unsigned FRAME_WORDS = gdb_pkg::FRAME_WORDS,
    parameter int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    parameter int unsigned ONUS_PER_PORT = gdb_pkg::ONUS_PER_PORT,
    parameter int unsigned GRANTS_PER_LIST = gdb_pkg::GRANTS_PER_LIST,
    parameter int unsigned PROFILES_PER_PORT = gdb_pkg::PROFILES_PER_PORT,
    parameter int unsigned WINDOWS_PER_PORT = gdb_pkg::WINDOWS_PER_PORT,
    parameter int unsigned LIVE_READ_PORTS = 4,
    localparam int unsigned INIT_SWEEP_CYCLES = (ALLOCS_PER_PORT > 2 * GRANTS_PER_LIST) ?
                                                ALLOCS_PER_PORT : 2 * GRANTS_PER_LIST,
    localparam int unsigned SWEEP_W = $clog2(INIT_SWEEP_CYCLES),
    localparam int unsigned PORT_W = gdb_pkg::PORT_W,
    localparam int unsigned ALLOC_W = gdb_pkg::ALLOC_W,
    localparam int unsigned ONU_W = gdb_pkg::ONU_W,
    localparam int unsigned WINDOW_W = gdb_pkg::WINDOW_W,
    localparam int unsigned EQD_W = gdb_pkg::EQD_W,
    localparam int unsigned ADDR_W = gdb_pkg::APB_ADDR_W,
    localparam int unsigned DATA_W = gdb_pkg::APB_DATA_W,
    localparam int unsigned TABLE_READS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 host port
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [ADDR_W-1:0] i_paddr,
    input  logic [DATA_W-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    // Every protection type is served, so PPROT is not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DATA_W-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,
    output logic              o_irq,

    // Initialization sweep
    output logic               o_init_sweep,
    output logic [SWEEP_W-1:0] o_init_address,
    output logic               o_init_done,

    // Port timing and solves
    input gdb_pkg::frame_status_t [NUM_PORTS-1:0] i_frame_status,
    input logic                   [NUM_PORTS-1:0] i_solve_busy,
    input logic                                   i_tables_awake,

    // Active configuration
    output gdb_pkg::port_cfg_t      [NUM_PORTS-1:0]                        o_port_cfg,
    output gdb_pkg::profile_entry_t [NUM_PORTS-1:0][PROFILES_PER_PORT-1:0] o_profiles,
    output logic                    [NUM_PORTS-1:0]                        o_bank_swap,
    output logic                    [NUM_PORTS-1:0]                        o_commit_busy,
    output logic                    [NUM_PORTS-1:0][  ALLOCS_PER_PORT-1:0] o_alloc_enable,
    output logic                    [NUM_PORTS-1:0][  ALLOCS_PER_PORT-1:0] o_alloc_assured,
    output logic                    [NUM_PORTS-1:0][            EQD_W-1:0] o_eqd_limit,
    output logic                    [NUM_PORTS-1:0][            ALLOC_W:0] o_assured_allocs,

    // Configuration copy after each bank swap, one word per cycle
    output logic               o_sla_copy_valid,
    output logic [ PORT_W-1:0] o_sla_copy_port,
    output logic [ALLOC_W-1:0] o_sla_copy_alloc,
    output logic               o_sla_copy_enable,
    output logic [  ONU_W-1:0] o_sla_copy_onu,
    output logic               o_sla_copy_reporting,
    output logic               o_lc_copy_valid,
    output logic [ PORT_W-1:0] o_lc_copy_port,
    output logic [ALLOC_W-1:0] o_lc_copy_alloc,

    // Active table reads: SLA data two cycles later, ONU and window one
    input  logic                                                   i_sla_read_valid,
    input  logic                   [     PORT_W-1:0]               i_sla_read_port,
    input  logic                   [    ALLOC_W-1:0]               i_sla_read_alloc,
    output gdb_pkg::sla_entry_t                                    o_sla_read_data,
    input  logic                   [TABLE_READS-1:0]               i_onu_read_valid,
    input  logic                   [TABLE_READS-1:0][  PORT_W-1:0] i_onu_read_port,
    input  logic                   [TABLE_READS-1:0][   ONU_W-1:0] i_onu_read_index,
    output gdb_pkg::onu_entry_t    [TABLE_READS-1:0]               o_onu_read_data,
    input  logic                   [TABLE_READS-1:0]               i_window_read_valid,
    input  logic                   [TABLE_READS-1:0][  PORT_W-1:0] i_window_read_port,
    input  logic                   [TABLE_READS-1:0][WINDOW_W-1:0] i_window_read_index,
    output gdb_pkg::window_entry_t [TABLE_READS-1:0]               o_window_read_data,

    // ONU live state
    input  logic               [LIVE_READ_PORTS-1:0]             i_live_read_valid,
    input  logic               [LIVE_READ_PORTS-1:0][PORT_W-1:0] i_live_read_port,
    input  logic               [LIVE_READ_PORTS-1:0][ ONU_W-1:0] i_live_read_onu,
    output gdb_pkg::onu_live_t [LIVE_READ_PORTS-1:0]             o_live_read_data,
    input  logic               [      NUM_PORTS-1:0]             i_ranging_write_valid,
    output logic               [      NUM_PORTS-1:0]             o_ranging_write_ready,
    input  logic               [      NUM_PORTS-1:0][ ONU_W-1:0] i_ranging_write_onu,
    input  logic               [      NUM_PORTS-1:0][ EQD_W-1:0] i_ranging_write_eqd,
    input  logic               [      NUM_PORTS-1:0]             i_ranging_write_ranged,
    input  logic               [      NUM_PORTS-1:0]             i_wake_write_valid,
    output logic               [      NUM_PORTS-1:0]             o_wake_write_ready,
    input  logic               [      NUM_PORTS-1:0][ ONU_W-1:0] i_wake_write_onu,
    input  logic               [      NUM_PORTS-1:0]             i_wake_write_awake,

    // Discovery
    output logic [NUM_PORTS-1:0]             o_ranging_command_valid,
    input  logic [NUM_PORTS-1:0]             i_ranging_command_ready,
    output logic [    ONU_W-1:0]             o_ranging_command_onu,
    input  logic [NUM_PORTS-1:0][DATA_W-1:0] i_ranging_result,

    // Events
    input logic [NUM_PORTS-1:0][EXTERNAL_EVENTS-1:0] i_event,
    input logic                                      i_malformed_hint,

    // Host reads of other units' state
    output logic                                o_host_read_valid,
    output logic [             2:0]             o_host_read_target,
    output logic [      PORT_W-1:0]             o_host_read_port,
    output logic [             8:0]             o_host_read_index,
    output logic                                o_host_read_word,
    input  logic [HOST_TARGETS-1:0]             i_host_read_done,
    input  logic [HOST_TARGETS-1:0][DATA_W-1:0] i_host_read_data,
    output logic                                o_activity_clear
);

  localparam int unsigned TIMEOUT_W = $clog2(HOST_READ_TIMEOUT);
  localparam int unsigned T_ALLOC_W = $clog2(ALLOCS_PER_PORT);
  localparam int unsigned T_ONU_W = $clog2(ONUS_PER_PORT);
  localparam int unsigned T_WINDOW_W = $clog2(WINDOWS_PER_PORT);

  // Sweep
  logic sweeping_r;
  logic [SWEEP_W-1:0] sweep_address_r;

  // Host
  logic request_valid;
  host_request_t request;
  host_response_t response;
  host_response_t config_response[NUM_PORTS];
  host_response_t tables_response[NUM_PORTS];
  host_response_t live_response;
  host_response_t events_response;
  host_response_t commit_response;
  host_response_t local_response;
  logic [NUM_PORTS-1:0] port_select;

  // Commit and walk
  logic [NUM_PORTS-1:0] commit_busy;
  logic [NUM_PORTS-1:0] walking;
  logic [NUM_PORTS-1:0] swap;
  logic [NUM_PORTS-1:0] placed_valid;
  logic [NUM_PORTS-1:0] copy_done;
  logic [NUM_PORTS-1:0] copy_busy;
  logic [NUM_PORTS-1:0] copy_waiting;
  logic [NUM_PORTS-1:0] copy_running;
  logic [NUM_PORTS-1:0] copy_start;
  logic [PORT_W-1:0] copy_port_r;
  logic [NUM_PORTS-1:0] active_bank;
  logic [NUM_PORTS-1:0] event_done;
  logic [NUM_PORTS-1:0] event_rejected;
  logic walk_start;
  logic [PORT_W-1:0] walk_port;
  logic walk_busy;
  logic walk_done;
  logic walk_pass;
  logic [4:0] walk_error;
  logic [8:0] walk_entry;
  logic [gdb_pkg::WORD_W-1:0] walk_serial_start;
  logic [gdb_pkg::WORD_W-1:0] walk_ranging_start;
  logic walk_sla_read;
  logic [T_ALLOC_W-1:0] walk_sla_alloc;
  logic [gdb_pkg::SLA_COLUMNS*32-1:0] walk_sla_data[NUM_PORTS];
  logic walk_onu_read;
  logic [T_ONU_W-1:0] walk_onu_index;
  logic [31:0] walk_onu_data[NUM_PORTS];
  logic walk_window_read;
  logic [T_WINDOW_W-1:0] walk_window_index;
  logic [63:0] walk_window_data[NUM_PORTS];
  logic [ALLOC_W:0] assured_count;
  logic walk_ce_write;
  logic [T_ALLOC_W-1:0] walk_ce_alloc;
  logic [15:0] walk_ce_data;
  logic [T_ONU_W-1:0] walk_live_onu;
  gdb_pkg::onu_live_t walk_live_data;
  gdb_pkg::port_cfg_t [NUM_PORTS-1:0] shadow_cfg;
  gdb_pkg::profile_entry_t [NUM_PORTS-1:0][PROFILES_PER_PORT-1:0] shadow_profiles;

  // Datapath reads
  gdb_pkg::sla_entry_t sla_data[NUM_PORTS];
  logic [TABLE_READS-1:0][31:0] onu_data[NUM_PORTS];
  logic [TABLE_READS-1:0][63:0] window_data[NUM_PORTS];
  logic sla_valid_r;
  logic [PORT_W-1:0] sla_port_r;
  gdb_pkg::sla_entry_t sla_data_r;
  logic [TABLE_READS-1:0][PORT_W-1:0] onu_port_r;
  logic [TABLE_READS-1:0][PORT_W-1:0] window_port_r;

  // Host reads of other units
  logic host_read_valid_r;
  logic [TIMEOUT_W-1:0] host_read_timer_r;
  logic host_read_request;
  logic host_read_answer;
  logic host_read_timeout;
  logic activity_clear_r;
  logic host_read_done;
  logic [DATA_W-1:0] host_read_data;

  // Events
  logic [NUM_PORTS-1:0][EVENTS-1:0] events;
  logic [NUM_PORTS-1:0] port_pending;
  logic global_pending;
  logic [NUM_PORTS-1:0] refused_event;
  logic [NUM_PORTS-1:0] timeout_event;

  // Configuration copy
  logic [NUM_PORTS-1:0] port_sla_copy_valid;
  logic [NUM_PORTS-1:0][T_ALLOC_W-1:0] port_sla_copy_alloc;
  logic [NUM_PORTS-1:0] port_sla_copy_enable;
  logic [NUM_PORTS-1:0][ONU_W-1:0] port_sla_copy_onu;
  logic [NUM_PORTS-1:0] port_sla_copy_reporting;
  logic [NUM_PORTS-1:0] port_lc_copy_valid;
  logic [NUM_PORTS-1:0][ALLOC_W-1:0] port_lc_copy_alloc;
  logic sla_copy_valid_r;
  logic [PORT_W-1:0] sla_copy_port_r;
  logic [ALLOC_W-1:0] sla_copy_alloc_r;
  logic sla_copy_enable_r;
  logic [ONU_W-1:0] sla_copy_onu_r;
  logic sla_copy_reporting_r;
  logic lc_copy_valid_r;
  logic [PORT_W-1:0] lc_copy_port_r;
  logic [ALLOC_W-1:0] lc_copy_alloc_r;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweeping_r      <= 1'b1;
      sweep_address_r <= '0;
    end else if (sweeping_r) begin
      sweep_address_r <= sweep_address_r + 1'b1;
      if (32'(sweep_address_r) == INIT_SWEEP_CYCLES - 1) begin
        sweeping_r <= 1'b0;
      end
    end
  end

  assign o_init_sweep   = sweeping_r;
  assign o_init_address = sweep_address_r;
  assign o_init_done    = !sweeping_r;

  // ===========================================================================
  // APB slave
  // ===========================================================================

  gdb_regs_apb #(
      .NUM_PORTS        (NUM_PORTS),
      .ALLOCS_PER_PORT  (ALLOCS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .PROFILES_PER_PORT(PROFILES_PER_PORT),
      .WINDOWS_PER_PORT (WINDOWS_PER_PORT)
  ) u_apb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready        (!sweeping_r),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_request_valid(request_valid),
      .o_request      (request),
      .i_response     (response)
  );

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_select[port] = request_valid && (32'(request.port) == port);
    end
  end

  // ===========================================================================
  // Per-port settings and tables
  // ===========================================================================

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic                                   sla_read;
    logic [TABLE_READS-1:0]                 onu_read;
    logic [TABLE_READS-1:0][   T_ONU_W-1:0] onu_index;
    logic [TABLE_READS-1:0]                 window_read;
    logic [TABLE_READS-1:0][T_WINDOW_W-1:0] window_index;
    logic                                   walk_here;

    assign sla_read  = i_sla_read_valid && (32'(i_sla_read_port) == port);
    assign walk_here = walking[port];
    for (genvar read = 0; read < TABLE_READS; read++) begin : g_read
      assign onu_read[read] = i_onu_read_valid[read] && (32'(i_onu_read_port[read]) == port);
      assign onu_index[read] = T_ONU_W'(i_onu_read_index[read]);
      assign window_read[read]  = i_window_read_valid[read] &&
                                  (32'(i_window_read_port[read]) == port);
      assign window_index[read] = T_WINDOW_W'(i_window_read_index[read]);
    end

    gdb_regs_config #(
        .ALLOCS_PER_PORT  (ALLOCS_PER_PORT),
        .PROFILES_PER_PORT(PROFILES_PER_PORT)
    ) u_config (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_request_valid  (port_select[port]),
        .i_request        (request),
        .o_response       (config_response[port]),
        .i_commit_busy    (commit_busy[port]),
        .i_placed_valid   (placed_valid[port]),
        .i_serial_start   (walk_serial_start),
        .i_ranging_start  (walk_ranging_start),
        .i_assured_count  (assured_count),
        .i_swap           (swap[port]),
        .o_shadow_cfg     (shadow_cfg[port]),
        .o_shadow_profiles(shadow_profiles[port]),
        .o_active_cfg     (o_port_cfg[port]),
        .o_active_profiles(o_profiles[port]),
        .o_alloc_enable   (o_alloc_enable[port]),
        .o_alloc_assured  (o_alloc_assured[port]),
        .o_eqd_limit      (o_eqd_limit[port]),
        .o_assured_allocs (o_assured_allocs[port])
    );

    gdb_regs_tables #(
        .ALLOCS_PER_PORT (ALLOCS_PER_PORT),
        .ONUS_PER_PORT   (ONUS_PER_PORT),
        .WINDOWS_PER_PORT(WINDOWS_PER_PORT),
        .SWEEP_W         (SWEEP_W)
    ) u_tables (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sweep             (sweeping_r),
        .i_sweep_address     (sweep_address_r),
        .i_tables_awake      (i_tables_awake),
        .i_request_valid     (port_select[port]),
        .i_request           (request),
        .o_response          (tables_response[port]),
        .i_commit_busy       (commit_busy[port]),
        .i_walk_active       (walk_here),
        .i_walk_sla_read     (walk_here && walk_sla_read),
        .i_walk_sla_alloc    (walk_sla_alloc),
        .o_walk_sla_data     (walk_sla_data[port]),
        .i_walk_onu_read     (walk_here && walk_onu_read),
        .i_walk_onu_index    (walk_onu_index),
        .o_walk_onu_data     (walk_onu_data[port]),
        .i_walk_window_read  (walk_here && walk_window_read),
        .i_walk_window_index (walk_window_index),
        .o_walk_window_data  (walk_window_data[port]),
        .i_walk_ce_write     (walk_here && walk_ce_write),
        .i_walk_ce_alloc     (walk_ce_alloc),
        .i_walk_ce_data      (walk_ce_data),
        .i_swap              (swap[port]),
        .i_copy_start        (copy_start[port]),
        .o_copy_waiting      (copy_waiting[port]),
        .o_copy_running      (copy_running[port]),
        .o_copy_busy         (copy_busy[port]),
        .o_copy_done         (copy_done[port]),
        .o_active_bank       (active_bank[port]),
        .o_sla_copy_valid    (port_sla_copy_valid[port]),
        .o_sla_copy_alloc    (port_sla_copy_alloc[port]),
        .o_sla_copy_enable   (port_sla_copy_enable[port]),
        .o_sla_copy_onu      (port_sla_copy_onu[port]),
        .o_sla_copy_reporting(port_sla_copy_reporting[port]),
        .o_lc_copy_valid     (port_lc_copy_valid[port]),
        .o_lc_copy_alloc     (port_lc_copy_alloc[port]),
        .i_sla_read          (sla_read),
        .i_sla_alloc         (T_ALLOC_W'(i_sla_read_alloc)),
        .o_sla_data          (sla_data[port]),
        .i_onu_read          (onu_read),
        .i_onu_index         (onu_index),
        .o_onu_data          (onu_data[port]),
        .i_window_read       (window_read),
        .i_window_index      (window_index),
        .o_window_data       (window_data[port])
    );
  end

  assign o_commit_busy = commit_busy;

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  function automatic int unsigned port_after(logic [PORT_W-1:0] port, int unsigned offset);
    int unsigned next;
    next = 32'(port) + offset;
    if (next >= NUM_PORTS) begin
      next = next - NUM_PORTS;
    end
    return next;
  endfunction

  // One port copies at a time because the copies share the two streams.
  // Waiting ports start in turn from the port after the last one, which
  // bounds the wait of every port.
  always_comb begin
    copy_start = '0;
    if (!(|copy_running)) begin
      for (int offset = NUM_PORTS; offset >= 1; offset--) begin
        if (copy_waiting[port_after(copy_port_r, offset)]) begin
          copy_start = '0;
          copy_start[port_after(copy_port_r, offset)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_port_r <= PORT_W'(NUM_PORTS - 1);
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (copy_start[port]) begin
          copy_port_r <= PORT_W'(port);
        end
      end
    end
  end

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
      sla_copy_valid_r <= |port_sla_copy_valid;
      lc_copy_valid_r  <= |port_lc_copy_valid;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_sla_copy_valid[port]) begin
          sla_copy_port_r      <= PORT_W'(port);
          sla_copy_alloc_r     <= ALLOC_W'(port_sla_copy_alloc[port]);
          sla_copy_enable_r    <= port_sla_copy_enable[port];
          sla_copy_onu_r       <= port_sla_copy_onu[port];
          sla_copy_reporting_r <= port_sla_copy_reporting[port];
        end
        if (port_lc_copy_valid[port]) begin
          lc_copy_port_r  <= PORT_W'(port);
          lc_copy_alloc_r <= port_lc_copy_alloc[port];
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
  // Commit
  // ===========================================================================

  gdb_regs_commit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_commit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_request_valid (request_valid),
      .i_request       (request),
      .o_response      (commit_response),
      .i_frame_status  (i_frame_status),
      .i_solve_busy    (i_solve_busy),
      .o_walk_start    (walk_start),
      .o_walk_port     (walk_port),
      .i_walk_busy     (walk_busy),
      .i_walk_done     (walk_done),
      .i_walk_pass     (walk_pass),
      .i_walk_error    (walk_error),
      .i_walk_entry    (walk_entry),
      .i_copy_done     (copy_done),
      .o_swap          (swap),
      .o_bank_swap     (o_bank_swap),
      .o_placed_valid  (placed_valid),
      .o_busy          (commit_busy),
      .o_walking       (walking),
      .o_event_done    (event_done),
      .o_event_rejected(event_rejected)
  );

  gdb_regs_walk #(
      .FRAME_WORDS      (FRAME_WORDS),
      .ALLOCS_PER_PORT  (ALLOCS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .GRANTS_PER_LIST  (GRANTS_PER_LIST),
      .PROFILES_PER_PORT(PROFILES_PER_PORT),
      .WINDOWS_PER_PORT (WINDOWS_PER_PORT)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (walk_start),
      .i_cfg          (shadow_cfg[walk_port]),
      .i_profiles     (shadow_profiles[walk_port]),
      .o_busy         (walk_busy),
      .o_done         (walk_done),
      .o_pass         (walk_pass),
      .o_error        (walk_error),
      .o_entry        (walk_entry),
      .o_serial_start (walk_serial_start),
      .o_ranging_start(walk_ranging_start),
      .o_assured_count(assured_count),
      .o_sla_read     (walk_sla_read),
      .o_sla_alloc    (walk_sla_alloc),
      .i_sla_data     (walk_sla_data[walk_port]),
      .o_onu_read     (walk_onu_read),
      .o_onu_index    (walk_onu_index),
      .i_onu_data     (walk_onu_data[walk_port]),
      .o_window_read  (walk_window_read),
      .o_window_index (walk_window_index),
      .i_window_data  (walk_window_data[walk_port]),
      .o_ce_write     (walk_ce_write),
      .o_ce_alloc     (walk_ce_alloc),
      .o_ce_data      (walk_ce_data),
      .o_live_onu     (walk_live_onu),
      .i_live_data    (walk_live_data)
  );

  // ===========================================================================
  // ONU live state
  // ===========================================================================

  gdb_regs_live #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .LIVE_READ_PORTS(LIVE_READ_PORTS)
  ) u_live (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (!sweeping_r),
      .i_solve_busy    (i_solve_busy),
      .i_eqd_limit     (o_eqd_limit),
      .i_request_valid (request_valid),
      .i_request       (request),
      .o_response      (live_response),
      .i_read_valid    (i_live_read_valid),
      .i_read_port     (i_live_read_port),
      .i_read_onu      (i_live_read_onu),
      .o_read_data     (o_live_read_data),
      .i_walk_port     (walk_port),
      .i_walk_onu      (walk_live_onu),
      .o_walk_data     (walk_live_data),
      .i_ranging_valid (i_ranging_write_valid),
      .o_ranging_ready (o_ranging_write_ready),
      .i_ranging_onu   (i_ranging_write_onu),
      .i_ranging_eqd   (i_ranging_write_eqd),
      .i_ranging_ranged(i_ranging_write_ranged),
      .i_wake_valid    (i_wake_write_valid),
      .o_wake_ready    (o_wake_write_ready),
      .i_wake_onu      (i_wake_write_onu),
      .i_wake_awake    (i_wake_write_awake)
  );

  // ===========================================================================
  // Events and interrupts
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      events[port]                                  = '0;
      events[port][EVENT_COMMIT_DONE]               = event_done[port];
      events[port][EVENT_COMMIT_REJECTED]           = event_rejected[port];
      events[port][EVENT_REFUSED_WRITE]             = refused_event[port];
      events[port][EVENT_HOST_READ_TIMEOUT]         = timeout_event[port];
      events[port][EVENTS-1:EVENTS-EXTERNAL_EVENTS] = i_event[port];
    end
  end

  gdb_regs_events #(
      .NUM_PORTS(NUM_PORTS)
  ) u_events (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_event         (events),
      .i_malformed_hint(i_malformed_hint),
      .i_request_valid (request_valid),
      .i_request       (request),
      .o_response      (events_response),
      .o_port_pending  (port_pending),
      .o_global_pending(global_pending),
      .o_irq           (o_irq)
  );

  // ===========================================================================
  // Host reads of other units
  // ===========================================================================

  // The owner answers at its lowest priority. A read that waits too long is
  // withdrawn, so a stuck owner cannot hang the bus.
  assign host_read_request = request_valid && (region_e'(request.region) == REGION_HOST_READ);
  always_comb begin
    host_read_done = 1'b0;
    host_read_data = '0;
    for (int target = 0; target < HOST_TARGETS; target++) begin
      if (32'(request.target) == target) begin
        host_read_done = i_host_read_done[target];
        host_read_data = i_host_read_data[target];
      end
    end
  end

  assign host_read_answer = host_read_valid_r && host_read_done;
  assign host_read_timeout = host_read_valid_r && !host_read_answer &&
                             (32'(host_read_timer_r) == HOST_READ_TIMEOUT - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_read_valid_r <= 1'b0;
      host_read_timer_r <= '0;
    end else begin
      if (host_read_answer || host_read_timeout) begin
        host_read_valid_r <= 1'b0;
      end else if (host_read_request && !host_read_valid_r) begin
        host_read_valid_r <= 1'b1;
        host_read_timer_r <= '0;
      end else if (host_read_valid_r) begin
        host_read_timer_r <= host_read_timer_r + 1'b1;
      end
    end
  end

  assign o_host_read_valid  = host_read_valid_r;
  assign o_host_read_target = request.target;
  assign o_host_read_port   = request.port;
  assign o_host_read_index  = request.index;
  assign o_host_read_word   = request.word[0];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      timeout_event[port] = host_read_timeout && (32'(request.port) == port) &&
                            (host_target_e'(request.target) != TARGET_ACTIVITY);
      refused_event[port] = response.done && response.refused && (32'(request.port) == port);
    end
  end

  // ===========================================================================
  // Registers of the top level
  // ===========================================================================

  always_comb begin
    local_response = '0;
    case (region_e'(request.region))
      REGION_GLOBAL: begin
        local_response.done = 1'b1;
        case (request.index[5:0])
          GLOBAL_BLOCK_ID: local_response.rdata = BLOCK_ID;
          GLOBAL_VERSION:  local_response.rdata = VERSION;
          GLOBAL_SIZES0: begin
            local_response.rdata = {
              8'd0, 8'(WINDOWS_PER_PORT), 8'(PROFILES_PER_PORT), 8'(NUM_PORTS)
            };
          end
          GLOBAL_SIZES1:   local_response.rdata = {16'(ONUS_PER_PORT), 16'(ALLOCS_PER_PORT)};
          GLOBAL_SIZES2:   local_response.rdata = {16'(GRANTS_PER_LIST), 16'(FRAME_WORDS)};
          GLOBAL_STATUS: begin
            local_response.rdata[0]     = !sweeping_r;
            local_response.rdata[8+:4]  = 4'(commit_busy);
            local_response.rdata[16+:4] = 4'(port_pending);
            local_response.rdata[20]    = global_pending;
          end
          default:         local_response.rdata = '0;
        endcase
        if (request.write) begin
          local_response.rdata = '0;
        end
      end
      REGION_PORT_MISC: begin
        case (request.index[5:0])
          PORT_STATUS: begin
            local_response.done        = 1'b1;
            local_response.rdata[15:0] = i_frame_status[request.port].count;
            local_response.rdata[16]   = i_frame_status[request.port].in_sync;
            local_response.rdata[17]   = i_solve_busy[request.port];
            local_response.rdata[18]   = active_bank[request.port];
          end
          PORT_RANGING_RESULT: begin
            local_response.done  = 1'b1;
            local_response.rdata = i_ranging_result[request.port];
          end
          default: begin
            local_response.done  = 1'b1;
            local_response.error = request.strobe[0] && !i_ranging_command_ready[request.port];
          end
        endcase
      end
      REGION_HOST_READ: begin
        local_response.done  = host_read_answer || host_read_timeout;
        local_response.error = host_read_timeout;
        local_response.rdata = host_read_data;
      end
      default: ;
    endcase
  end

  always_comb begin
    o_ranging_command_valid = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_ranging_command_valid[port] = port_select[port] &&
          (region_e'(request.region) == REGION_PORT_MISC) &&
          (request.index[5:0] == PORT_RANGING_COMMAND) && request.write && request.strobe[0] &&
          i_ranging_command_ready[port];
    end
  end

  assign o_ranging_command_onu = ONU_W'(request.wdata[6:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      activity_clear_r <= 1'b0;
    end else begin
      activity_clear_r <= request_valid && (region_e'(request.region) == REGION_GLOBAL) &&
                          (request.index[5:0] == GLOBAL_ACTIVITY_CLEAR) && request.write &&
                          request.strobe[0] && request.wdata[0];
    end
  end

  assign o_activity_clear = activity_clear_r;

  // ===========================================================================
  // Response select
  // ===========================================================================

  always_comb begin
    response = '0;
    if (request_valid) begin
      case (region_e'(request.region))
        REGION_SETTINGS, REGION_PROFILE:          response = config_response[request.port];
        REGION_SLA, REGION_ONU, REGION_WINDOW:    response = tables_response[request.port];
        REGION_LIVE:                              response = live_response;
        REGION_COMMIT:                            response = commit_response;
        REGION_GLOBAL_EVENTS, REGION_PORT_EVENTS: response = events_response;
        default:                                  response = local_response;
      endcase
    end
  end

  // ===========================================================================
  // Active table read data
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sla_valid_r   <= 1'b0;
      sla_port_r    <= '0;
      sla_data_r    <= '0;
      onu_port_r    <= '0;
      window_port_r <= '0;
    end else begin
      sla_valid_r <= i_sla_read_valid;
      if (i_sla_read_valid) begin
        sla_port_r <= i_sla_read_port;
      end
      if (sla_valid_r) begin
        sla_data_r <= sla_data[sla_port_r];
      end
      for (int read = 0; read < TABLE_READS; read++) begin
        if (i_onu_read_valid[read]) begin
          onu_port_r[read] <= i_onu_read_port[read];
        end
        if (i_window_read_valid[read]) begin
          window_port_r[read] <= i_window_read_port[read];
        end
      end
    end
  end

  always_comb begin
    o_sla_read_data = sla_data_r;
    for (int read = 0; read < TABLE_READS; read++) begin
      o_onu_read_data[read]    = gdb_pkg::onu_entry_t'(onu_data[onu_port_r[read]][read]);
      o_window_read_data[read] = gdb_pkg::window_entry_t'(window_data[window_port_r[read]][read]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_reads_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sla_read_valid |-> (32'(i_sla_read_port) < NUM_PORTS) &&
                           (32'(i_sla_read_alloc) < ALLOCS_PER_PORT))
  else $error("gdb_regs: SLA read out of range");

  a_no_reads_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweeping_r |-> !i_sla_read_valid && !(|i_onu_read_valid) && !(|i_window_read_valid))
  else $error("gdb_regs: table read during the initialization sweep");

  a_host_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_host_read_done) |-> host_read_valid_r)
  else $error("gdb_regs: host read answered without a request");

  a_one_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(copy_running))
  else $error("gdb_regs: two configuration copies at once");

  a_copy_words_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      port_sla_copy_valid
  ) && $onehot0(
      port_lc_copy_valid
  ))
  else $error("gdb_regs: copy words of two ports in one cycle");

  a_no_write_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(walking & copy_busy)) == 1'b0)
  else $error("gdb_regs: walk and copy of one port at once");
`endif

endmodule
