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

    // Power coordinator
    input  logic [NUM_PORTS-1:0] i_live_hold,
    input  logic                 i_active_tables_sleep,
    input  logic                 i_shadow_tables_sleep,
    output logic                 o_commit_active,
    output logic                 o_shadow_access,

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
    input  logic                                                 i_sla_read_valid,
    input  logic                   [     PORT_W-1:0]             i_sla_read_port,
    input  logic                   [    ALLOC_W-1:0]             i_sla_read_alloc,
    output gdb_pkg::sla_entry_t                                  o_sla_read_data,
    output logic                                                 o_sla_read_bad,
    input  logic                   [TABLE_READS-1:0]             i_onu_read_valid,
    input  logic                   [TABLE_READS-1:0][PORT_W-1:0] i_onu_read_port,
    input  logic                   [TABLE_READS-1:0][ ONU_W-1:0] i_onu_read_index,
    output gdb_pkg::onu_entry_t    [TABLE_READS-1:0]             o_onu_read_data,
    output logic                   [TABLE_READS-1:0]             o_onu_read_bad,
    input  logic                                                 i_window_read_valid,
    input  logic                   [     PORT_W-1:0]             i_window_read_port,
    input  logic                   [   WINDOW_W-1:0]             i_window_read_index,
    output gdb_pkg::window_entry_t                               o_window_read_data,
    output logic                                                 o_window_read_bad,

    // Solver phase entry of the active bank, data one cycle later
    input  logic                        i_phase_read_valid,
    input  logic [          PORT_W-1:0] i_phase_read_port,
    input  logic [gdb_pkg::PHASE_W-1:0] i_phase_read_frame,
    output logic [                15:0] o_phase_read_free,
    output logic [                 7:0] o_phase_read_slots,
    output logic                        o_phase_read_bad,

    // Grant output fallback reads, one per port, data one cycle later
    input  logic                [NUM_PORTS-1:0]            i_fallback_read_valid,
    input  logic                [NUM_PORTS-1:0][ONU_W-1:0] i_fallback_read_onu,
    output gdb_pkg::onu_entry_t [NUM_PORTS-1:0]            o_fallback_read_entry,
    output logic                [NUM_PORTS-1:0]            o_fallback_read_bad,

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

    // Wake sweep reads of the power coordinator, data one cycle after the read
    input  logic                             i_power_read_valid,
    output logic                             o_power_read_ready,
    input  logic                [PORT_W-1:0] i_power_read_port,
    input  logic                [ ONU_W-1:0] i_power_read_onu,
    output gdb_pkg::onu_entry_t              o_power_read_entry,
    output logic                             o_power_read_bad,
    output gdb_pkg::onu_live_t               o_power_read_live,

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
    input  logic [HOST_TARGETS-1:0]             i_host_read_error,
    output logic                                o_activity_clear,

    // Scrub interval and slot
    output logic [DATA_W-1:0] o_scrub_interval,
    output logic              o_scrub_interval_write,
    input  logic              i_scrub_slot,

    // Injection command to the owners of protected RAMs
    output logic                  o_inject_valid,
    output logic [INSTANCE_W-1:0] o_inject_instance,
    output logic [ECC_WORD_W-1:0] o_inject_word,
    output logic [ECC_LANE_W-1:0] o_inject_lane,
    output logic [ ECC_BIT_W-1:0] o_inject_first,
    output logic [ ECC_BIT_W-1:0] o_inject_second,
    output logic                  o_inject_two,

    // Errors, scrub writes and injections reported by the owners
    input logic                   i_solver_inject_done,
    input logic [ECC_LANES_W-1:0] i_solver_ecc_corrected,
    input logic [ECC_LANES_W-1:0] i_solver_ecc_uncorrectable,
    input logic                   i_solver_ecc_first_valid,
    input logic [ INSTANCE_W-1:0] i_solver_ecc_first_instance,
    input logic [ ECC_WORD_W-1:0] i_solver_ecc_first_word,
    input logic [ ECC_LANE_W-1:0] i_solver_ecc_first_lane,
    input logic [ECC_LANES_W-1:0] i_solver_scrub_writes,
    input logic                   i_credit_inject_done,
    input logic [ECC_LANES_W-1:0] i_credit_ecc_corrected,
    input logic [ECC_LANES_W-1:0] i_credit_ecc_uncorrectable,
    input logic                   i_credit_ecc_first_valid,
    input logic [ INSTANCE_W-1:0] i_credit_ecc_first_instance,
    input logic [ ECC_WORD_W-1:0] i_credit_ecc_first_word,
    input logic [ ECC_LANE_W-1:0] i_credit_ecc_first_lane,
    input logic [ECC_LANES_W-1:0] i_credit_scrub_writes,
    input logic                   i_ingress_inject_done,
    input logic [ECC_LANES_W-1:0] i_ingress_ecc_corrected,
    input logic [ECC_LANES_W-1:0] i_ingress_ecc_uncorrectable,
    input logic                   i_ingress_ecc_first_valid,
    input logic [ INSTANCE_W-1:0] i_ingress_ecc_first_instance,
    input logic [ ECC_WORD_W-1:0] i_ingress_ecc_first_word,
    input logic [ ECC_LANE_W-1:0] i_ingress_ecc_first_lane,
    input logic [ECC_LANES_W-1:0] i_ingress_scrub_writes,
    input logic                   i_monitor_inject_done,
    input logic [ECC_LANES_W-1:0] i_monitor_ecc_corrected,
    input logic [ECC_LANES_W-1:0] i_monitor_ecc_uncorrectable,
    input logic                   i_monitor_ecc_first_valid,
    input logic [ INSTANCE_W-1:0] i_monitor_ecc_first_instance,
    input logic [ ECC_WORD_W-1:0] i_monitor_ecc_first_word,
    input logic [ ECC_LANE_W-1:0] i_monitor_ecc_first_lane,
    input logic [ECC_LANES_W-1:0] i_monitor_scrub_writes,
    input logic                   i_grant_inject_done,
    input logic [ECC_LANES_W-1:0] i_grant_ecc_corrected,
    input logic [ECC_LANES_W-1:0] i_grant_ecc_uncorrectable,
    input logic                   i_grant_ecc_first_valid,
    input logic [ INSTANCE_W-1:0] i_grant_ecc_first_instance,
    input logic [ ECC_WORD_W-1:0] i_grant_ecc_first_word,
    input logic [ ECC_LANE_W-1:0] i_grant_ecc_first_lane,
    input logic [ECC_LANES_W-1:0] i_grant_scrub_writes,
    input logic                   i_supervisor_inject_done,
    input logic [ECC_LANES_W-1:0] i_supervisor_ecc_corrected,
    input logic [ECC_LANES_W-1:0] i_supervisor_ecc_uncorrectable,
    input logic                   i_supervisor_ecc_first_valid,
    input logic [ INSTANCE_W-1:0] i_supervisor_ecc_first_instance,
    input logic [ ECC_WORD_W-1:0] i_supervisor_ecc_first_word,
    input logic [ ECC_LANE_W-1:0] i_supervisor_ecc_first_lane,
    input logic [ECC_LANES_W-1:0] i_supervisor_scrub_writes
);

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
  logic shadow_request;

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
  logic [NUM_PORTS-1:0] active_bank;
  logic [NUM_PORTS-1:0] event_done;
  logic [NUM_PORTS-1:0] event_rejected;
  logic walk_start;
  logic [PORT_W-1:0] walk_start_port;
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
  logic [NUM_PORTS-1:0] walk_sla_bad;
  logic walk_onu_bad;
  logic walk_window_bad;
  logic walk_onu_read;
  logic [T_ONU_W-1:0] walk_onu_index;
  logic [31:0] walk_onu_data;
  logic walk_window_read;
  logic [T_WINDOW_W-1:0] walk_window_index;
  logic [63:0] walk_window_data;
  logic [ALLOC_W:0] assured_count;
  logic [2:0] walk_period_max;
  logic walk_phase_write;
  logic [gdb_pkg::PHASE_W-1:0] walk_phase_index;
  logic [15:0] walk_phase_free;
  logic [7:0] walk_phase_slots;
  logic walk_ce_write;
  logic [T_ALLOC_W-1:0] walk_ce_alloc;
  logic [15:0] walk_ce_data;
  logic [T_ONU_W-1:0] walk_live_onu;
  gdb_pkg::onu_live_t walk_live_data;
  gdb_pkg::port_cfg_t [NUM_PORTS-1:0] shadow_cfg;
  gdb_pkg::profile_entry_t [NUM_PORTS-1:0][PROFILES_PER_PORT-1:0] shadow_profiles;
  gdb_pkg::port_cfg_t walk_cfg_r;
  gdb_pkg::profile_entry_t [PROFILES_PER_PORT-1:0] walk_profiles_r;

  // Datapath reads
  gdb_pkg::sla_entry_t [NUM_PORTS-1:0] sla_data;
  logic [NUM_PORTS-1:0] sla_bad;
  host_response_t store_response;
  logic [NUM_PORTS-1:0] store_copy_running;
  logic copy_any_start;
  logic [PORT_W-1:0] copy_start_port;
  logic [NUM_PORTS-1:0] read_hold;

  // Power coordinator reads
  logic power_ready;
  logic power_read;
  logic [LIVE_READ_PORTS:0] live_read_valid;
  logic [LIVE_READ_PORTS:0][PORT_W-1:0] live_read_port;
  logic [LIVE_READ_PORTS:0][ONU_W-1:0] live_read_onu;
  gdb_pkg::onu_live_t [LIVE_READ_PORTS:0] live_read_data;

  // ONU indices at the width of the tables. Packed arrays of another element
  // width would be joined bit by bit at the ports, so each index is narrowed
  // on its own.
  logic [TABLE_READS-1:0][T_ONU_W-1:0] table_onu_index;
  logic [NUM_PORTS-1:0][T_ONU_W-1:0] fallback_onu_index;
  logic [LIVE_READ_PORTS:0][T_ONU_W-1:0] live_onu_index;
  logic [NUM_PORTS-1:0][T_ONU_W-1:0] ranging_onu_index;
  logic [NUM_PORTS-1:0][T_ONU_W-1:0] wake_onu_index;

  // Events
  logic [NUM_PORTS-1:0][EVENTS-1:0] events;
  logic [NUM_PORTS-1:0] port_pending;
  logic global_pending;
  logic [NUM_PORTS-1:0] refused_event;
  logic [NUM_PORTS-1:0] timeout_event;

  // Error correction
  host_response_t ecc_response;
  logic ecc_corrected_added;
  logic ecc_uncorrectable_added;
  logic [ECC_GROUPS-1:0][ECC_LANES_W-1:0] ecc_corrected;
  logic [ECC_GROUPS-1:0][ECC_LANES_W-1:0] ecc_uncorrectable;
  logic [ECC_GROUPS-1:0] ecc_first_valid;
  logic [ECC_GROUPS-1:0][INSTANCE_W-1:0] ecc_first_instance;
  logic [ECC_GROUPS-1:0][ECC_WORD_W-1:0] ecc_first_word;
  logic [ECC_GROUPS-1:0][ECC_LANE_W-1:0] ecc_first_lane;
  logic [ECC_GROUPS-1:0][ECC_LANES_W-1:0] ecc_scrub_writes;
  logic [ECC_GROUPS-1:0] ecc_inject_done;

  // Scrub slot and the table RAMs' own reports, one set per port and one for
  // the ONU, window and phase tables
  localparam int unsigned TABLE_COUNT_W = 4;
  logic [1:0] slot_cycle;
  logic [1:0] slot_cycle_r;
  logic slot_r;
  logic scrub_first;
  logic [NUM_PORTS-1:0][TABLE_COUNT_W-1:0] sla_ecc_corrected;
  logic [NUM_PORTS-1:0][TABLE_COUNT_W-1:0] sla_ecc_uncorrectable;
  logic [NUM_PORTS-1:0] sla_ecc_first_valid;
  logic [NUM_PORTS-1:0][INSTANCE_W-1:0] sla_ecc_first_instance;
  logic [NUM_PORTS-1:0][ECC_WORD_W-1:0] sla_ecc_first_word;
  logic [NUM_PORTS-1:0][TABLE_COUNT_W-1:0] sla_scrub_writes;
  logic [NUM_PORTS-1:0] sla_inject_done;
  logic [5:0] store_ecc_corrected;
  logic [5:0] store_ecc_uncorrectable;
  logic store_ecc_first_valid;
  logic [INSTANCE_W-1:0] store_ecc_first_instance;
  logic [ECC_WORD_W-1:0] store_ecc_first_word;
  logic [ECC_LANE_W-1:0] store_ecc_first_lane;
  logic [3:0] store_scrub_writes;
  logic store_inject_done;
  logic phase_ecc_corrected;
  logic phase_ecc_uncorrectable;
  logic [ECC_WORD_W-1:0] phase_ecc_word;
  logic phase_scrub_write;
  logic phase_inject_done;
  logic [NUM_PORTS+1:0][TABLE_LANES_W-1:0] tables_corrected;
  logic [NUM_PORTS+1:0][TABLE_LANES_W-1:0] tables_uncorrectable;
  logic [NUM_PORTS+1:0][TABLE_LANES_W-1:0] tables_scrub_writes;
  logic tables_first_valid;
  logic [INSTANCE_W-1:0] tables_first_instance;
  logic [ECC_WORD_W-1:0] tables_first_word;
  logic [ECC_LANE_W-1:0] tables_first_lane;

  // Configuration copy
  logic [NUM_PORTS-1:0] port_sla_copy_valid;
  logic [NUM_PORTS-1:0][T_ALLOC_W-1:0] port_sla_copy_alloc;
  logic [NUM_PORTS-1:0] port_sla_copy_enable;
  logic [NUM_PORTS-1:0][ONU_W-1:0] port_sla_copy_onu;
  logic [NUM_PORTS-1:0] port_sla_copy_reporting;
  logic [NUM_PORTS-1:0] port_lc_copy_valid;
  logic [NUM_PORTS-1:0][ALLOC_W-1:0] port_lc_copy_alloc;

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
  // Scrub slot
  // ===========================================================================

  // Slots can run back to back, so the cycles are counted from the rising
  // edge modulo the slot length, and s is cycle 0 of each slot.
  assign slot_cycle  = slot_r ? slot_cycle_r + 1'b1 : 2'd0;
  assign scrub_first = i_scrub_slot && (slot_cycle == 2'd0) && !sweeping_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r       <= 1'b0;
      slot_cycle_r <= '0;
    end else begin
      slot_r       <= i_scrub_slot;
      slot_cycle_r <= slot_cycle;
    end
  end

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
    logic sla_read;
    logic walk_here;

    assign sla_read  = i_sla_read_valid && (32'(i_sla_read_port) == port);
    assign walk_here = walking[port];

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
        .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
        .SWEEP_W        (SWEEP_W),
        .PORT           (port)
    ) u_tables (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sweep             (sweeping_r),
        .i_sweep_address     (sweep_address_r),
        .i_active_sleep      (i_active_tables_sleep),
        .i_shadow_sleep      (i_shadow_tables_sleep),
        .i_request_valid     (port_select[port]),
        .i_request           (request),
        .o_response          (tables_response[port]),
        .i_commit_busy       (commit_busy[port]),
        .i_walk_active       (walk_here),
        .i_walk_sla_read     (walk_here && walk_sla_read),
        .i_walk_sla_alloc    (walk_sla_alloc),
        .o_walk_sla_data     (walk_sla_data[port]),
        .o_walk_sla_bad      (walk_sla_bad[port]),
        .i_walk_ce_write     (walk_here && walk_ce_write),
        .i_walk_ce_alloc     (walk_ce_alloc),
        .i_walk_ce_data      (walk_ce_data),
        .i_swap              (swap[port]),
        .i_copy_start        (copy_start[port]),
        .i_store_copy_running(store_copy_running[port]),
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
        .i_sla_read          (sla_read),
        .i_sla_alloc         (T_ALLOC_W'(i_sla_read_alloc)),
        .o_sla_data          (sla_data[port]),
        .o_sla_bad           (sla_bad[port]),
        .i_scrub_first       (scrub_first),
        .i_inject_valid      (o_inject_valid),
        .i_inject_instance   (o_inject_instance),
        .i_inject_word       (o_inject_word),
        .i_inject_lane       (o_inject_lane),
        .i_inject_first      (o_inject_first),
        .i_inject_second     (o_inject_second),
        .i_inject_two        (o_inject_two),
        .o_inject_done       (sla_inject_done[port]),
        .o_ecc_corrected     (sla_ecc_corrected[port]),
        .o_ecc_uncorrectable (sla_ecc_uncorrectable[port]),
        .o_ecc_first_valid   (sla_ecc_first_valid[port]),
        .o_ecc_first_instance(sla_ecc_first_instance[port]),
        .o_ecc_first_word    (sla_ecc_first_word[port]),
        .o_scrub_writes      (sla_scrub_writes[port])
    );
  end

  assign o_commit_busy = commit_busy;

  // ===========================================================================
  // ONU and window tables of all ports
  // ===========================================================================

  always_comb begin
    copy_any_start  = 1'b0;
    copy_start_port = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (copy_start[port]) begin
        copy_any_start  = 1'b1;
        copy_start_port = PORT_W'(port);
      end
    end
  end

  // Host reads of a port's tables wait while its walk or copy owns them.
  assign read_hold = walking | copy_busy;

  gdb_regs_store #(
      .NUM_PORTS       (NUM_PORTS),
      .ONUS_PER_PORT   (ONUS_PER_PORT),
      .WINDOWS_PER_PORT(WINDOWS_PER_PORT),
      .SWEEP_W         (SWEEP_W)
  ) u_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_sweep            (sweeping_r),
      .i_sweep_address    (sweep_address_r),
      .i_active_sleep     (i_active_tables_sleep),
      .i_shadow_sleep     (i_shadow_tables_sleep),
      .i_active_bank      (active_bank),
      .i_request_valid    (request_valid),
      .i_request          (request),
      .o_response         (store_response),
      .i_commit_busy      (commit_busy),
      .i_read_hold        (read_hold),
      .i_walk_port        (walk_port),
      .i_walk_onu_read    (walk_onu_read),
      .i_walk_onu_index   (walk_onu_index),
      .o_walk_onu_data    (walk_onu_data),
      .o_walk_onu_bad     (walk_onu_bad),
      .i_walk_window_read (walk_window_read),
      .i_walk_window_index(walk_window_index),
      .o_walk_window_data (walk_window_data),
      .o_walk_window_bad  (walk_window_bad),
      .i_copy_start       (copy_any_start),
      .i_copy_port        (copy_start_port),
      .o_copy_running     (store_copy_running),
      .o_lc_copy_valid    (port_lc_copy_valid),
      .o_lc_copy_alloc    (port_lc_copy_alloc),
      .i_onu_read         (i_onu_read_valid),
      .i_onu_port         (i_onu_read_port),
      .i_onu_index        (table_onu_index),
      .o_onu_data         (o_onu_read_data),
      .o_onu_bad          (o_onu_read_bad),
      .i_window_read      (i_window_read_valid),
      .i_window_port      (i_window_read_port),
      .i_window_index     (i_window_read_index),
      .o_window_data      (o_window_read_data),
      .o_window_bad       (o_window_read_bad),
      .i_fallback_read    (i_fallback_read_valid),
      .i_fallback_index   (fallback_onu_index),
      .o_fallback_data    (o_fallback_read_entry),
      .o_fallback_bad     (o_fallback_read_bad),
      .o_power_ready      (power_ready),
      .i_power_read       (power_read),
      .i_power_port       (i_power_read_port),
      .i_power_index      (T_ONU_W'(i_power_read_onu)),
      .o_power_data       (o_power_read_entry),
      .o_power_bad        (o_power_read_bad),
      .i_scrub_first      (scrub_first),
      .i_inject_valid     (o_inject_valid),
      .i_inject_instance  (o_inject_instance),
      .i_inject_word      (o_inject_word),
      .i_inject_lane      (o_inject_lane),
      .i_inject_first     (o_inject_first),
      .i_inject_second    (o_inject_second),
      .i_inject_two       (o_inject_two),
      .o_inject_done      (store_inject_done),
      .o_ecc_corrected     (store_ecc_corrected),
      .o_ecc_uncorrectable (store_ecc_uncorrectable),
      .o_ecc_first_valid   (store_ecc_first_valid),
      .o_ecc_first_instance(store_ecc_first_instance),
      .o_ecc_first_word    (store_ecc_first_word),
      .o_ecc_first_lane    (store_ecc_first_lane),
      .o_scrub_writes      (store_scrub_writes)
  );

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  gdb_regs_copy #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_copy (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_waiting           (copy_waiting),
      .i_running           (copy_running),
      .o_start             (copy_start),
      .i_sla_valid         (port_sla_copy_valid),
      .i_sla_alloc         (port_sla_copy_alloc),
      .i_sla_enable        (port_sla_copy_enable),
      .i_sla_onu           (port_sla_copy_onu),
      .i_sla_reporting     (port_sla_copy_reporting),
      .i_lc_valid          (port_lc_copy_valid),
      .i_lc_alloc          (port_lc_copy_alloc),
      .o_sla_copy_valid    (o_sla_copy_valid),
      .o_sla_copy_port     (o_sla_copy_port),
      .o_sla_copy_alloc    (o_sla_copy_alloc),
      .o_sla_copy_enable   (o_sla_copy_enable),
      .o_sla_copy_onu      (o_sla_copy_onu),
      .o_sla_copy_reporting(o_sla_copy_reporting),
      .o_lc_copy_valid     (o_lc_copy_valid),
      .o_lc_copy_port      (o_lc_copy_port),
      .o_lc_copy_alloc     (o_lc_copy_alloc)
  );

  // ===========================================================================
  // Commit
  // ===========================================================================

  gdb_regs_commit #(
      .NUM_PORTS(NUM_PORTS)
  ) u_commit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_request_valid  (request_valid),
      .i_request        (request),
      .o_response       (commit_response),
      .i_frame_status   (i_frame_status),
      .i_solve_busy     (i_solve_busy),
      .o_walk_start     (walk_start),
      .o_walk_start_port(walk_start_port),
      .o_walk_port      (walk_port),
      .i_walk_busy      (walk_busy),
      .i_walk_done      (walk_done),
      .i_walk_pass      (walk_pass),
      .i_walk_error     (walk_error),
      .i_walk_entry     (walk_entry),
      .i_copy_done      (copy_done),
      .o_swap           (swap),
      .o_bank_swap      (o_bank_swap),
      .o_placed_valid   (placed_valid),
      .o_busy           (commit_busy),
      .o_walking        (walking),
      .o_active         (o_commit_active),
      .o_event_done     (event_done),
      .o_event_rejected (event_rejected)
  );

  // Settings and profiles of the walked port
  //
  // Taken at the walk start from the port that starts, so that the walk's
  // sums do not sit behind the port select of every settings bit. Shadow
  // writes of a busy port are refused, so the copy equals the shadow bank
  // for the whole walk.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_cfg_r      <= '0;
      walk_profiles_r <= '0;
    end else if (walk_start) begin
      walk_cfg_r      <= shadow_cfg[walk_start_port];
      walk_profiles_r <= shadow_profiles[walk_start_port];
    end
  end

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
      .i_cfg          (walk_cfg_r),
      .i_profiles     (walk_profiles_r),
      .o_busy         (walk_busy),
      .o_done         (walk_done),
      .o_pass         (walk_pass),
      .o_error        (walk_error),
      .o_entry        (walk_entry),
      .o_serial_start (walk_serial_start),
      .o_ranging_start(walk_ranging_start),
      .o_assured_count(assured_count),
      .o_period_max   (walk_period_max),
      .o_phase_write  (walk_phase_write),
      .o_phase_index  (walk_phase_index),
      .o_phase_free   (walk_phase_free),
      .o_phase_slots  (walk_phase_slots),
      .o_sla_read     (walk_sla_read),
      .o_sla_alloc    (walk_sla_alloc),
      .i_sla_data     (walk_sla_data[walk_port]),
      .i_sla_bad      (walk_sla_bad[walk_port]),
      .o_onu_read     (walk_onu_read),
      .o_onu_index    (walk_onu_index),
      .i_onu_data     (walk_onu_data),
      .i_onu_bad      (walk_onu_bad),
      .o_window_read  (walk_window_read),
      .o_window_index (walk_window_index),
      .i_window_data  (walk_window_data),
      .i_window_bad   (walk_window_bad),
      .o_ce_write     (walk_ce_write),
      .o_ce_alloc     (walk_ce_alloc),
      .o_ce_data      (walk_ce_data),
      .o_live_onu     (walk_live_onu),
      .i_live_data    (walk_live_data)
  );

  // ===========================================================================
  // Phase table
  // ===========================================================================

  gdb_regs_phases #(
      .NUM_PORTS  (NUM_PORTS),
      .FRAME_WORDS(FRAME_WORDS),
      .SWEEP_W    (SWEEP_W)
  ) u_phases (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sleep       (i_active_tables_sleep),
      .i_sweep       (sweeping_r),
      .i_sweep_address(sweep_address_r),
      .i_walk_start  (walk_start),
      .i_walk_port   (walk_port),
      .i_write       (walk_phase_write),
      .i_write_phase (walk_phase_index),
      .i_write_free  (walk_phase_free),
      .i_write_slots (walk_phase_slots),
      .i_period_max  (walk_period_max),
      .i_placed_valid(placed_valid),
      .i_swap        (swap),
      .i_read_valid  (i_phase_read_valid),
      .i_read_port   (i_phase_read_port),
      .i_read_frame  (i_phase_read_frame),
      .o_read_free   (o_phase_read_free),
      .o_read_slots  (o_phase_read_slots),
      .o_read_bad    (o_phase_read_bad),
      .i_scrub_first      (scrub_first),
      .i_inject_valid     (o_inject_valid),
      .i_inject_instance  (o_inject_instance),
      .i_inject_word      (o_inject_word),
      .i_inject_lane      (o_inject_lane),
      .i_inject_first     (o_inject_first),
      .i_inject_second    (o_inject_second),
      .i_inject_two       (o_inject_two),
      .o_inject_done      (phase_inject_done),
      .o_ecc_corrected    (phase_ecc_corrected),
      .o_ecc_uncorrectable(phase_ecc_uncorrectable),
      .o_ecc_word         (phase_ecc_word),
      .o_scrub_write      (phase_scrub_write)
  );

  // ===========================================================================
  // ONU live state
  // ===========================================================================

  gdb_regs_live #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .LIVE_READ_PORTS(LIVE_READ_PORTS + 1)
  ) u_live (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (!sweeping_r),
      .i_solve_busy    (i_solve_busy),
      .i_live_hold     (i_live_hold),
      .i_eqd_limit     (o_eqd_limit),
      .i_request_valid (request_valid),
      .i_request       (request),
      .o_response      (live_response),
      .i_read_valid    (live_read_valid),
      .i_read_port     (live_read_port),
      .i_read_onu      (live_onu_index),
      .o_read_data     (live_read_data),
      .i_walk_port     (walk_port),
      .i_walk_onu      (walk_live_onu),
      .o_walk_data     (walk_live_data),
      .i_ranging_valid (i_ranging_write_valid),
      .o_ranging_ready (o_ranging_write_ready),
      .i_ranging_onu   (ranging_onu_index),
      .i_ranging_eqd   (i_ranging_write_eqd),
      .i_ranging_ranged(i_ranging_write_ranged),
      .i_wake_valid    (i_wake_write_valid),
      .o_wake_ready    (o_wake_write_ready),
      .i_wake_onu      (wake_onu_index),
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
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_event            (events),
      .i_malformed_hint   (i_malformed_hint),
      .i_ecc_corrected    (ecc_corrected_added),
      .i_ecc_uncorrectable(ecc_uncorrectable_added),
      .i_request_valid    (request_valid),
      .i_request          (request),
      .o_response         (events_response),
      .o_port_pending     (port_pending),
      .o_global_pending   (global_pending),
      .o_irq              (o_irq)
  );

  // ===========================================================================
  // Error correction
  // ===========================================================================

  // The table group gathers the SLA columns of every port, then the ONU,
  // window and phase tables, in instance order. Their counts go to the error
  // registers apart, which add them.
  always_comb begin
    tables_corrected[NUM_PORTS]       = TABLE_LANES_W'(store_ecc_corrected);
    tables_uncorrectable[NUM_PORTS]   = TABLE_LANES_W'(store_ecc_uncorrectable);
    tables_scrub_writes[NUM_PORTS]    = TABLE_LANES_W'(store_scrub_writes);
    tables_corrected[NUM_PORTS+1]     = TABLE_LANES_W'(phase_ecc_corrected);
    tables_uncorrectable[NUM_PORTS+1] = TABLE_LANES_W'(phase_ecc_uncorrectable);
    tables_scrub_writes[NUM_PORTS+1]  = TABLE_LANES_W'(phase_scrub_write);
    tables_first_valid    = 1'b0;
    tables_first_instance = '0;
    tables_first_word     = '0;
    tables_first_lane     = '0;
    if (phase_ecc_uncorrectable) begin
      tables_first_valid    = 1'b1;
      tables_first_instance = INSTANCE_W'(57);
      tables_first_word     = phase_ecc_word;
    end
    if (store_ecc_first_valid) begin
      tables_first_valid    = 1'b1;
      tables_first_instance = store_ecc_first_instance;
      tables_first_word     = store_ecc_first_word;
      tables_first_lane     = store_ecc_first_lane;
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      tables_corrected[port]     = TABLE_LANES_W'(sla_ecc_corrected[port]);
      tables_uncorrectable[port] = TABLE_LANES_W'(sla_ecc_uncorrectable[port]);
      tables_scrub_writes[port]  = TABLE_LANES_W'(sla_scrub_writes[port]);
      if (sla_ecc_first_valid[port]) begin
        tables_first_valid    = 1'b1;
        tables_first_instance = sla_ecc_first_instance[port];
        tables_first_word     = sla_ecc_first_word[port];
        tables_first_lane     = '0;
      end
    end
  end

  // Each counting group has one owner.
  always_comb begin
    ecc_corrected[ECC_GROUP_OCCUPANCY]       = i_ingress_ecc_corrected;
    ecc_corrected[ECC_GROUP_CREDIT]          = i_credit_ecc_corrected;
    ecc_corrected[ECC_GROUP_ESTIMATE]        = i_monitor_ecc_corrected;
    ecc_corrected[ECC_GROUP_WORK]            = i_solver_ecc_corrected;
    ecc_corrected[ECC_GROUP_LISTS]           = i_grant_ecc_corrected;
    ecc_corrected[ECC_GROUP_SUPERVISOR]      = i_supervisor_ecc_corrected;
    ecc_corrected[ECC_GROUP_TABLES]          = '0;

    ecc_uncorrectable[ECC_GROUP_OCCUPANCY]   = i_ingress_ecc_uncorrectable;
    ecc_uncorrectable[ECC_GROUP_CREDIT]      = i_credit_ecc_uncorrectable;
    ecc_uncorrectable[ECC_GROUP_ESTIMATE]    = i_monitor_ecc_uncorrectable;
    ecc_uncorrectable[ECC_GROUP_WORK]        = i_solver_ecc_uncorrectable;
    ecc_uncorrectable[ECC_GROUP_LISTS]       = i_grant_ecc_uncorrectable;
    ecc_uncorrectable[ECC_GROUP_SUPERVISOR]  = i_supervisor_ecc_uncorrectable;
    ecc_uncorrectable[ECC_GROUP_TABLES]      = '0;

    ecc_first_valid[ECC_GROUP_OCCUPANCY]     = i_ingress_ecc_first_valid;
    ecc_first_valid[ECC_GROUP_CREDIT]        = i_credit_ecc_first_valid;
    ecc_first_valid[ECC_GROUP_ESTIMATE]      = i_monitor_ecc_first_valid;
    ecc_first_valid[ECC_GROUP_WORK]          = i_solver_ecc_first_valid;
    ecc_first_valid[ECC_GROUP_LISTS]         = i_grant_ecc_first_valid;
    ecc_first_valid[ECC_GROUP_SUPERVISOR]    = i_supervisor_ecc_first_valid;
    ecc_first_valid[ECC_GROUP_TABLES]        = tables_first_valid;

    ecc_first_instance[ECC_GROUP_OCCUPANCY]  = i_ingress_ecc_first_instance;
    ecc_first_instance[ECC_GROUP_CREDIT]     = i_credit_ecc_first_instance;
    ecc_first_instance[ECC_GROUP_ESTIMATE]   = i_monitor_ecc_first_instance;
    ecc_first_instance[ECC_GROUP_WORK]       = i_solver_ecc_first_instance;
    ecc_first_instance[ECC_GROUP_LISTS]      = i_grant_ecc_first_instance;
    ecc_first_instance[ECC_GROUP_SUPERVISOR] = i_supervisor_ecc_first_instance;
    ecc_first_instance[ECC_GROUP_TABLES]     = tables_first_instance;

    ecc_first_word[ECC_GROUP_OCCUPANCY]      = i_ingress_ecc_first_word;
    ecc_first_word[ECC_GROUP_CREDIT]         = i_credit_ecc_first_word;
    ecc_first_word[ECC_GROUP_ESTIMATE]       = i_monitor_ecc_first_word;
    ecc_first_word[ECC_GROUP_WORK]           = i_solver_ecc_first_word;
    ecc_first_word[ECC_GROUP_LISTS]          = i_grant_ecc_first_word;
    ecc_first_word[ECC_GROUP_SUPERVISOR]     = i_supervisor_ecc_first_word;
    ecc_first_word[ECC_GROUP_TABLES]         = tables_first_word;

    ecc_first_lane[ECC_GROUP_OCCUPANCY]      = i_ingress_ecc_first_lane;
    ecc_first_lane[ECC_GROUP_CREDIT]         = i_credit_ecc_first_lane;
    ecc_first_lane[ECC_GROUP_ESTIMATE]       = i_monitor_ecc_first_lane;
    ecc_first_lane[ECC_GROUP_WORK]           = i_solver_ecc_first_lane;
    ecc_first_lane[ECC_GROUP_LISTS]          = i_grant_ecc_first_lane;
    ecc_first_lane[ECC_GROUP_SUPERVISOR]     = i_supervisor_ecc_first_lane;
    ecc_first_lane[ECC_GROUP_TABLES]         = tables_first_lane;

    ecc_scrub_writes[ECC_GROUP_OCCUPANCY]    = i_ingress_scrub_writes;
    ecc_scrub_writes[ECC_GROUP_CREDIT]       = i_credit_scrub_writes;
    ecc_scrub_writes[ECC_GROUP_ESTIMATE]     = i_monitor_scrub_writes;
    ecc_scrub_writes[ECC_GROUP_WORK]         = i_solver_scrub_writes;
    ecc_scrub_writes[ECC_GROUP_LISTS]        = i_grant_scrub_writes;
    ecc_scrub_writes[ECC_GROUP_SUPERVISOR]   = i_supervisor_scrub_writes;
    ecc_scrub_writes[ECC_GROUP_TABLES]       = '0;

    ecc_inject_done[ECC_GROUP_OCCUPANCY]     = i_ingress_inject_done;
    ecc_inject_done[ECC_GROUP_CREDIT]        = i_credit_inject_done;
    ecc_inject_done[ECC_GROUP_ESTIMATE]      = i_monitor_inject_done;
    ecc_inject_done[ECC_GROUP_WORK]          = i_solver_inject_done;
    ecc_inject_done[ECC_GROUP_LISTS]         = i_grant_inject_done;
    ecc_inject_done[ECC_GROUP_SUPERVISOR]    = i_supervisor_inject_done;
    ecc_inject_done[ECC_GROUP_TABLES]        = (|sla_inject_done) || store_inject_done ||
                                               phase_inject_done;
  end

  gdb_regs_ecc #(
      .NUM_PORTS       (NUM_PORTS),
      .ALLOCS_PER_PORT (ALLOCS_PER_PORT),
      .ONUS_PER_PORT   (ONUS_PER_PORT),
      .GRANTS_PER_LIST (GRANTS_PER_LIST),
      .WINDOWS_PER_PORT(WINDOWS_PER_PORT)
  ) u_ecc (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_request_valid       (request_valid),
      .i_request             (request),
      .o_response            (ecc_response),
      .i_corrected           (ecc_corrected),
      .i_uncorrectable       (ecc_uncorrectable),
      .i_first_valid         (ecc_first_valid),
      .i_first_instance      (ecc_first_instance),
      .i_first_word          (ecc_first_word),
      .i_first_lane          (ecc_first_lane),
      .i_scrub_writes        (ecc_scrub_writes),
      .i_table_corrected     (tables_corrected),
      .i_table_uncorrectable (tables_uncorrectable),
      .i_table_scrub_writes  (tables_scrub_writes),
      .i_inject_done         (ecc_inject_done),
      .i_scrub_slot          (i_scrub_slot),
      .o_corrected_added     (ecc_corrected_added),
      .o_uncorrectable_added (ecc_uncorrectable_added),
      .o_inject_valid        (o_inject_valid),
      .o_inject_instance     (o_inject_instance),
      .o_inject_word         (o_inject_word),
      .o_inject_lane         (o_inject_lane),
      .o_inject_first        (o_inject_first),
      .o_inject_second       (o_inject_second),
      .o_inject_two          (o_inject_two),
      .o_scrub_interval      (o_scrub_interval),
      .o_scrub_interval_write(o_scrub_interval_write)
  );

  // ===========================================================================
  // Registers of the top level and host reads of other units
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      refused_event[port] = response.done && response.refused && (32'(request.port) == port);
    end
  end

  gdb_regs_local #(
      .NUM_PORTS        (NUM_PORTS),
      .FRAME_WORDS      (FRAME_WORDS),
      .ALLOCS_PER_PORT  (ALLOCS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .GRANTS_PER_LIST  (GRANTS_PER_LIST),
      .PROFILES_PER_PORT(PROFILES_PER_PORT),
      .WINDOWS_PER_PORT (WINDOWS_PER_PORT)
  ) u_local (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_ready                (!sweeping_r),
      .i_request_valid        (request_valid),
      .i_request              (request),
      .o_response             (local_response),
      .i_frame_status         (i_frame_status),
      .i_solve_busy           (i_solve_busy),
      .i_commit_busy          (commit_busy),
      .i_active_bank          (active_bank),
      .i_port_pending         (port_pending),
      .i_global_pending       (global_pending),
      .i_ranging_result       (i_ranging_result),
      .o_ranging_command_valid(o_ranging_command_valid),
      .i_ranging_command_ready(i_ranging_command_ready),
      .o_ranging_command_onu  (o_ranging_command_onu),
      .o_host_read_valid      (o_host_read_valid),
      .o_host_read_target     (o_host_read_target),
      .o_host_read_port       (o_host_read_port),
      .o_host_read_index      (o_host_read_index),
      .o_host_read_word       (o_host_read_word),
      .i_host_read_done       (i_host_read_done),
      .i_host_read_data       (i_host_read_data),
      .i_host_read_error      (i_host_read_error),
      .o_timeout_event        (timeout_event),
      .o_activity_clear       (o_activity_clear)
  );

  // ===========================================================================
  // Response select
  // ===========================================================================

  always_comb begin
    response = '0;
    if (request_valid) begin
      case (region_e'(request.region))
        REGION_SETTINGS, REGION_PROFILE:          response = config_response[request.port];
        REGION_SLA:                               response = tables_response[request.port];
        REGION_ONU, REGION_WINDOW:                response = store_response;
        REGION_LIVE:                              response = live_response;
        REGION_COMMIT:                            response = commit_response;
        REGION_GLOBAL_EVENTS, REGION_PORT_EVENTS: response = events_response;
        REGION_ECC:                               response = ecc_response;
        default:                                  response = local_response;
      endcase
    end
  end

  // ===========================================================================
  // Active table read data
  // ===========================================================================

  gdb_regs_reads #(
      .NUM_PORTS(NUM_PORTS)
  ) u_reads (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_sla_read(i_sla_read_valid),
      .i_sla_port(i_sla_read_port),
      .i_sla_data(sla_data),
      .i_sla_bad (sla_bad),
      .o_sla_data(o_sla_read_data),
      .o_sla_bad (o_sla_read_bad)
  );

  // ===========================================================================
  // Power coordinator reads and activity
  // ===========================================================================

  // The wake sweep shares its ONU copy with the commit walk and the copy,
  // and waits for their reads.
  assign o_power_read_ready = power_ready;
  assign power_read = i_power_read_valid && o_power_read_ready;

  // Live reads, the power coordinator's last
  assign live_read_valid = {power_read, i_live_read_valid};
  assign live_read_port = {i_power_read_port, i_live_read_port};
  assign live_read_onu = {i_power_read_onu, i_live_read_onu};

  always_comb begin
    for (int read = 0; read < TABLE_READS; read++) begin
      table_onu_index[read] = T_ONU_W'(i_onu_read_index[read]);
    end
    for (int read = 0; read <= LIVE_READ_PORTS; read++) begin
      live_onu_index[read] = T_ONU_W'(live_read_onu[read]);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      fallback_onu_index[port] = T_ONU_W'(i_fallback_read_onu[port]);
      ranging_onu_index[port]  = T_ONU_W'(i_ranging_write_onu[port]);
      wake_onu_index[port]     = T_ONU_W'(i_wake_write_onu[port]);
    end
  end
  assign o_live_read_data  = live_read_data[LIVE_READ_PORTS-1:0];
  assign o_power_read_live = live_read_data[LIVE_READ_PORTS];

  // Host access to a shadow register, profile or table
  always_comb begin
    case (region_e'(request.region))
      REGION_PROFILE, REGION_SLA, REGION_ONU, REGION_WINDOW: shadow_request = 1'b1;
      REGION_SETTINGS: begin
        shadow_request = (request.index[5:0] != PORT_PLACED) &&
                         (request.index[5:0] != PORT_EQD_LIMIT);
      end
      default: shadow_request = 1'b0;
    endcase
  end

  assign o_shadow_access = request_valid && shadow_request;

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
      sweeping_r |-> !i_sla_read_valid && !(|i_onu_read_valid) && !i_window_read_valid &&
                     !(|i_fallback_read_valid) && !i_phase_read_valid)
  else $error("gdb_regs: table read during the initialization sweep");

  a_no_write_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(walking & copy_busy)) == 1'b0)
  else $error("gdb_regs: walk and copy of one port at once");

  // Every table RAM access needs its group awake, so these name the access
  // that met a sleeping group before the RAM wrapper fails.
  a_active_tables_awake :
  assert property (@(posedge i_clk) i_rst_n && (sweeping_r || o_commit_active ||
                   i_sla_read_valid || (|i_onu_read_valid) || i_window_read_valid ||
                   (|i_fallback_read_valid) || power_read ||
                   i_phase_read_valid) |-> !i_active_tables_sleep)
  else $error("gdb_regs: active table access while the active tables sleep");

  a_shadow_tables_awake :
  assert property (@(posedge i_clk) i_rst_n && (sweeping_r || o_commit_active ||
                   o_shadow_access) |-> !i_shadow_tables_sleep)
  else $error("gdb_regs: shadow table access while the shadow tables sleep");

  a_commit_active_busy :
  assert property (@(posedge i_clk) i_rst_n && o_commit_active |-> (|commit_busy))
  else $error("gdb_regs: commit activity without a busy commit");

  a_power_read_in_range :
  assert property (@(posedge i_clk) i_rst_n && power_read |->
                   (32'(i_power_read_port) < NUM_PORTS) &&
                   (32'(i_power_read_onu) < ONUS_PER_PORT))
  else $error("gdb_regs: power coordinator read out of range");
`endif

endmodule
