// =============================================================================
// gdb_top.sv : four-port upstream bandwidth scheduler top level
// =============================================================================

module gdb_top
  import gdb_pkg::PORT_W, gdb_pkg::ALLOC_W, gdb_pkg::ONU_W, gdb_pkg::WINDOW_W;
  import gdb_pkg::ENTRY_W, gdb_pkg::WORD_W, gdb_pkg::EQD_W, gdb_pkg::OCC_W, gdb_pkg::PHASE_W;
  import gdb_pkg::STREAM_W, gdb_pkg::REPORT_W, gdb_pkg::APB_ADDR_W, gdb_pkg::APB_DATA_W;
  import gdb_pkg::frame_status_t, gdb_pkg::port_cfg_t, gdb_pkg::profile_entry_t;
  import gdb_pkg::onu_entry_t, gdb_pkg::onu_live_t, gdb_pkg::window_entry_t;
  import gdb_pkg::sla_entry_t, gdb_pkg::hint_t, gdb_pkg::burst_event_t;
  import gdb_pkg::walk_entry_t, gdb_pkg::walk_decision_t, gdb_pkg::writeback_t;
  import gdb_pkg::entitlement_t, gdb_pkg::debit_t, gdb_pkg::grant_record_t;
  import gdb_pkg::list_entry_t;
  import gdb_placement_pkg::list_view_t;
  import gdb_regs_pkg::EXTERNAL_EVENTS, gdb_regs_pkg::HOST_TARGETS;
  import gdb_regs_pkg::TARGET_SUPERVISOR, gdb_regs_pkg::TARGET_OCCUPANCY;
  import gdb_regs_pkg::TARGET_CREDIT, gdb_regs_pkg::TARGET_ESTIMATE, gdb_regs_pkg::TARGET_ACTIVITY;
  import gdb_regs_pkg::INSTANCE_W, gdb_regs_pkg::ECC_WORD_W, gdb_regs_pkg::ECC_LANE_W;
  import gdb_regs_pkg::ECC_BIT_W, gdb_regs_pkg::ECC_LANES_W;
  import gdb_power_pkg::ACTIVITY_INDEX_W;
