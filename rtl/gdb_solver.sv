// =============================================================================
// gdb_solver.sv : allocation solver, solve queue and phase sequencing
// =============================================================================

module gdb_solver
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter  int unsigned PORTS        = NUM_PORTS,
    parameter  int unsigned ONUS         = ONUS_PER_PORT,
    parameter  int unsigned LIST_SIZE    = GRANTS_PER_LIST,
    parameter  int unsigned PROFILES     = PROFILES_PER_PORT,
    localparam int unsigned PORT_INDEX_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Power coordinator
    input  logic                                            i_enable,
    output logic                                            o_active,
    // Frame timers
    input  frame_status_t  [       PORTS-1:0]               i_frame_status,
    // Register unit
    /* verilator lint_off UNUSEDSIGNAL */
    // The solver reads the grant sizes, poll slots and discovery sizes
    input  port_cfg_t      [       PORTS-1:0]               i_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  profile_entry_t [       PORTS-1:0][PROFILES-1:0] i_profiles,
    input  logic           [       PORTS-1:0][   ALLOC_W:0] i_assured_allocs,
    output logic                                            o_phase_read_valid,
    output logic           [PORT_INDEX_W-1:0]               o_phase_read_port,
    output logic           [     PHASE_W-1:0]               o_phase_read_frame,
    input  logic           [      WORD_W-1:0]               i_phase_read_free,
    input  logic           [             7:0]               i_phase_read_slots,
    input  logic                                            i_phase_read_bad,
    output logic                                            o_onu_read_valid,
    output logic           [PORT_INDEX_W-1:0]               o_onu_read_port,
    output logic           [       ONU_W-1:0]               o_onu_read_index,
    input  onu_entry_t                                      i_onu_entry,
    input  logic                                            i_onu_read_bad,
    input  onu_live_t                                       i_onu_live,
    // Discovery unit
    input  logic           [       PORTS-1:0][         1:0] i_discovery_open,
    // Report ingress
    output logic                                            o_walk_start,
    output logic           [PORT_INDEX_W-1:0]               o_walk_start_port,
    input  logic                                            i_walk_valid,
    input  walk_entry_t                                     i_walk_entry,
    input  logic                                            i_walk_empty,
    input  logic           [       PORTS-1:0]               i_cut_applied,
    output logic                                            o_decision_valid,
    output walk_decision_t                                  o_decision,
    output logic                                            o_writeback_valid,
    input  logic                                            i_writeback_ready,
    output writeback_t                                      o_writeback,
    output logic           [PORT_INDEX_W-1:0]               o_writeback_port,
    output logic                                            o_rotation_valid,
    input  logic                                            i_rotation_ready,
    output logic           [PORT_INDEX_W-1:0]               o_rotation_port,
    output logic                                            o_rotation_left_out,
    output logic           [       ONU_W-1:0]               o_rotation_onu,
    output logic           [     ALLOC_W-1:0]               o_rotation_alloc,
    // Credit engine
    output logic                                            o_entitle_valid,
    output logic           [PORT_INDEX_W-1:0]               o_entitle_port,
    output logic           [     ALLOC_W-1:0]               o_entitle_alloc,
    input  entitlement_t                                    i_entitlement,
    input  logic                                            i_entitle_bad,
    output logic                                            o_debit_valid,
    input  logic                                            i_debit_ready,
    output debit_t                                          o_debit,
    output logic           [PORT_INDEX_W-1:0]               o_debit_port,
    // Traffic monitor
    output logic                                            o_estimate_valid,
    output logic           [PORT_INDEX_W-1:0]               o_estimate_port,
    output logic           [     ALLOC_W-1:0]               o_estimate_alloc,
    input  logic           [       OCC_W-1:0]               i_estimate,
    output logic                                            o_estimate_used,
    input  logic           [       PORTS-1:0]               i_settled,
    // Placer and grant output
    output logic                                            o_record_valid,
    input  logic                                            i_record_ready,
    output grant_record_t                                   o_record,
    output logic           [PORT_INDEX_W-1:0]               o_record_port,
    input  logic                                            i_list_done,
    input  logic           [PORT_INDEX_W-1:0]               i_list_done_port,
    input  logic           [       PORTS-1:0]               i_abandon,
    // Per-port status
    output logic           [       PORTS-1:0]               o_busy,
    output logic           [       PORTS-1:0]               o_solve_busy,
    output logic           [       PORTS-1:0]               o_gather_busy,
    output logic           [       PORTS-1:0]               o_done,
    // Scrub slot, injection and error report
    input  logic                                            i_scrub_slot,
    input  logic                                            i_scrub_start,
    input  logic                                            i_inject_valid,
    input  logic           [             6:0]               i_inject_instance,
    input  logic           [            11:0]               i_inject_word,
    input  logic           [             1:0]               i_inject_lane,
    input  logic           [             6:0]               i_inject_first,
    input  logic           [             6:0]               i_inject_second,
    input  logic                                            i_inject_two,
    output logic                                            o_inject_done,
    output logic           [             4:0]               o_ecc_corrected,
    output logic           [             4:0]               o_ecc_uncorrectable,
    output logic                                            o_ecc_first_valid,
    output logic           [             6:0]               o_ecc_first_instance,
    output logic           [            11:0]               o_ecc_first_word,
    output logic           [             1:0]               o_ecc_first_lane,
    output logic           [             4:0]               o_scrub_writes
);

  typedef enum logic [3:0] {
    SOLVE_IDLE,
    SOLVE_GATHER,
    SOLVE_POOL,
    SOLVE_LEVEL,
    SOLVE_COUNT,
    SOLVE_GRANT,
    SOLVE_LIST,
    SOLVE_BACK,
    SOLVE_FLUSH
  } solve_state_e;

  localparam int unsigned QUEUE_COUNT_W = $clog2(PORTS + 1);
  localparam int unsigned WORK_LANE_W = 48;
  localparam int unsigned WORK_LANES = gdb_ram_code_pkg::lane_count(WORK_W, WORK_LANE_W);
  localparam int unsigned WORK_CODE_W = gdb_ram_code_pkg::code_width(1'b1, WORK_W, WORK_LANE_W);
  localparam int unsigned WORK_INSTANCE = 83;
  localparam int unsigned INIT_W = $clog2(LIST_SIZE + 1);

  // ===========================================================================
  // Work RAM initialization sweep
  // ===========================================================================

  logic [INIT_W-1:0] init_count_r;
  logic              init_active;
  logic              init_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (i_enable && init_active) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  assign init_active = (init_count_r != INIT_W'(LIST_SIZE));
  assign init_write  = init_active && i_enable;

  // ===========================================================================
  // Cutoffs and per-port status
  // ===========================================================================

  solve_state_e                    state_r;
  logic         [PORT_INDEX_W-1:0] port_r;
  logic         [       PORTS-1:0] pending_r;
  logic         [       PORTS-1:0] solve_busy_r;
  logic         [       PORTS-1:0] gather_busy_r;
  logic         [       PORTS-1:0] done_r;

  logic         [       PORTS-1:0] cutoff;
  logic         [       PORTS-1:0] abandon_request;
  logic         [       PORTS-1:0] abandon;
  logic         [       PORTS-1:0] list_done_port;
  logic         [       PORTS-1:0] abandon_queued;
  logic                            abandon_current;
  logic                            start;
  logic                            release_port;
  logic                            list_done;
  logic                            drop_r;
  logic                            list_done_r;

  for (genvar port = 0; port < PORTS; port++) begin : g_port_events
    assign list_done_port[port] = i_list_done && (i_list_done_port == PORT_INDEX_W'(port));
    assign cutoff[port] = i_frame_status[port].cutoff && !pending_r[port];
    // A port that leaves sync abandons its solve like a missed deadline. A
    // list that completes in the abandon cycle counts as complete.
    assign abandon_request[port] = solve_busy_r[port]
        && (i_abandon[port] || !i_frame_status[port].in_sync);
    assign abandon[port] = abandon_request[port] && !list_done_port[port];
  end

  assign abandon_current = abandon[port_r] && (state_r != SOLVE_IDLE);

  // Only the port being solved completes a list, so a waiting port needs no
  // list completion term, which keeps the placer's pulse off the start path.
  always_comb begin
    abandon_queued = abandon_request;
    if (state_r != SOLVE_IDLE) begin
      abandon_queued[port_r] = 1'b0;
    end
  end

  // ===========================================================================
  // Free capacity
  // ===========================================================================

  logic        [PORTS-1:0]                   capacity_ready;
  logic        [PORTS-1:0][       SFC_W-1:0] capacity_frame;
  logic signed [PORTS-1:0][      POOL_W-1:0] capacity_free;
  logic        [PORTS-1:0][WORK_COUNT_W-1:0] capacity_extra_limit;

  gdb_solver_capacity #(
      .PORTS    (PORTS),
      .LIST_SIZE(LIST_SIZE),
      .PROFILES (PROFILES)
  ) u_capacity (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cutoff          (cutoff),
      .i_abandon         (abandon_queued),
      .i_frame_status    (i_frame_status),
      .i_port_cfg        (i_port_cfg),
      .i_profiles        (i_profiles),
      .i_assured_allocs  (i_assured_allocs),
      .i_discovery_open  (i_discovery_open),
      .o_phase_read_valid(o_phase_read_valid),
      .o_phase_read_port (o_phase_read_port),
      .o_phase_read_frame(o_phase_read_frame),
      .i_phase_free      (i_phase_read_free),
      .i_phase_slots     (i_phase_read_slots),
      .i_phase_bad       (i_phase_read_bad),
      .o_ready           (capacity_ready),
      .o_frame           (capacity_frame),
      .o_free            (capacity_free),
      .o_extra_limit     (capacity_extra_limit)
  );

  // ===========================================================================
  // Solve queue
  // ===========================================================================

  // Ports enter in cutoff order and, within one cycle, in port order. A port
  // abandoned while it waits is taken out and the entries behind it close up.
  logic [ PORT_INDEX_W-1:0] queue_r         [PORTS];
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [ PORT_INDEX_W-1:0] queue_nxt       [PORTS];
  logic [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic                     head_valid;
  logic [ PORT_INDEX_W-1:0] head_port;

  assign head_valid = (queue_count_r != '0);
  assign head_port = queue_r[0];
  // The solve waits for the monitor's estimates of the port to settle, and
  // for the ingress to apply the words before the cutoff, whose wakes the
  // placer's window walk reads
  assign start = (state_r == SOLVE_IDLE) && head_valid && capacity_ready[head_port]
      && i_settled[head_port] && i_cut_applied[head_port] && !abandon_queued[head_port];

  always_comb begin
    for (int slot = 0; slot < PORTS; slot++) begin
      queue_nxt[slot] = '0;
    end
    queue_count_nxt = '0;
    for (int slot = 0; slot < PORTS; slot++) begin
      if ((QUEUE_COUNT_W'(slot) < queue_count_r) && !((slot == 0) && start)
          && !abandon_queued[queue_r[slot]]) begin
        queue_nxt[queue_count_nxt[PORT_INDEX_W-1:0]] = queue_r[slot];
        queue_count_nxt = queue_count_nxt + 1'b1;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (cutoff[port]) begin
        queue_nxt[queue_count_nxt[PORT_INDEX_W-1:0]] = PORT_INDEX_W'(port);
        queue_count_nxt = queue_count_nxt + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
      for (int slot = 0; slot < PORTS; slot++) begin
        queue_r[slot] <= '0;
      end
    end else begin
      queue_count_r <= queue_count_nxt;
      for (int slot = 0; slot < PORTS; slot++) begin
        queue_r[slot] <= queue_nxt[slot];
      end
    end
  end

  // ===========================================================================
  // Solve state
  // ===========================================================================

  logic        [       SFC_W-1:0]             frame_r;
  logic signed [      POOL_W-1:0]             free_r;
  logic        [WORK_COUNT_W-1:0]             extra_limit_r;
  logic        [    PROFILES-1:0][WORD_W-1:0] overheads_r;
  logic signed [      POOL_W-1:0]             pool_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Settings of the port being solved, of which a part is read
  port_cfg_t                                  port_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign port_cfg = i_port_cfg[port_r];

  always_ff @(posedge i_clk) begin
    if (start) begin
      frame_r       <= capacity_frame[head_port];
      free_r        <= capacity_free[head_port];
      extra_limit_r <= capacity_extra_limit[head_port];
      for (int profile = 0; profile < PROFILES; profile++) begin
        overheads_r[profile] <= profile_overhead(i_profiles[head_port][profile]);
      end
    end
  end

  // Submodule handshakes
  logic                           gather_done;
  logic        [       SUM_W-1:0] gather_guaranteed;
  logic        [    CHARGE_W-1:0] gather_onu_charge;
  logic        [       SUM_W-1:0] gather_catchup;
  logic        [       SUM_W-1:0] gather_na_demand;
  logic        [      WSUM_W-1:0] gather_na_weight;
  logic        [       SUM_W-1:0] gather_be_demand;
  logic        [      WSUM_W-1:0] gather_be_weight;
  logic        [WORK_COUNT_W-1:0] gather_work_count;
  rotation_t                      gather_rotation;
  logic                           gather_busy;
  logic                           level_done;
  logic                           level_busy;
  logic                           count_done;
  logic                           grant_done;
  logic                           grant_busy;
  logic                           back_done;
  logic                           back_busy;
  logic                           abort;
  logic        [WORK_COUNT_W-1:0] work_count_r;
  rotation_t                      rotation_r;
  logic                           all_whole;
  logic signed [      POOL_W-1:0] whole_leftover;

  assign list_done = list_done_port[port_r];
  assign abort        = abandon_current && (state_r != SOLVE_GATHER) && (state_r != SOLVE_BACK)
      && (state_r != SOLVE_FLUSH);
  assign release_port = ((state_r == SOLVE_GATHER) && gather_done && (drop_r || abandon_current))
      || ((state_r == SOLVE_BACK) && back_done)
      || ((state_r == SOLVE_FLUSH) && !grant_busy);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= SOLVE_IDLE;
      port_r      <= '0;
      drop_r      <= 1'b0;
      list_done_r <= 1'b0;
    end else begin
      case (state_r)
        SOLVE_IDLE: begin
          if (start) begin
            state_r     <= SOLVE_GATHER;
            port_r      <= head_port;
            drop_r      <= 1'b0;
            list_done_r <= 1'b0;
          end
        end
        SOLVE_GATHER: begin
          if (abandon_current) begin
            drop_r <= 1'b1;
          end
          if (gather_done) begin
            state_r <= (drop_r || abandon_current) ? SOLVE_IDLE : SOLVE_POOL;
          end
        end
        SOLVE_POOL: begin
          state_r <= abort ? SOLVE_FLUSH : SOLVE_LEVEL;
        end
        SOLVE_LEVEL: begin
          if (abort) begin
            state_r <= SOLVE_FLUSH;
          end else if (level_done) begin
            state_r <= all_whole ? SOLVE_GRANT : SOLVE_COUNT;
          end
        end
        SOLVE_COUNT: begin
          if (abort) begin
            state_r <= SOLVE_FLUSH;
          end else if (count_done) begin
            state_r <= SOLVE_GRANT;
          end
        end
        SOLVE_GRANT: begin
          if (abort) begin
            state_r <= SOLVE_FLUSH;
          end else if (grant_done) begin
            state_r <= SOLVE_LIST;
          end
        end
        SOLVE_LIST: begin
          if (abort) begin
            state_r <= SOLVE_FLUSH;
          end else if (list_done || list_done_r) begin
            state_r <= SOLVE_BACK;
          end
        end
        SOLVE_BACK: begin
          if (back_done) begin
            state_r <= SOLVE_IDLE;
          end
        end
        default: begin
          if (!grant_busy) begin
            state_r <= SOLVE_IDLE;
          end
        end
      endcase
      if ((state_r == SOLVE_GRANT) && list_done) begin
        list_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (gather_done) begin
      pool_r       <= free_r - POOL_W'(gather_guaranteed) - POOL_W'(gather_onu_charge);
      work_count_r <= gather_work_count;
      rotation_r   <= gather_rotation;
    end
  end

  // Per-port status bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= '0;
      solve_busy_r  <= '0;
      gather_busy_r <= '0;
      done_r        <= '0;
    end else begin
      done_r <= '0;
      for (int port = 0; port < PORTS; port++) begin
        if (cutoff[port]) begin
          pending_r[port]     <= 1'b1;
          solve_busy_r[port]  <= 1'b1;
          gather_busy_r[port] <= 1'b1;
        end
        if (abandon_queued[port]) begin
          pending_r[port]     <= 1'b0;
          gather_busy_r[port] <= 1'b0;
        end
        if (abandon[port]) begin
          solve_busy_r[port] <= 1'b0;
        end
      end
      if ((state_r == SOLVE_GATHER) && gather_done) begin
        gather_busy_r[port_r] <= 1'b0;
      end
      if (((state_r == SOLVE_GRANT) || (state_r == SOLVE_LIST)) && list_done) begin
        solve_busy_r[port_r] <= 1'b0;
      end
      if (release_port) begin
        pending_r[port_r] <= 1'b0;
      end
      if ((state_r == SOLVE_BACK) && back_done) begin
        done_r[port_r] <= 1'b1;
      end
    end
  end

  assign o_busy        = pending_r | cutoff;
  assign o_solve_busy  = solve_busy_r | cutoff;
  assign o_gather_busy = gather_busy_r | cutoff;
  assign o_done        = done_r;
  assign o_active      = (|pending_r) || (|cutoff) || i_scrub_slot;

  // ===========================================================================
  // Gather
  // ===========================================================================

  logic                          gather_start;
  logic                          gather_work_write;
  logic        [WORK_ADDR_W-1:0] gather_work_addr;
  work_entry_t                   gather_work_data;
  logic                          hist_valid;
  logic                          hist_best_effort;
  logic        [     WORD_W-1:0] hist_extra;
  logic        [   WEIGHT_W-1:0] hist_weight;

  assign gather_start      = start;
  assign o_walk_start      = start;
  assign o_walk_start_port = head_port;
  assign o_entitle_port    = port_r;
  assign o_estimate_port   = port_r;
  assign o_onu_read_port   = port_r;

  gdb_solver_gather #(
      .LIST_SIZE(LIST_SIZE),
      .PROFILES (PROFILES)
  ) u_gather (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (gather_start),
      .i_frame           (frame_r),
      .i_min_grant       (port_cfg.min_grant),
      .i_report_words    (port_cfg.report_words),
      .i_mgmt_words      (port_cfg.mgmt_words),
      .i_probe_words     (port_cfg.probe_words),
      .i_poll_slots      (port_cfg.poll_slots),
      .i_overheads       (overheads_r),
      .i_extra_limit     (extra_limit_r),
      .i_walk_valid      (i_walk_valid),
      .i_walk_entry      (i_walk_entry),
      .i_walk_empty      (i_walk_empty),
      .o_decision_valid  (o_decision_valid),
      .o_decision        (o_decision),
      .o_entitle_valid   (o_entitle_valid),
      .o_entitle_alloc   (o_entitle_alloc),
      .i_entitlement     (i_entitlement),
      .i_entitle_bad     (i_entitle_bad),
      .o_estimate_valid  (o_estimate_valid),
      .o_estimate_alloc  (o_estimate_alloc),
      .i_estimate        (i_estimate),
      .o_estimate_used   (o_estimate_used),
      .o_onu_read_valid  (o_onu_read_valid),
      .o_onu_read_index  (o_onu_read_index),
      .i_onu_entry       (i_onu_entry),
      .i_onu_bad         (i_onu_read_bad),
      .i_onu_live        (i_onu_live),
      .o_work_write      (gather_work_write),
      .o_work_addr       (gather_work_addr),
      .o_work_data       (gather_work_data),
      .o_hist_valid      (hist_valid),
      .o_hist_best_effort(hist_best_effort),
      .o_hist_extra      (hist_extra),
      .o_hist_weight     (hist_weight),
      .o_busy            (gather_busy),
      .o_done            (gather_done),
      .o_guaranteed      (gather_guaranteed),
      .o_onu_charge      (gather_onu_charge),
      .o_catchup         (gather_catchup),
      .o_na_demand       (gather_na_demand),
      .o_na_weight       (gather_na_weight),
      .o_be_demand       (gather_be_demand),
      .o_be_weight       (gather_be_weight),
      .o_work_count      (gather_work_count),
      .o_rotation        (gather_rotation)
  );

  // ===========================================================================
  // Level
  // ===========================================================================

  logic                      catchup_whole;
  logic        [ WORD_W-1:0] catchup_budget;
  share_mode_e               na_mode;
  share_mode_e               be_mode;
  logic        [LEVEL_W-1:0] level;

  gdb_solver_level u_level (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (start),
      .i_hist_valid      (hist_valid),
      .i_hist_best_effort(hist_best_effort),
      .i_hist_extra      (hist_extra),
      .i_hist_weight     (hist_weight),
      .i_start           (state_r == SOLVE_POOL),
      .i_abort           (abort),
      .i_pool            (pool_r),
      .i_catchup         (gather_catchup),
      .i_na_demand       (gather_na_demand),
      .i_na_weight       (gather_na_weight),
      .i_be_demand       (gather_be_demand),
      .i_be_weight       (gather_be_weight),
      .o_busy            (level_busy),
      .o_done            (level_done),
      .o_catchup_whole   (catchup_whole),
      .o_catchup_budget  (catchup_budget),
      .o_na_mode         (na_mode),
      .o_be_mode         (be_mode),
      .o_level           (level),
      .o_all_whole       (all_whole),
      .o_leftover        (whole_leftover)
  );

  // ===========================================================================
  // Count and Grant
  // ===========================================================================

  logic                          grant_start;
  logic                          grant_work_read;
  logic        [WORK_ADDR_W-1:0] grant_work_read_addr;
  logic                          grant_work_write;
  logic        [WORK_ADDR_W-1:0] grant_work_write_addr;
  work_entry_t                   grant_work_write_data;
  work_entry_t                   work_read_data;
  logic        [ WORK_LANES-1:0] work_read_corrected;
  logic        [ WORK_LANES-1:0] work_read_bad;
  logic                          grant_work_used;

  // The Count pass is skipped when every stage is served whole
  assign grant_start = !abort && (((state_r == SOLVE_COUNT) && count_done)
      || ((state_r == SOLVE_LEVEL) && level_done && all_whole));

  gdb_solver_grant #(
      .ONUS    (ONUS),
      .PROFILES(PROFILES)
  ) u_grant (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_count_start    ((state_r == SOLVE_LEVEL) && level_done && !abort && !all_whole),
      .i_grant_start    (grant_start),
      .i_abort          (abort),
      .i_work_count     (work_count_r),
      .i_min_grant      (port_cfg.min_grant),
      .i_mgmt_words     (port_cfg.mgmt_words),
      .i_overheads      (overheads_r),
      .i_pool           (pool_r),
      .i_leftover       (whole_leftover),
      .i_catchup_whole  (catchup_whole),
      .i_catchup_budget (catchup_budget),
      .i_na_mode        (na_mode),
      .i_be_mode        (be_mode),
      .i_level          (level),
      .o_work_read      (grant_work_read),
      .o_work_read_addr (grant_work_read_addr),
      .i_work_data      (work_read_data),
      .i_work_bad       (|work_read_bad),
      .o_work_used      (grant_work_used),
      .o_work_write     (grant_work_write),
      .o_work_write_addr(grant_work_write_addr),
      .o_work_write_data(grant_work_write_data),
      .o_record_valid   (o_record_valid),
      .i_record_ready   (i_record_ready),
      .o_record         (o_record),
      .o_busy           (grant_busy),
      .o_count_done     (count_done),
      .o_grant_done     (grant_done)
  );

  assign o_record_port = port_r;

  // ===========================================================================
  // Write-back
  // ===========================================================================

  logic                        back_work_read;
  logic      [WORK_ADDR_W-1:0] back_work_read_addr;
  rotation_t                   rotation;
  logic                        back_work_used;

  gdb_solver_writeback u_writeback (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          ((state_r == SOLVE_LIST) && !abort && (list_done || list_done_r)),
      .i_work_count     (work_count_r),
      .i_tag            (frame_r[TAG_W-1:0]),
      .i_rotation       (rotation_r),
      .o_work_read      (back_work_read),
      .o_work_read_addr (back_work_read_addr),
      .i_work_data      (work_read_data),
      .i_work_bad       (|work_read_bad),
      .o_work_used      (back_work_used),
      .o_writeback_valid(o_writeback_valid),
      .i_writeback_ready(i_writeback_ready),
      .o_writeback      (o_writeback),
      .o_debit_valid    (o_debit_valid),
      .i_debit_ready    (i_debit_ready),
      .o_debit          (o_debit),
      .o_rotation_valid (o_rotation_valid),
      .i_rotation_ready (i_rotation_ready),
      .o_rotation       (rotation),
      .o_busy           (back_busy),
      .o_done           (back_done)
  );

  assign o_writeback_port    = port_r;
  assign o_debit_port        = port_r;
  assign o_rotation_port     = port_r;
  assign o_rotation_left_out = rotation.left_out;
  assign o_rotation_onu      = rotation.onu;
  assign o_rotation_alloc    = rotation.alloc;

  // ===========================================================================
  // Work RAM
  // ===========================================================================

  // Gather writes, Count and Grant read and rewrite, Write-back reads. The
  // phases never overlap, so the ports are simple muxes.
  logic                          work_write;
  logic        [WORK_ADDR_W-1:0] work_write_addr;
  work_entry_t                   work_write_data;
  logic                          work_read;
  logic        [WORK_ADDR_W-1:0] work_read_addr;

  always_comb begin
    work_write      = gather_work_write || grant_work_write || init_write;
    work_write_addr = gather_work_addr;
    work_write_data = gather_work_data;
    if (init_active) begin
      work_write_addr = WORK_ADDR_W'(init_count_r);
      work_write_data = '0;
    end else if (grant_work_write) begin
      work_write_addr = grant_work_write_addr;
      work_write_data = grant_work_write_data;
    end
  end

  assign work_read      = grant_work_read || back_work_read;
  assign work_read_addr = back_work_read ? back_work_read_addr : grant_work_read_addr;

  logic                          scrub_read;
  logic        [WORK_ADDR_W-1:0] scrub_read_addr;
  logic                          scrub_counted;
  logic        [WORK_ADDR_W-1:0] scrub_counted_addr;
  logic                          scrub_write;
  logic        [WORK_ADDR_W-1:0] scrub_write_addr;
  work_entry_t                   scrub_write_data;
  logic        [ WORK_LANES-1:0] scrub_write_raw;
  logic        [WORK_CODE_W-1:0] scrub_write_code;
  logic                          scrub_write_made;
  logic        [WORK_CODE_W-1:0] work_read_code;

  // Scrub and injection take the cycles that no pass uses
  gdb_ram_scrub #(
      .DEPTH   (LIST_SIZE),
      .WIDTH   (WORK_W),
      .LANE_W  (WORK_LANE_W),
      .LATENCY (2),
      .INSTANCE(WORK_INSTANCE)
  ) u_scrub (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot_start        (i_scrub_start),
      .i_sleep             (1'b0),
      .i_inject_valid      (i_inject_valid),
      .i_inject_instance   (i_inject_instance),
      .i_inject_word       (i_inject_word),
      .i_inject_lane       (i_inject_lane),
      .i_inject_first      (i_inject_first),
      .i_inject_second     (i_inject_second),
      .i_inject_two        (i_inject_two),
      .i_read              (work_read),
      .i_read_addr         (work_read_addr),
      .i_write             (work_write),
      .i_write_addr        (work_write_addr),
      .i_read_data         (work_read_data),
      .i_read_corrected    (work_read_corrected),
      .i_read_uncorrectable(work_read_bad),
      .i_read_code         (work_read_code),
      .o_read              (scrub_read),
      .o_read_addr         (scrub_read_addr),
      .o_write             (scrub_write),
      .o_write_addr        (scrub_write_addr),
      .o_write_data        (scrub_write_data),
      .o_write_raw         (scrub_write_raw),
      .o_write_code        (scrub_write_code),
      .o_counted           (scrub_counted),
      .o_counted_addr      (scrub_counted_addr),
      .o_scrub_write       (scrub_write_made),
      .o_inject_done       (o_inject_done)
  );

  // The decoder takes a register stage, so a read's data are used two
  // cycles after it
  gdb_ram_1r1w #(
      .DEPTH       (LIST_SIZE),
      .WIDTH       (WORK_W),
      .SECDED      (1'b1),
      .LANE_W      (WORK_LANE_W),
      .DECODE_STAGE(1'b1)
  ) u_work_ram (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep             (!i_enable),
      .i_read              (work_read || scrub_read),
      .i_read_addr         (work_read ? work_read_addr : scrub_read_addr),
      .o_read_data         (work_read_data),
      .o_read_corrected    (work_read_corrected),
      .o_read_uncorrectable(work_read_bad),
      .o_read_code         (work_read_code),
      .i_write             (work_write || scrub_write),
      .i_write_addr        (work_write ? work_write_addr : scrub_write_addr),
      .i_write_data        (work_write ? work_write_data : scrub_write_data),
      .i_write_raw         (work_write ? '0 : scrub_write_raw),
      .i_write_code        (scrub_write_code)
  );

  // ===========================================================================
  // Error report
  // ===========================================================================

  logic [WORK_ADDR_W-1:0] read_addr_r       [2];
  logic                   work_counted;
  logic [WORK_ADDR_W-1:0] work_counted_addr;

  always_ff @(posedge i_clk) begin
    read_addr_r[0] <= work_read_addr;
    read_addr_r[1] <= read_addr_r[0];
  end

  // A pass counts the entries whose data it takes, so an aborted pass
  // counts none of the reads it drops
  assign work_counted = grant_work_used || back_work_used || scrub_counted;
  assign work_counted_addr = scrub_counted ? scrub_counted_addr : read_addr_r[1];

  gdb_ecc_report #(
      .RAMS         (1),
      .LANES        (WORK_LANES),
      .ADDR_W       (WORK_ADDR_W),
      .INSTANCE_BASE(WORK_INSTANCE)
  ) u_report (
      .i_counted           (work_counted),
      .i_addr              (work_counted_addr),
      .i_corrected         (work_read_corrected),
      .i_uncorrectable     (work_read_bad),
      .i_scrub_write       (scrub_write_made),
      .o_ecc_corrected     (o_ecc_corrected),
      .o_ecc_uncorrectable (o_ecc_uncorrectable),
      .o_ecc_first_valid   (o_ecc_first_valid),
      .o_ecc_first_instance(o_ecc_first_instance),
      .o_ecc_first_word    (o_ecc_first_word),
      .o_ecc_first_lane    (o_ecc_first_lane),
      .o_scrub_writes      (o_scrub_writes)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enabled_while_solving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != SOLVE_IDLE) |-> i_enable)
  else $error("gdb_solver: solve runs while the unit is disabled");

  a_work_ports_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(gather_work_write && grant_work_write) && !(grant_work_read && back_work_read))
  else $error("gdb_solver: two phases on one work RAM port");

  a_no_pass_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   init_active |-> !(gather_work_write || grant_work_write || work_read))
  else $error("gdb_solver: work RAM pass during the initialization sweep");

  a_list_done_after_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r != SOLVE_IDLE) && list_done |-> (state_r == SOLVE_GRANT)
                   || (state_r == SOLVE_LIST) || (state_r == SOLVE_BACK) || (state_r == SOLVE_FLUSH))
  else $error("gdb_solver: list complete before the records were sent");

  a_list_done_of_solve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_list_done |-> (state_r != SOLVE_IDLE) && (i_list_done_port == port_r))
  else $error("gdb_solver: list complete for a port that is not being solved");

  a_walk_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_start |-> !gather_busy)
  else $error("gdb_solver: walk started during a walk");

  a_phases_idle_between_solves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == SOLVE_IDLE) |-> !level_busy && !back_busy)
  else $error("gdb_solver: phase busy without a solve");

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= QUEUE_COUNT_W'(PORTS))
  else $error("gdb_solver: queue holds more than one entry per port");
`endif

endmodule