#(
    parameter  int unsigned NUM_PORTS         = gdb_pkg::NUM_PORTS,
    parameter  int unsigned FRAME_WORDS       = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned ALLOCS_PER_PORT   = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned ONUS_PER_PORT     = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned GRANTS_PER_LIST   = gdb_pkg::GRANTS_PER_LIST,
    parameter  int unsigned PROFILES_PER_PORT = gdb_pkg::PROFILES_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT  = gdb_pkg::WINDOWS_PER_PORT,
    localparam int unsigned P                 = NUM_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 host port
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

    // Framer
    input  logic [P-1:0]               i_frame_sync,
    input  logic [P-1:0]               i_report_valid,
    output logic [P-1:0]               o_report_ready,
    input  logic [P-1:0][REPORT_W-1:0] i_report_data,
    input  logic [P-1:0]               i_burst_event_valid,
    output logic [P-1:0]               o_burst_event_ready,
    input  logic [P-1:0][STREAM_W-1:0] i_burst_event_data,
    output logic [P-1:0]               o_grant_valid,
    input  logic [P-1:0]               i_grant_ready,
    output logic [P-1:0][STREAM_W-1:0] o_grant_data,
    output logic [P-1:0]               o_grant_last,
    output logic [P-1:0]               o_grant_fallback,

    // Radio unit hints
    input  logic                i_hint_valid,
    output logic                o_hint_ready,
    input  logic [STREAM_W-1:0] i_hint_data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PORT_INDEX_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned LIST_COUNT_W = $clog2(GRANTS_PER_LIST + 1);
  localparam int unsigned INIT_SWEEP_CYCLES = (ALLOCS_PER_PORT > 2 * GRANTS_PER_LIST) ?
      ALLOCS_PER_PORT : 2 * GRANTS_PER_LIST;
  localparam int unsigned INIT_SWEEP_W = $clog2(INIT_SWEEP_CYCLES);

  // Shared ONU read ports of the register unit
  localparam int unsigned TABLE_READS = 2;
  localparam int unsigned READ_SOLVER = 0;
  localparam int unsigned READ_PLACER = 1;
  localparam int unsigned READ_GRANT = 2;
  localparam int unsigned LIVE_READ_PORTS = READ_GRANT + NUM_PORTS;

  // Per-port event bits, numbered from the first external event (4)
  localparam int unsigned EVENT_SYNC_ERROR = 0;
  localparam int unsigned EVENT_SYNC_LOSS = 1;
  localparam int unsigned EVENT_RANGING_DONE = 2;
  localparam int unsigned EVENT_RANGING_FAILED = 3;
  localparam int unsigned EVENT_LOST = 4;
  localparam int unsigned EVENT_LATE = 5;
  localparam int unsigned EVENT_ROGUE = 6;
  localparam int unsigned EVENT_MALFORMED_REPORT = 7;
  localparam int unsigned EVENT_BURST_ERROR = 8;
  localparam int unsigned EVENT_HINT_DROPPED = 9;
  localparam int unsigned EVENT_FALLBACK = 10;
  localparam int unsigned EVENT_PLACER_FAULT = 11;

  // Owners of protected RAMs that report to the register unit
  localparam int unsigned ECC_OWNERS = 6;
  localparam int unsigned OWNER_SOLVER = 0;
  localparam int unsigned OWNER_CREDIT = 1;
  localparam int unsigned OWNER_INGRESS = 2;
  localparam int unsigned OWNER_MONITOR = 3;
  localparam int unsigned OWNER_GRANT = 4;
  localparam int unsigned OWNER_SUPERVISOR = 5;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // Frame timers
  frame_status_t  [              P-1:0]                        frame_status;
  logic           [              P-1:0]                        sync_error;
  logic           [              P-1:0]                        sync_loss;

  // Register unit
  port_cfg_t      [              P-1:0]                        port_cfg;
  profile_entry_t [              P-1:0][PROFILES_PER_PORT-1:0] profiles;
  logic           [              P-1:0]                        bank_swap;
  logic           [              P-1:0][  ALLOCS_PER_PORT-1:0] alloc_enable;
  logic           [              P-1:0][  ALLOCS_PER_PORT-1:0] alloc_assured;
  logic           [              P-1:0][            EQD_W-1:0] eqd_limit;
  logic                                                        regs_init_done;
  sla_entry_t                                                  sla_read_data;
  logic                                                        sla_read_bad;
  logic           [    TABLE_READS-1:0]                        onu_read_valid;
  logic           [    TABLE_READS-1:0][           PORT_W-1:0] onu_read_port;
  logic           [    TABLE_READS-1:0][            ONU_W-1:0] onu_read_index;
  onu_entry_t     [    TABLE_READS-1:0]                        onu_read_data;
  logic           [    TABLE_READS-1:0]                        onu_read_bad;
  window_entry_t                                               window_read_data;
  logic                                                        window_read_bad;
  logic           [LIVE_READ_PORTS-1:0]                        live_read_valid;
  logic           [LIVE_READ_PORTS-1:0][           PORT_W-1:0] live_read_port;
  logic           [LIVE_READ_PORTS-1:0][            ONU_W-1:0] live_read_onu;
  onu_live_t      [LIVE_READ_PORTS-1:0]                        live_read_data;
  logic           [              P-1:0]                        ranging_write_ready;
  logic           [              P-1:0]                        wake_write_ready;
  logic           [              P-1:0]                        ranging_command_valid;
  logic           [          ONU_W-1:0]                        ranging_command_onu;
  logic           [              P-1:0][  EXTERNAL_EVENTS-1:0] port_events;
  logic                                                        host_read_valid;
  logic           [                2:0]                        host_read_target;
  logic           [         PORT_W-1:0]                        host_read_port;
  logic           [                8:0]                        host_read_index;
  logic                                                        host_read_word;
  logic           [   HOST_TARGETS-1:0]                        host_read_done;
  logic           [   HOST_TARGETS-1:0][       APB_DATA_W-1:0] host_read_data;
  logic           [   HOST_TARGETS-1:0]                        host_read_error;
  logic                                                        activity_clear;
  logic                                                        commit_active;
  logic                                                        shadow_access;
  logic           [              P-1:0][            ALLOC_W:0] assured_allocs;
  logic                                                        sla_copy_valid;
  logic           [         PORT_W-1:0]                        sla_copy_port;
  logic           [        ALLOC_W-1:0]                        sla_copy_alloc;
  logic                                                        sla_copy_enable;
  logic           [          ONU_W-1:0]                        sla_copy_onu;
  logic                                                        sla_copy_reporting;
  logic                                                        lc_copy_valid;
  logic           [         PORT_W-1:0]                        lc_copy_port;
  logic           [        ALLOC_W-1:0]                        lc_copy_alloc;

  // Report ingress
  logic                                                        walk_valid;
  walk_entry_t                                                 walk_entry;
  logic                                                        walk_empty;
  logic           [              P-1:0]                        cut_applied;
  logic                                                        writeback_ready;
  logic                                                        rotation_ready;
  logic           [         WORD_W-1:0]                        hint_words;
  logic                                                        activate_ready;
  logic           [              P-1:0]                        written_valid;
  logic           [              P-1:0][            ONU_W-1:0] written_onu;
  logic           [              P-1:0][            OCC_W-1:0] written_occupancy;
  logic           [              P-1:0]                        report_malformed;
  logic                                                        hint_malformed;
  logic           [              P-1:0]                        hint_dropped;
  logic                                                        ingress_active;
  logic                                                        ingress_ram_active;
  logic                                                        ingress_init_done;

  // Credit engine
  entitlement_t                                                entitlement;
  logic                                                        entitle_valid;
  logic                                                        entitle_bad;
  logic                                                        debit_ready;
  logic                                                        sla_read;
  logic           [         PORT_W-1:0]                        sla_read_port;
  logic           [        ALLOC_W-1:0]                        sla_read_alloc;
  logic                                                        credit_active;
  logic                                                        credit_init_done;

  // Solver
  logic                                                        solver_active;
  logic           [              P-1:0]                        monitor_settled;
  logic                                                        phase_read;
  logic           [   PORT_INDEX_W-1:0]                        phase_read_port;
  logic           [        PHASE_W-1:0]                        phase_read_frame;
  logic           [         WORD_W-1:0]                        phase_read_free;
  logic           [                7:0]                        phase_read_slots;
  logic                                                        phase_read_bad;
  logic                                                        solver_onu_read;
  logic           [   PORT_INDEX_W-1:0]                        solver_onu_read_port;
  logic           [          ONU_W-1:0]                        solver_onu_read_index;
  logic           [              P-1:0][                  1:0] discovery_open;
  logic                                                        walk_start;
  logic           [   PORT_INDEX_W-1:0]                        walk_start_port;
  logic                                                        decision_valid;
  walk_decision_t                                              decision;
  logic                                                        writeback_valid;
  writeback_t                                                  writeback;
  logic           [   PORT_INDEX_W-1:0]                        writeback_port;
  logic                                                        rotation_valid;
  logic           [   PORT_INDEX_W-1:0]                        rotation_port;
  logic                                                        rotation_left_out;
  logic           [          ONU_W-1:0]                        rotation_onu;
  logic           [        ALLOC_W-1:0]                        rotation_alloc;
  logic                                                        entitle_request;
  logic           [   PORT_INDEX_W-1:0]                        entitle_port;
  logic           [        ALLOC_W-1:0]                        entitle_alloc;
  logic                                                        debit_valid;
  debit_t                                                      debit;
  logic           [   PORT_INDEX_W-1:0]                        debit_port;
  logic                                                        estimate_valid;
  logic                                                        estimate_used;
  logic           [   PORT_INDEX_W-1:0]                        estimate_port;
  logic           [        ALLOC_W-1:0]                        estimate_alloc;
  logic                                                        record_valid;
  grant_record_t                                               record;
  logic           [   PORT_INDEX_W-1:0]                        record_port;
  logic           [              P-1:0]                        solver_busy;
  logic           [              P-1:0]                        solve_busy;
  logic           [              P-1:0]                        gather_busy;

  // Placer
  logic                                                        record_ready;
  logic                                                        placer_window_read;
  logic           [         PORT_W-1:0]                        placer_window_port;
  logic           [       WINDOW_W-1:0]                        placer_window_index;
  logic                                                        placer_onu_read;
  logic           [         PORT_W-1:0]                        placer_onu_port;
  logic           [          ONU_W-1:0]                        placer_onu_index;
  logic                                                        hint_read;
  logic           [         PORT_W-1:0]                        hint_read_port;
  logic           [        ALLOC_W-1:0]                        hint_read_alloc;
  logic                                                        list_write;
  logic           [         PORT_W-1:0]                        list_write_port;
  logic           [        ENTRY_W-1:0]                        list_write_index;
  list_entry_t                                                 list_write_entry;
  logic                                                        list_done;
  logic           [         PORT_W-1:0]                        list_done_port;
  logic           [   LIST_COUNT_W-1:0]                        list_done_count;
  logic           [              P-1:0]                        list_complete;
  logic           [              P-1:0]                        placer_fault;
  logic                                                        placer_busy;

  // Grant output
  logic                                                        list_write_ready;
  logic           [              P-1:0]                        abandon;
  logic           [              P-1:0]                        fallback_event;
  logic           [              P-1:0]                        grant_onu_read;
  logic           [              P-1:0][            ONU_W-1:0] grant_onu_index;
  onu_live_t      [              P-1:0]                        grant_onu_live;
  onu_entry_t     [              P-1:0]                        grant_onu_entry;
  logic           [              P-1:0]                        grant_onu_bad;
  list_entry_t    [              P-1:0]                        supervisor_entry;
  list_view_t     [              P-1:0]                        list_current;
  list_view_t     [              P-1:0]                        list_previous;
  logic                                                        grant_busy;

  // Discovery
  logic           [              P-1:0]                        command_ready;
  logic           [              P-1:0]                        serial_open;
  logic           [              P-1:0]                        ranging_open;
  logic           [              P-1:0][            ONU_W-1:0] ranging_onu;
  logic           [              P-1:0]                        ranging_event_ready;
  logic           [              P-1:0]                        live_write_valid;
  logic           [              P-1:0][            ONU_W-1:0] live_write_onu;
  logic           [              P-1:0][            EQD_W-1:0] live_write_eqd;
  logic           [              P-1:0]                        live_write_ranged;
  logic           [              P-1:0][       APB_DATA_W-1:0] ranging_result;
  logic           [              P-1:0]                        ranging_done;
  logic           [              P-1:0]                        ranging_failed;
  logic           [              P-1:0]                        ranging_error;

  // Power coordinator
  logic           [              P-1:0]                        wake_write_valid;
  logic           [              P-1:0][            ONU_W-1:0] wake_write_onu;
  logic           [              P-1:0]                        wake_write_awake;
  logic           [              P-1:0]                        live_hold;
  logic                                                        power_onu_read;
  logic                                                        power_onu_ready;
  logic           [         PORT_W-1:0]                        power_onu_port;
  logic           [          ONU_W-1:0]                        power_onu_index;
  onu_entry_t                                                  power_onu_entry;
  onu_live_t                                                   power_onu_live;
  logic                                                        power_onu_bad;
  logic                                                        solver_enable;
  logic                                                        credit_enable;
  logic                                                        monitor_enable;
  logic                                                        placer_enable;
  logic                                                        grant_enable;
  logic                                                        supervisor_enable;
  logic                                                        sleep_estimate;
  logic                                                        sleep_occupancy;
  logic                                                        sleep_credit;
  logic                                                        sleep_active_tables;
  logic                                                        sleep_shadow_tables;
  logic                                                        sleep_lists;
  logic                                                        sleep_supervisor;
  logic                                                        activity_read_done;
  logic           [     APB_DATA_W-1:0]                        activity_read_data;

  // Traffic monitor
  logic                                                        monitor_active;
  logic           [              P-1:0]                        usage_ready;
  logic           [              P-1:0]                        usage_error;
  logic           [          OCC_W-1:0]                        estimate;
  logic                                                        activate_valid;
  logic           [         PORT_W-1:0]                        activate_port;
  logic           [        ALLOC_W-1:0]                        activate_alloc;
  logic                                                        estimate_read_done;
  logic           [               63:0]                        estimate_read_data;
  logic           [     APB_DATA_W-1:0]                        estimate_read_word;

  // Burst supervisor
  logic                                                        supervisor_active;
  logic                                                        supervisor_init_done;
  logic           [              P-1:0]                        list_read;
  logic           [              P-1:0]                        list_read_previous;
  logic           [              P-1:0][          ENTRY_W-1:0] list_read_index;
  logic           [              P-1:0]                        usage_valid;
  logic           [              P-1:0]                        ranging_event_valid;
  burst_event_t   [              P-1:0]                        routed_event;
  logic           [              P-1:0]                        burst_lost;
  logic           [              P-1:0]                        burst_late;
  logic           [              P-1:0]                        burst_rogue;
  logic           [              P-1:0]                        burst_event_error;
  logic                                                        supervisor_read_done;
  logic           [     APB_DATA_W-1:0]                        supervisor_read_data;

  // Host read answers of the ingress and the credit engine
  logic                                                        occupancy_read_done;
  logic           [     APB_DATA_W-1:0]                        occupancy_read_data;
  logic                                                        credit_read_done;
  logic           [     APB_DATA_W-1:0]                        credit_read_data;

  // Scrub slot, injection command and error reports
  logic                                                        scrub_slot;
  logic                                                        scrub_start;
  logic                                                        inject_valid;
  logic           [     INSTANCE_W-1:0]                        inject_instance;
  logic           [     ECC_WORD_W-1:0]                        inject_word;
  logic           [     ECC_LANE_W-1:0]                        inject_lane;
  logic           [      ECC_BIT_W-1:0]                        inject_first;
  logic           [      ECC_BIT_W-1:0]                        inject_second;
  logic                                                        inject_two;
  logic           [     ECC_OWNERS-1:0]                        inject_done;
  logic           [     ECC_OWNERS-1:0][      ECC_LANES_W-1:0] ecc_corrected;
  logic           [     ECC_OWNERS-1:0][      ECC_LANES_W-1:0] ecc_uncorrectable;
  logic           [     ECC_OWNERS-1:0]                        ecc_first_valid;
  logic           [     ECC_OWNERS-1:0][       INSTANCE_W-1:0] ecc_first_instance;
  logic           [     ECC_OWNERS-1:0][       ECC_WORD_W-1:0] ecc_first_word;
  logic           [     ECC_OWNERS-1:0][       ECC_LANE_W-1:0] ecc_first_lane;
  logic           [     ECC_OWNERS-1:0][      ECC_LANES_W-1:0] scrub_writes;

  // Outputs without a reader. Each case is given where the signal is driven.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                        regs_init_sweep;
  logic           [   INIT_SWEEP_W-1:0]                        regs_init_address;
  logic           [              P-1:0]                        solver_done;
  logic           [         PORT_W-1:0]                        entitle_answer_port;
  logic           [        ALLOC_W-1:0]                        entitle_answer_alloc;
  logic                                                        ingress_enable;
  logic                                                        sleep_work;
  logic           [              P-1:0]                        commit_busy;
  logic           [     APB_DATA_W-1:0]                        scrub_interval;
  logic                                                        scrub_interval_write;
  logic                                                        occupancy_read_error;
  logic                                                        credit_read_error;
  logic                                                        estimate_read_error;
  logic                                                        supervisor_read_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Frame timers
  // ===========================================================================

  for (genvar port = 0; port < P; port++) begin : g_timer
    gdb_frame_timer #(
        .FRAME_WORDS(FRAME_WORDS)
    ) u_frame_timer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_frame_sync(i_frame_sync[port]),
        .i_enable    (port_cfg[port].enable),
        .i_cutoff    (port_cfg[port].cutoff),
        .i_deadline  (port_cfg[port].deadline),
        .o_status    (frame_status[port]),
        .o_sync_error(sync_error[port]),
        .o_sync_loss (sync_loss[port])
    );
  end

  // ===========================================================================
  // Register unit
  // ===========================================================================

  // Port events 4 to 15
  always_comb begin
    for (int port = 0; port < P; port++) begin
      port_events[port]                         = '0;
      port_events[port][EVENT_SYNC_ERROR]       = sync_error[port];
      port_events[port][EVENT_SYNC_LOSS]        = sync_loss[port];
      port_events[port][EVENT_RANGING_DONE]     = ranging_done[port];
      port_events[port][EVENT_RANGING_FAILED]   = ranging_failed[port];
      port_events[port][EVENT_LOST]             = burst_lost[port];
      port_events[port][EVENT_LATE]             = burst_late[port];
      port_events[port][EVENT_ROGUE]            = burst_rogue[port];
      port_events[port][EVENT_MALFORMED_REPORT] = report_malformed[port];
      port_events[port][EVENT_BURST_ERROR]      = burst_event_error[port];
      port_events[port][EVENT_HINT_DROPPED]     = hint_dropped[port];
      port_events[port][EVENT_FALLBACK]         = fallback_event[port];
      port_events[port][EVENT_PLACER_FAULT]     = placer_fault[port];
    end
  end

  // Host reads of the live windows
  assign estimate_read_word = host_read_word ? estimate_read_data[63:32] : estimate_read_data[31:0];

  always_comb begin
    host_read_done                     = '0;
    host_read_data                     = '0;
    host_read_error                    = '0;
    host_read_done[TARGET_SUPERVISOR]  = supervisor_read_done;
    host_read_data[TARGET_SUPERVISOR]  = supervisor_read_data;
    host_read_error[TARGET_SUPERVISOR] = supervisor_read_error;
    host_read_done[TARGET_OCCUPANCY]   = occupancy_read_done;
    host_read_data[TARGET_OCCUPANCY]   = occupancy_read_data;
    host_read_error[TARGET_OCCUPANCY]  = occupancy_read_error;
    host_read_done[TARGET_CREDIT]      = credit_read_done;
    host_read_data[TARGET_CREDIT]      = credit_read_data;
    host_read_error[TARGET_CREDIT]     = credit_read_error;
    host_read_done[TARGET_ESTIMATE]    = estimate_read_done;
    host_read_data[TARGET_ESTIMATE]    = estimate_read_word;
    host_read_error[TARGET_ESTIMATE]   = estimate_read_error;
    host_read_done[TARGET_ACTIVITY]    = activity_read_done;
    host_read_data[TARGET_ACTIVITY]    = activity_read_data;
  end

  gdb_regs #(
      .NUM_PORTS        (NUM_PORTS),
      .FRAME_WORDS      (FRAME_WORDS),
      .ALLOCS_PER_PORT  (ALLOCS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .GRANTS_PER_LIST  (GRANTS_PER_LIST),
      .PROFILES_PER_PORT(PROFILES_PER_PORT),
      .WINDOWS_PER_PORT (WINDOWS_PER_PORT),
      .LIVE_READ_PORTS  (LIVE_READ_PORTS)
  ) u_regs (
      .i_clk                          (i_clk),
      .i_rst_n                        (i_rst_n),
      .i_psel                         (i_psel),
      .i_penable                      (i_penable),
      .i_pwrite                       (i_pwrite),
      .i_paddr                        (i_paddr),
      .i_pwdata                       (i_pwdata),
      .i_pstrb                        (i_pstrb),
      .i_pprot                        (i_pprot),
      .o_prdata                       (o_prdata),
      .o_pready                       (o_pready),
      .o_pslverr                      (o_pslverr),
      .o_irq                          (o_irq),
      // Every unit runs its own sweep of the same length.
      .o_init_sweep                   (regs_init_sweep),
      .o_init_address                 (regs_init_address),
      .o_init_done                    (regs_init_done),
      .i_frame_status                 (frame_status),
      .i_solve_busy                   (solve_busy),
      .i_live_hold                    (live_hold),
      .i_active_tables_sleep          (sleep_active_tables),
      .i_shadow_tables_sleep          (sleep_shadow_tables),
      .o_commit_active                (commit_active),
      .o_shadow_access                (shadow_access),
      .o_port_cfg                     (port_cfg),
      .o_profiles                     (profiles),
      .o_bank_swap                    (bank_swap),
      // The power coordinator takes o_commit_active instead.
      .o_commit_busy                  (commit_busy),
      .o_alloc_enable                 (alloc_enable),
      .o_alloc_assured                (alloc_assured),
      .o_eqd_limit                    (eqd_limit),
      .o_assured_allocs               (assured_allocs),
      .o_sla_copy_valid               (sla_copy_valid),
      .o_sla_copy_port                (sla_copy_port),
      .o_sla_copy_alloc               (sla_copy_alloc),
      .o_sla_copy_enable              (sla_copy_enable),
      .o_sla_copy_onu                 (sla_copy_onu),
      .o_sla_copy_reporting           (sla_copy_reporting),
      .o_lc_copy_valid                (lc_copy_valid),
      .o_lc_copy_port                 (lc_copy_port),
      .o_lc_copy_alloc                (lc_copy_alloc),
      .i_sla_read_valid               (sla_read),
      .i_sla_read_port                (sla_read_port),
      .i_sla_read_alloc               (sla_read_alloc),
      .o_sla_read_data                (sla_read_data),
      .o_sla_read_bad                 (sla_read_bad),
      .i_onu_read_valid               (onu_read_valid),
      .i_onu_read_port                (onu_read_port),
      .i_onu_read_index               (onu_read_index),
      .o_onu_read_data                (onu_read_data),
      .o_onu_read_bad                 (onu_read_bad),
      .i_window_read_valid            (placer_window_read),
      .i_window_read_port             (placer_window_port),
      .i_window_read_index            (placer_window_index),
      .o_window_read_data             (window_read_data),
      .o_window_read_bad              (window_read_bad),
      .i_phase_read_valid             (phase_read),
      .i_phase_read_port              (PORT_W'(phase_read_port)),
      .i_phase_read_frame             (phase_read_frame),
      .o_phase_read_free              (phase_read_free),
      .o_phase_read_slots             (phase_read_slots),
      .o_phase_read_bad               (phase_read_bad),
      .i_fallback_read_valid          (grant_onu_read),
      .i_fallback_read_onu            (grant_onu_index),
      .o_fallback_read_entry          (grant_onu_entry),
      .o_fallback_read_bad            (grant_onu_bad),
      .i_live_read_valid              (live_read_valid),
      .i_live_read_port               (live_read_port),
      .i_live_read_onu                (live_read_onu),
      .o_live_read_data               (live_read_data),
      .i_ranging_write_valid          (live_write_valid),
      .o_ranging_write_ready          (ranging_write_ready),
      .i_ranging_write_onu            (live_write_onu),
      .i_ranging_write_eqd            (live_write_eqd),
      .i_ranging_write_ranged         (live_write_ranged),
      .i_wake_write_valid             (wake_write_valid),
      .o_wake_write_ready             (wake_write_ready),
      .i_wake_write_onu               (wake_write_onu),
      .i_wake_write_awake             (wake_write_awake),
      .i_power_read_valid             (power_onu_read),
      .o_power_read_ready             (power_onu_ready),
      .i_power_read_port              (power_onu_port),
      .i_power_read_onu               (power_onu_index),
      .o_power_read_entry             (power_onu_entry),
      .o_power_read_bad               (power_onu_bad),
      .o_power_read_live              (power_onu_live),
      .o_ranging_command_valid        (ranging_command_valid),
      .i_ranging_command_ready        (command_ready),
      .o_ranging_command_onu          (ranging_command_onu),
      .i_ranging_result               (ranging_result),
      .i_event                        (port_events),
      .i_malformed_hint               (hint_malformed),
      .o_host_read_valid              (host_read_valid),
      .o_host_read_target             (host_read_target),
      .o_host_read_port               (host_read_port),
      .o_host_read_index              (host_read_index),
      .o_host_read_word               (host_read_word),
      .i_host_read_done               (host_read_done),
      .i_host_read_data               (host_read_data),
      .i_host_read_error              (host_read_error),
      .o_activity_clear               (activity_clear),
      .o_scrub_interval               (scrub_interval),
      .o_scrub_interval_write         (scrub_interval_write),
      .i_scrub_slot                   (scrub_slot),
      .o_inject_valid                 (inject_valid),
      .o_inject_instance              (inject_instance),
      .o_inject_word                  (inject_word),
      .o_inject_lane                  (inject_lane),
      .o_inject_first                 (inject_first),
      .o_inject_second                (inject_second),
      .o_inject_two                   (inject_two),
      .i_solver_inject_done           (inject_done[OWNER_SOLVER]),
      .i_solver_ecc_corrected         (ecc_corrected[OWNER_SOLVER]),
      .i_solver_ecc_uncorrectable     (ecc_uncorrectable[OWNER_SOLVER]),
      .i_solver_ecc_first_valid       (ecc_first_valid[OWNER_SOLVER]),
      .i_solver_ecc_first_instance    (ecc_first_instance[OWNER_SOLVER]),
      .i_solver_ecc_first_word        (ecc_first_word[OWNER_SOLVER]),
      .i_solver_ecc_first_lane        (ecc_first_lane[OWNER_SOLVER]),
      .i_solver_scrub_writes          (scrub_writes[OWNER_SOLVER]),
      .i_credit_inject_done           (inject_done[OWNER_CREDIT]),
      .i_credit_ecc_corrected         (ecc_corrected[OWNER_CREDIT]),
      .i_credit_ecc_uncorrectable     (ecc_uncorrectable[OWNER_CREDIT]),
      .i_credit_ecc_first_valid       (ecc_first_valid[OWNER_CREDIT]),
      .i_credit_ecc_first_instance    (ecc_first_instance[OWNER_CREDIT]),
      .i_credit_ecc_first_word        (ecc_first_word[OWNER_CREDIT]),
      .i_credit_ecc_first_lane        (ecc_first_lane[OWNER_CREDIT]),
      .i_credit_scrub_writes          (scrub_writes[OWNER_CREDIT]),
      .i_ingress_inject_done          (inject_done[OWNER_INGRESS]),
      .i_ingress_ecc_corrected        (ecc_corrected[OWNER_INGRESS]),
      .i_ingress_ecc_uncorrectable    (ecc_uncorrectable[OWNER_INGRESS]),
      .i_ingress_ecc_first_valid      (ecc_first_valid[OWNER_INGRESS]),
      .i_ingress_ecc_first_instance   (ecc_first_instance[OWNER_INGRESS]),
      .i_ingress_ecc_first_word       (ecc_first_word[OWNER_INGRESS]),
      .i_ingress_ecc_first_lane       (ecc_first_lane[OWNER_INGRESS]),
      .i_ingress_scrub_writes         (scrub_writes[OWNER_INGRESS]),
      .i_monitor_inject_done          (inject_done[OWNER_MONITOR]),
      .i_monitor_ecc_corrected        (ecc_corrected[OWNER_MONITOR]),
      .i_monitor_ecc_uncorrectable    (ecc_uncorrectable[OWNER_MONITOR]),
      .i_monitor_ecc_first_valid      (ecc_first_valid[OWNER_MONITOR]),
      .i_monitor_ecc_first_instance   (ecc_first_instance[OWNER_MONITOR]),
      .i_monitor_ecc_first_word       (ecc_first_word[OWNER_MONITOR]),
      .i_monitor_ecc_first_lane       (ecc_first_lane[OWNER_MONITOR]),
      .i_monitor_scrub_writes         (scrub_writes[OWNER_MONITOR]),
      .i_grant_inject_done            (inject_done[OWNER_GRANT]),
      .i_grant_ecc_corrected          (ecc_corrected[OWNER_GRANT]),
      .i_grant_ecc_uncorrectable      (ecc_uncorrectable[OWNER_GRANT]),
      .i_grant_ecc_first_valid        (ecc_first_valid[OWNER_GRANT]),
      .i_grant_ecc_first_instance     (ecc_first_instance[OWNER_GRANT]),
      .i_grant_ecc_first_word         (ecc_first_word[OWNER_GRANT]),
      .i_grant_ecc_first_lane         (ecc_first_lane[OWNER_GRANT]),
      .i_grant_scrub_writes           (scrub_writes[OWNER_GRANT]),
      .i_supervisor_inject_done       (inject_done[OWNER_SUPERVISOR]),
      .i_supervisor_ecc_corrected     (ecc_corrected[OWNER_SUPERVISOR]),
      .i_supervisor_ecc_uncorrectable (ecc_uncorrectable[OWNER_SUPERVISOR]),
      .i_supervisor_ecc_first_valid   (ecc_first_valid[OWNER_SUPERVISOR]),
      .i_supervisor_ecc_first_instance(ecc_first_instance[OWNER_SUPERVISOR]),
      .i_supervisor_ecc_first_word    (ecc_first_word[OWNER_SUPERVISOR]),
      .i_supervisor_ecc_first_lane    (ecc_first_lane[OWNER_SUPERVISOR]),
      .i_supervisor_scrub_writes      (scrub_writes[OWNER_SUPERVISOR])
  );

  // ===========================================================================
  // Table read ports
  // ===========================================================================

  // Shared ONU reads, solver then placer
  assign onu_read_valid[0] = solver_onu_read;
  assign onu_read_port[0]  = PORT_W'(solver_onu_read_port);
  assign onu_read_index[0] = solver_onu_read_index;
  assign onu_read_valid[1] = placer_onu_read;
  assign onu_read_port[1]  = placer_onu_port;
  assign onu_read_index[1] = placer_onu_index;

  // Live state reads, one per reader
  always_comb begin
    live_read_valid              = '0;
    live_read_port               = '0;
    live_read_onu                = '0;
    live_read_valid[READ_SOLVER] = solver_onu_read;
    live_read_port[READ_SOLVER]  = PORT_W'(solver_onu_read_port);
    live_read_onu[READ_SOLVER]   = solver_onu_read_index;
    live_read_valid[READ_PLACER] = placer_onu_read;
    live_read_port[READ_PLACER]  = placer_onu_port;
    live_read_onu[READ_PLACER]   = placer_onu_index;
    for (int port = 0; port < P; port++) begin
      live_read_valid[READ_GRANT+port] = grant_onu_read[port];
      live_read_port[READ_GRANT+port]  = PORT_W'(port);
      live_read_onu[READ_GRANT+port]   = grant_onu_index[port];
    end
  end

  for (genvar port = 0; port < P; port++) begin : g_grant_live
    assign grant_onu_live[port] = live_read_data[READ_GRANT+port];
  end

  // ===========================================================================
  // Report ingress
  // ===========================================================================

  gdb_report_ingress #(
      .PORTS (NUM_PORTS),
      .ALLOCS(ALLOCS_PER_PORT),
      .ONUS  (ONUS_PER_PORT)
  ) u_ingress (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep_occupancy   (sleep_occupancy),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_busy              (solver_busy),
      .i_alloc_enable      (alloc_enable),
      .i_alloc_assured     (alloc_assured),
      .i_report_valid      (i_report_valid),
      .o_report_ready      (o_report_ready),
      .i_report_data       (i_report_data),
      .i_hint_valid        (i_hint_valid),
      .o_hint_ready        (o_hint_ready),
      .i_hint_data         (hint_t'(i_hint_data)),
      .i_activate_valid    (activate_valid),
      .o_activate_ready    (activate_ready),
      .i_activate_port     (activate_port),
      .i_activate_alloc    (activate_alloc),
      .i_bank_swap         (bank_swap),
      .i_sla_copy_valid    (sla_copy_valid),
      .i_sla_copy_port     (sla_copy_port),
      .i_sla_copy_alloc    (sla_copy_alloc),
      .i_sla_copy_reporting(sla_copy_reporting),
      .i_sla_copy_onu      (sla_copy_onu),
      .i_lc_copy_valid     (lc_copy_valid),
      .i_lc_copy_port      (lc_copy_port),
      .i_lc_copy_alloc     (lc_copy_alloc),
      .i_walk_start        (walk_start),
      .i_walk_start_port   (PORT_W'(walk_start_port)),
      .o_walk_valid        (walk_valid),
      .o_walk_entry        (walk_entry),
      .o_walk_empty        (walk_empty),
      .o_cut_applied       (cut_applied),
      .i_decision_valid    (decision_valid),
      .i_decision          (decision),
      .i_writeback_valid   (writeback_valid),
      .o_writeback_ready   (writeback_ready),
      .i_writeback_port    (PORT_W'(writeback_port)),
      .i_writeback         (writeback),
      .i_rotation_valid    (rotation_valid),
      .o_rotation_ready    (rotation_ready),
      .i_rotation_port     (PORT_W'(rotation_port)),
      .i_rotation_left_out (rotation_left_out),
      .i_rotation_onu      (rotation_onu),
      .i_rotation_alloc    (rotation_alloc),
      .i_hint_read_valid   (hint_read),
      .i_hint_read_port    (hint_read_port),
      .i_hint_read_alloc   (hint_read_alloc),
      .o_hint_read_words   (hint_words),
      .i_host_read_valid   (host_read_valid && (host_read_target == TARGET_OCCUPANCY)),
      .i_host_read_port    (host_read_port),
      .i_host_read_alloc   (host_read_index),
      .i_host_read_word    (host_read_word),
      .o_host_read_done    (occupancy_read_done),
      .o_host_read_data    (occupancy_read_data),
      .o_host_read_error   (occupancy_read_error),
      .o_written_valid     (written_valid),
      .o_written_onu       (written_onu),
      .o_written_occupancy (written_occupancy),
      .o_report_malformed  (report_malformed),
      .o_hint_malformed    (hint_malformed),
      .o_hint_dropped      (hint_dropped),
      .o_active            (ingress_active),
      .o_ram_active        (ingress_ram_active),
      .o_init_done         (ingress_init_done),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done[OWNER_INGRESS]),
      .o_ecc_corrected     (ecc_corrected[OWNER_INGRESS]),
      .o_ecc_uncorrectable (ecc_uncorrectable[OWNER_INGRESS]),
      .o_ecc_first_valid   (ecc_first_valid[OWNER_INGRESS]),
      .o_ecc_first_instance(ecc_first_instance[OWNER_INGRESS]),
      .o_ecc_first_word    (ecc_first_word[OWNER_INGRESS]),
      .o_ecc_first_lane    (ecc_first_lane[OWNER_INGRESS]),
      .o_scrub_writes      (scrub_writes[OWNER_INGRESS])
  );

  // ===========================================================================
  // Credit engine
  // ===========================================================================

  // The solver takes the entitlement at a fixed latency, so the answer's port
  // and allocation have no reader.
  gdb_credit_engine #(
      .PORTS (NUM_PORTS),
      .ALLOCS(ALLOCS_PER_PORT)
  ) u_credit (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (credit_enable),
      .i_sleep_credit      (sleep_credit),
      .i_frame_status      (frame_status),
      .i_lookup_valid      (entitle_request),
      .i_lookup_port       (PORT_W'(entitle_port)),
      .i_lookup_alloc      (entitle_alloc),
      .o_entitle_valid     (entitle_valid),
      .o_entitle_port      (entitle_answer_port),
      .o_entitle_alloc     (entitle_answer_alloc),
      .o_entitle           (entitlement),
      .o_entitle_bad       (entitle_bad),
      .i_debit_valid       (debit_valid),
      .o_debit_ready       (debit_ready),
      .i_debit_port        (PORT_W'(debit_port)),
      .i_debit             (debit),
      .o_sla_read          (sla_read),
      .o_sla_read_port     (sla_read_port),
      .o_sla_read_alloc    (sla_read_alloc),
      .i_sla_read_entry    (sla_read_data),
      .i_sla_read_bad      (sla_read_bad),
      .i_host_read_valid   (host_read_valid && (host_read_target == TARGET_CREDIT)),
      .i_host_read_port    (host_read_port),
      .i_host_read_alloc   (host_read_index),
      .i_host_read_word    (host_read_word),
      .o_host_read_done    (credit_read_done),
      .o_host_read_data    (credit_read_data),
      .o_host_read_error   (credit_read_error),
      .o_active            (credit_active),
      .o_init_done         (credit_init_done),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done[OWNER_CREDIT]),
      .o_ecc_corrected     (ecc_corrected[OWNER_CREDIT]),
      .o_ecc_uncorrectable (ecc_uncorrectable[OWNER_CREDIT]),
      .o_ecc_first_valid   (ecc_first_valid[OWNER_CREDIT]),
      .o_ecc_first_instance(ecc_first_instance[OWNER_CREDIT]),
      .o_ecc_first_word    (ecc_first_word[OWNER_CREDIT]),
      .o_ecc_first_lane    (ecc_first_lane[OWNER_CREDIT]),
      .o_scrub_writes      (scrub_writes[OWNER_CREDIT])
  );

  // ===========================================================================
  // Allocation solver
  // ===========================================================================

  for (genvar port = 0; port < P; port++) begin : g_discovery_open
    assign discovery_open[port] = {ranging_open[port], serial_open[port]};
  end

  // The power coordinator takes the list completion from the placer, so
  // o_done has no reader.
  gdb_solver #(
      .PORTS    (NUM_PORTS),
      .ONUS     (ONUS_PER_PORT),
      .LIST_SIZE(GRANTS_PER_LIST),
      .PROFILES (PROFILES_PER_PORT)
  ) u_solver (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (solver_enable),
      .o_active            (solver_active),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_profiles          (profiles),
      .i_assured_allocs    (assured_allocs),
      .o_phase_read_valid  (phase_read),
      .o_phase_read_port   (phase_read_port),
      .o_phase_read_frame  (phase_read_frame),
      .i_phase_read_free   (phase_read_free),
      .i_phase_read_slots  (phase_read_slots),
      .i_phase_read_bad    (phase_read_bad),
      .o_onu_read_valid    (solver_onu_read),
      .o_onu_read_port     (solver_onu_read_port),
      .o_onu_read_index    (solver_onu_read_index),
      .i_onu_entry         (onu_read_data[0]),
      .i_onu_read_bad      (onu_read_bad[0]),
      .i_onu_live          (live_read_data[READ_SOLVER]),
      .i_discovery_open    (discovery_open),
      .o_walk_start        (walk_start),
      .o_walk_start_port   (walk_start_port),
      .i_walk_valid        (walk_valid),
      .i_walk_entry        (walk_entry),
      .i_walk_empty        (walk_empty),
      .i_cut_applied       (cut_applied),
      .o_decision_valid    (decision_valid),
      .o_decision          (decision),
      .o_writeback_valid   (writeback_valid),
      .i_writeback_ready   (writeback_ready),
      .o_writeback         (writeback),
      .o_writeback_port    (writeback_port),
      .o_rotation_valid    (rotation_valid),
      .i_rotation_ready    (rotation_ready),
      .o_rotation_port     (rotation_port),
      .o_rotation_left_out (rotation_left_out),
      .o_rotation_onu      (rotation_onu),
      .o_rotation_alloc    (rotation_alloc),
      .o_entitle_valid     (entitle_request),
      .o_entitle_port      (entitle_port),
      .o_entitle_alloc     (entitle_alloc),
      .i_entitlement       (entitlement),
      .i_entitle_bad       (entitle_bad),
      .o_debit_valid       (debit_valid),
      .i_debit_ready       (debit_ready),
      .o_debit             (debit),
      .o_debit_port        (debit_port),
      .o_estimate_valid    (estimate_valid),
      .o_estimate_port     (estimate_port),
      .o_estimate_alloc    (estimate_alloc),
      .i_estimate          (estimate),
      .o_estimate_used     (estimate_used),
      .i_settled           (monitor_settled),
      .o_record_valid      (record_valid),
      .i_record_ready      (record_ready),
      .o_record            (record),
      .o_record_port       (record_port),
      .i_list_done         (list_done),
      .i_list_done_port    (PORT_INDEX_W'(list_done_port)),
      .i_abandon           (abandon),
      .o_busy              (solver_busy),
      .o_solve_busy        (solve_busy),
      .o_gather_busy       (gather_busy),
      .o_done              (solver_done),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done[OWNER_SOLVER]),
      .o_ecc_corrected     (ecc_corrected[OWNER_SOLVER]),
      .o_ecc_uncorrectable (ecc_uncorrectable[OWNER_SOLVER]),
      .o_ecc_first_valid   (ecc_first_valid[OWNER_SOLVER]),
      .o_ecc_first_instance(ecc_first_instance[OWNER_SOLVER]),
      .o_ecc_first_word    (ecc_first_word[OWNER_SOLVER]),
      .o_ecc_first_lane    (ecc_first_lane[OWNER_SOLVER]),
      .o_scrub_writes      (scrub_writes[OWNER_SOLVER])
  );

  // ===========================================================================
  // Timeline placer
  // ===========================================================================

  gdb_placer #(
      .PORTS       (NUM_PORTS),
      .FRAME       (FRAME_WORDS),
      .WINDOWS     (WINDOWS_PER_PORT),
      .PROFILES    (PROFILES_PER_PORT),
      .LIST_ENTRIES(GRANTS_PER_LIST)
  ) u_placer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (placer_enable),
      .i_solve_start      (walk_start),
      .i_solve_port       (PORT_W'(walk_start_port)),
      .i_record_valid     (record_valid),
      .o_record_ready     (record_ready),
      .i_record           (record),
      .i_abandon          (abandon),
      .i_frame_status     (frame_status),
      .i_port_cfg         (port_cfg),
      .i_profiles         (profiles),
      .i_serial_open      (serial_open),
      .i_ranging_open     (ranging_open),
      .i_ranging_onu      (ranging_onu),
      .o_window_read      (placer_window_read),
      .o_window_read_port (placer_window_port),
      .o_window_read_index(placer_window_index),
      .i_window_entry     (window_read_data),
      .i_window_read_bad  (window_read_bad),
      .o_onu_read         (placer_onu_read),
      .o_onu_read_port    (placer_onu_port),
      .o_onu_read_index   (placer_onu_index),
      .i_onu_entry        (onu_read_data[1]),
      .i_onu_read_bad     (onu_read_bad[1]),
      .i_onu_live         (live_read_data[READ_PLACER]),
      .o_hint_read        (hint_read),
      .o_hint_read_port   (hint_read_port),
      .o_hint_read_alloc  (hint_read_alloc),
      .i_hint_words       (hint_words),
      .o_list_write       (list_write),
      .i_list_write_ready (list_write_ready),
      .o_list_write_port  (list_write_port),
      .o_list_write_index (list_write_index),
      .o_list_write_entry (list_write_entry),
      .o_list_done        (list_done),
      .o_list_done_port   (list_done_port),
      .o_list_done_count  (list_done_count),
      .o_fault            (placer_fault),
      .o_busy             (placer_busy)
  );

  always_comb begin
    for (int port = 0; port < P; port++) begin
      list_complete[port] = list_done && (32'(list_done_port) == port);
    end
  end

  // ===========================================================================
  // Grant output
  // ===========================================================================

  gdb_grant_output #(
      .PORTS       (NUM_PORTS),
      .LIST_ENTRIES(GRANTS_PER_LIST)
  ) u_grant_output (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_enable             (grant_enable),
      .i_list_sleep         (sleep_lists),
      .i_frame_status       (frame_status),
      .i_port_cfg           (port_cfg),
      .i_solve_start        (walk_start),
      .i_solve_port         (PORT_W'(walk_start_port)),
      .i_list_write         (list_write),
      .o_list_write_ready   (list_write_ready),
      .i_list_write_port    (list_write_port),
      .i_list_write_index   (list_write_index),
      .i_list_write_entry   (list_write_entry),
      .i_list_done          (list_done),
      .i_list_done_port     (list_done_port),
      .i_list_done_count    (list_done_count),
      .o_abandon            (abandon),
      .o_fallback_event     (fallback_event),
      .o_onu_read           (grant_onu_read),
      .o_onu_read_index     (grant_onu_index),
      .i_onu_entry          (grant_onu_entry),
      .i_onu_read_bad       (grant_onu_bad),
      .i_onu_live           (grant_onu_live),
      .o_grant_valid        (o_grant_valid),
      .i_grant_ready        (i_grant_ready),
      .o_grant_data         (o_grant_data),
      .o_grant_last         (o_grant_last),
      .o_grant_fallback     (o_grant_fallback),
      .i_supervisor_read    (list_read),
      .i_supervisor_previous(list_read_previous),
      .i_supervisor_index   (list_read_index),
      .o_supervisor_entry   (supervisor_entry),
      .o_current            (list_current),
      .o_previous           (list_previous),
      .o_busy               (grant_busy),
      .i_scrub_slot         (scrub_slot),
      .i_scrub_start        (scrub_start),
      .i_inject_valid       (inject_valid),
      .i_inject_instance    (inject_instance),
      .i_inject_word        (inject_word),
      .i_inject_lane        (inject_lane),
      .i_inject_first       (inject_first),
      .i_inject_second      (inject_second),
      .i_inject_two         (inject_two),
      .o_inject_done        (inject_done[OWNER_GRANT]),
      .o_ecc_corrected      (ecc_corrected[OWNER_GRANT]),
      .o_ecc_uncorrectable  (ecc_uncorrectable[OWNER_GRANT]),
      .o_ecc_first_valid    (ecc_first_valid[OWNER_GRANT]),
      .o_ecc_first_instance (ecc_first_instance[OWNER_GRANT]),
      .o_ecc_first_word     (ecc_first_word[OWNER_GRANT]),
      .o_ecc_first_lane     (ecc_first_lane[OWNER_GRANT]),
      .o_scrub_writes       (scrub_writes[OWNER_GRANT])
  );

  // ===========================================================================
  // Discovery and ranging
  // ===========================================================================

  gdb_discovery #(
      .PORTS(NUM_PORTS)
  ) u_discovery (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_frame_status  (frame_status),
      .i_port_cfg      (port_cfg),
      .i_eqd_limit     (eqd_limit),
      .i_command_valid (ranging_command_valid),
      .o_command_ready (command_ready),
      .i_command_onu   (ranging_command_onu),
      .i_fallback_event(fallback_event),
      .o_serial_open   (serial_open),
      .o_ranging_open  (ranging_open),
      .o_ranging_onu   (ranging_onu),
      .i_event_valid   (ranging_event_valid),
      .o_event_ready   (ranging_event_ready),
      .i_event         (routed_event),
      .o_live_valid    (live_write_valid),
      .i_live_ready    (ranging_write_ready),
      .o_live_onu      (live_write_onu),
      .o_live_eqd      (live_write_eqd),
      .o_live_ranged   (live_write_ranged),
      .o_result        (ranging_result),
      .o_ranging_done  (ranging_done),
      .o_ranging_failed(ranging_failed),
      .o_event_error   (ranging_error)
  );

  // ===========================================================================
  // Power coordinator
  // ===========================================================================

  // The report ingress has no enable input, and the solver sleeps its work
  // RAM on its own enable, so two outputs have no reader.
  gdb_power #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .GRANTS_PER_LIST(GRANTS_PER_LIST)
  ) u_power (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_frame_status        (frame_status),
      .i_port_cfg            (port_cfg),
      .i_written_valid       (written_valid),
      .i_written_onu         (written_onu),
      .i_written_occupancy   (written_occupancy),
      .i_list_complete       (list_complete),
      .i_abandon             (abandon),
      .o_wake_write_valid    (wake_write_valid),
      .i_wake_write_ready    (wake_write_ready),
      .o_wake_write_onu      (wake_write_onu),
      .o_wake_write_awake    (wake_write_awake),
      .o_live_hold           (live_hold),
      .o_onu_read_valid      (power_onu_read),
      .i_onu_read_ready      (power_onu_ready),
      .o_onu_read_port       (power_onu_port),
      .o_onu_read_onu        (power_onu_index),
      .i_onu_read_entry      (power_onu_entry),
      .i_onu_read_live       (power_onu_live),
      .i_solver_active       (solver_active),
      .i_credit_active       (credit_active),
      .i_ingress_active      (ingress_active),
      .i_ingress_ram_active  (ingress_ram_active),
      .i_monitor_active      (monitor_active),
      .i_placer_active       (placer_busy),
      .i_grant_active        (grant_busy),
      .i_supervisor_active   (supervisor_active),
      .i_commit_active       (commit_active),
      .i_shadow_access       (shadow_access),
      .i_scrub_interval      (scrub_interval),
      .i_scrub_interval_write(scrub_interval_write),
      .i_onu_read_bad        (power_onu_bad),
      .o_scrub_slot          (scrub_slot),
      .o_scrub_start         (scrub_start),
      .o_solver_enable       (solver_enable),
      .o_credit_enable       (credit_enable),
      .o_ingress_enable      (ingress_enable),
      .o_monitor_enable      (monitor_enable),
      .o_placer_enable       (placer_enable),
      .o_grant_enable        (grant_enable),
      .o_supervisor_enable   (supervisor_enable),
      .o_sleep_occupancy     (sleep_occupancy),
      .o_sleep_credit        (sleep_credit),
      .o_sleep_estimate      (sleep_estimate),
      .o_sleep_work          (sleep_work),
      .o_sleep_active_tables (sleep_active_tables),
      .o_sleep_shadow_tables (sleep_shadow_tables),
      .o_sleep_lists         (sleep_lists),
      .o_sleep_supervisor    (sleep_supervisor),
      .i_activity_clear      (activity_clear),
      .i_host_read_valid     (host_read_valid && (host_read_target == TARGET_ACTIVITY)),
      .i_host_read_index     (ACTIVITY_INDEX_W'(host_read_index)),
      .o_host_read_done      (activity_read_done),
      .o_host_read_data      (activity_read_data)
  );

  // ===========================================================================
  // Traffic monitor
  // ===========================================================================

  gdb_traffic_monitor #(
      .NUM_PORTS      (NUM_PORTS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .GRANTS_PER_LIST(GRANTS_PER_LIST)
  ) u_monitor (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (monitor_enable),
      .i_sleep             (sleep_estimate),
      .o_active            (monitor_active),
      .i_frame_status      (frame_status),
      .i_gather_busy       (gather_busy),
      .o_settled           (monitor_settled),
      .i_usage_valid       (usage_valid),
      .o_usage_ready       (usage_ready),
      .i_usage_event       (routed_event),
      .o_usage_error       (usage_error),
      .i_sla_copy_valid    (sla_copy_valid),
      .i_sla_copy_port     (sla_copy_port),
      .i_sla_copy_alloc    (sla_copy_alloc),
      .i_sla_copy_enable   (sla_copy_enable),
      .i_sla_copy_reporting(sla_copy_reporting),
      .i_lookup_valid      (estimate_valid),
      .i_lookup_port       (PORT_W'(estimate_port)),
      .i_lookup_alloc      (estimate_alloc),
      .o_lookup_estimate   (estimate),
      .i_lookup_used       (estimate_used),
      .o_activate_valid    (activate_valid),
      .i_activate_ready    (activate_ready),
      .o_activate_port     (activate_port),
      .o_activate_alloc    (activate_alloc),
      .i_host_read_valid   (host_read_valid && (host_read_target == TARGET_ESTIMATE)),
      .i_host_read_port    (host_read_port),
      .i_host_read_alloc   (host_read_index),
      .o_host_read_done    (estimate_read_done),
      .o_host_read_data    (estimate_read_data),
      .o_host_read_error   (estimate_read_error),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done[OWNER_MONITOR]),
      .o_ecc_corrected     (ecc_corrected[OWNER_MONITOR]),
      .o_ecc_uncorrectable (ecc_uncorrectable[OWNER_MONITOR]),
      .o_ecc_first_valid   (ecc_first_valid[OWNER_MONITOR]),
      .o_ecc_first_instance(ecc_first_instance[OWNER_MONITOR]),
      .o_ecc_first_word    (ecc_first_word[OWNER_MONITOR]),
      .o_ecc_first_lane    (ecc_first_lane[OWNER_MONITOR]),
      .o_scrub_writes      (scrub_writes[OWNER_MONITOR])
  );

  // ===========================================================================
  // Burst supervisor
  // ===========================================================================

  gdb_burst_supervisor #(
      .PORTS   (NUM_PORTS),
      .ONUS    (ONUS_PER_PORT),
      .ALLOCS  (ALLOCS_PER_PORT),
      .PROFILES(PROFILES_PER_PORT)
  ) u_supervisor (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (supervisor_enable),
      .i_sleep             (sleep_supervisor),
      .o_active            (supervisor_active),
      .o_init_done         (supervisor_init_done),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_profiles          (profiles),
      .i_serial_open       (serial_open),
      .i_ranging_open      (ranging_open),
      .i_current           (list_current),
      .i_previous          (list_previous),
      .o_list_read         (list_read),
      .o_list_read_previous(list_read_previous),
      .o_list_read_index   (list_read_index),
      .i_list_entry        (supervisor_entry),
      .i_burst_event_valid (i_burst_event_valid),
      .o_burst_event_ready (o_burst_event_ready),
      .i_burst_event_data  (i_burst_event_data),
      .o_usage_valid       (usage_valid),
      .i_usage_ready       (usage_ready),
      .o_ranging_valid     (ranging_event_valid),
      .i_ranging_ready     (ranging_event_ready),
      .o_routed_event      (routed_event),
      .i_host_read_valid   (host_read_valid && (host_read_target == TARGET_SUPERVISOR)),
      .i_host_read_port    (host_read_port),
      .i_host_read_onu     (ONU_W'(host_read_index)),
      .i_host_read_word    (host_read_word),
      .o_host_read_done    (supervisor_read_done),
      .o_host_read_data    (supervisor_read_data),
      .o_host_read_error   (supervisor_read_error),
      .i_usage_error       (usage_error),
      .i_ranging_error     (ranging_error),
      .o_lost              (burst_lost),
      .o_late              (burst_late),
      .o_rogue             (burst_rogue),
      .o_event_error       (burst_event_error),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done[OWNER_SUPERVISOR]),
      .o_ecc_corrected     (ecc_corrected[OWNER_SUPERVISOR]),
      .o_ecc_uncorrectable (ecc_uncorrectable[OWNER_SUPERVISOR]),
      .o_ecc_first_valid   (ecc_first_valid[OWNER_SUPERVISOR]),
      .o_ecc_first_instance(ecc_first_instance[OWNER_SUPERVISOR]),
      .o_ecc_first_word    (ecc_first_word[OWNER_SUPERVISOR]),
      .o_ecc_first_lane    (ecc_first_lane[OWNER_SUPERVISOR]),
      .o_scrub_writes      (scrub_writes[OWNER_SUPERVISOR])
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_init_aligned :
  assert property (@(posedge i_clk) i_rst_n |->
      (ingress_init_done == regs_init_done) && (credit_init_done == regs_init_done)
      && (supervisor_init_done == regs_init_done))
  else $error("gdb_top: initialization sweeps of different lengths");

  a_entitle_latency :
  assert property (@(posedge i_clk) i_rst_n && entitle_request && credit_init_done |->
      ##3 (entitle_valid || !i_rst_n))
  else $error("gdb_top: entitlement not answered after 3 cycles");

  a_record_port :
  assert property (@(posedge i_clk) i_rst_n && record_valid |->
      (record_port == solver_onu_read_port))
  else $error("gdb_top: grant record of another port than the solve");
`endif

endmodule
