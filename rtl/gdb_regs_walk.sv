// =============================================================================
// gdb_regs_walk.sv : commit consistency walk over one shadow bank
// =============================================================================

module gdb_regs_walk
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned FRAME_WORDS       = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned ALLOCS_PER_PORT   = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned ONUS_PER_PORT     = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned GRANTS_PER_LIST   = gdb_pkg::GRANTS_PER_LIST,
    parameter  int unsigned PROFILES_PER_PORT = gdb_pkg::PROFILES_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT  = gdb_pkg::WINDOWS_PER_PORT,
    localparam int unsigned ALLOC_W           = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned ONU_W             = $clog2(ONUS_PER_PORT),
    localparam int unsigned WINDOW_W          = $clog2(WINDOWS_PER_PORT),
    localparam int unsigned WORD_W            = gdb_pkg::WORD_W,
    localparam int unsigned SLA_W             = gdb_pkg::SLA_COLUMNS * 32,
    localparam int unsigned CE_W              = 16
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    // The walk reads only the settings that the commit checks.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_pkg::port_cfg_t                              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gdb_pkg::profile_entry_t [PROFILES_PER_PORT-1:0] i_profiles,
    output logic                                            o_busy,
    output logic                                            o_done,
    output logic                                            o_pass,
    output logic                    [                  4:0] o_error,
    output logic                    [                  8:0] o_entry,
    output logic                    [           WORD_W-1:0] o_serial_start,
    output logic                    [           WORD_W-1:0] o_ranging_start,
    output logic                    [            ALLOC_W:0] o_assured_count,
    output logic                    [                  2:0] o_period_max,

    // Phase table entries of the shadow bank
    output logic                        o_phase_write,
    output logic [gdb_pkg::PHASE_W-1:0] o_phase_index,
    output logic [                15:0] o_phase_free,
    output logic [                 7:0] o_phase_slots,

    // Shadow bank of the port being walked, data one cycle after a read
    output logic                o_sla_read,
    output logic [ ALLOC_W-1:0] o_sla_alloc,
    input  logic [   SLA_W-1:0] i_sla_data,
    input  logic                i_sla_bad,
    output logic                o_onu_read,
    output logic [   ONU_W-1:0] o_onu_index,
    input  logic [        31:0] i_onu_data,
    input  logic                i_onu_bad,
    output logic                o_window_read,
    output logic [WINDOW_W-1:0] o_window_index,
    input  logic [        63:0] i_window_data,
    input  logic                i_window_bad,
    output logic                o_ce_write,
    output logic [ ALLOC_W-1:0] o_ce_alloc,
    output logic [    CE_W-1:0] o_ce_data,

    // Live state of the port, data one cycle after the index
    output logic               [ONU_W-1:0] o_live_onu,
    // Only the delay and the ranged flag are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_pkg::onu_live_t             i_live_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned INDEX_W = 9;
  localparam int unsigned PHASE_W = gdb_pkg::PHASE_W;
  localparam int unsigned PROFILE_SEL_W = (PROFILES_PER_PORT > 1) ? $clog2(PROFILES_PER_PORT) : 1;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned STAGES = 5;

  typedef enum logic [3:0] {
    STEP_IDLE          = 4'd0,
    STEP_SETTINGS      = 4'd1,
    STEP_ONU           = 4'd2,
    STEP_SLA           = 4'd3,
    STEP_WINDOW        = 4'd4,
    STEP_SERIAL        = 4'd5,
    STEP_RANGING       = 4'd6,
    STEP_RANGING_AGAIN = 4'd7,
    STEP_PHASE         = 4'd8,
    STEP_FINISH        = 4'd9
  } step_e;

  step_e                                      step_r;
  step_e                                      step_nxt;

  // Issue counters and stage valids, shared by the steps
  logic                                       issuing_r;
  logic                   [      INDEX_W-1:0] issue_index_r;
  logic                   [      PHASE_W-1:0] issue_phase_r;
  logic                   [       STAGES-1:0] valid_r;
  logic                   [      INDEX_W-1:0] index_r           [           STAGES];
  logic                   [      PHASE_W-1:0] phase_r           [           STAGES];
  logic                                       issue;
  logic                                       issue_last;
  logic                   [      INDEX_W-1:0] issue_limit;
  logic                                       drained;
  logic                                       step_start;

  // Outcome
  logic                                       failed;
  logic                   [              4:0] fail_error;
  logic                   [              8:0] fail_entry;
  logic                   [              4:0] error_r;
  logic                   [              8:0] entry_r;
  logic                                       done_r;
  logic                                       pass_r;

  // Constants of the walk
  logic                   [             17:0] profile_overhead_r[PROFILES_PER_PORT];
  logic                   [             17:0] h_max_r;
  logic                   [             17:0] split_reserve_r;
  logic                   [             17:0] poll_size_r;
  logic                   [        SUM_W-1:0] poll_load_r;
  logic                                       discovery_on;
  logic                   [             17:0] discovery_words;
  logic                   [              1:0] discovery_count;

  // Sums
  logic                   [        SUM_W-1:0] assured_sum_r;
  logic                   [        SUM_W-1:0] onu_cost_sum_r;
  logic                   [        SUM_W-1:0] guarantee_r;
  logic                   [              9:0] assured_count_r;
  logic                   [ONUS_PER_PORT-1:0] has_assured_r;
  logic                   [              7:0] window_count;
  logic                   [              2:0] period_max;

  // Placement
  logic                   [             17:0] candidate;
  logic                   [             17:0] candidate_end;
  logic                   [             17:0] place_size;
  logic                   [             17:0] place_offset;
  logic                                       place_load;
  logic                                       place_step;
  logic                                       step_first_r;
  logic                   [             17:0] serial_start_r;
  logic                   [             17:0] serial_end_r;
  // A placed start has passed the frame check, so it fits a word position.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   [             17:0] ranging_start_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLA stage data. The stage keeps the whole entry and reads a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_pkg::sla_entry_t                        sla_s2_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       onu_ok_s2_r;
  logic                                       sla_bad_s2_r;
  logic                                       onu_read_r;

  // Window checks
  logic                                       window_onu_due;
  logic                                       window_failed;
  logic                   [              4:0] window_error;
  logic                                       window_entry_other;
  logic                   [              8:0] window_entry;
  logic                                       window_ce_write;
  logic                   [      ALLOC_W-1:0] window_ce_alloc;
  logic                   [         CE_W-1:0] window_ce_data;

  // Table entries as read; the walk checks some of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  // Capacity of the frame phases
  logic                                       capacity_valid;
  logic                   [      PHASE_W-1:0] capacity_phase;
  logic                                       guarantee_fail;
  logic                                       slots_fail;
  logic                   [             15:0] free_base;
  logic                   [              7:0] slots_base;

  gdb_pkg::onu_entry_t                        onu_data;
  gdb_pkg::window_entry_t                     window_data;
  gdb_pkg::sla_entry_t                        sla_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign onu_data    = gdb_pkg::onu_entry_t'(i_onu_data);
  assign window_data = gdb_pkg::window_entry_t'(i_window_data);
  assign sla_data    = gdb_pkg::sla_entry_t'(i_sla_data);

  assign discovery_on    = (i_cfg.discovery_period != '0);
  assign discovery_words = discovery_on ? (18'(i_cfg.serial_size) + 18'(i_cfg.ranging_size)) : '0;
  assign discovery_count = discovery_on ? 2'd2 : 2'd0;

  // Largest poll grant, charged with a whole burst
  logic [17:0] poll_size;
  assign poll_size = ((18'(i_cfg.report_words) > 18'(i_cfg.probe_words)) ?
                      18'(i_cfg.report_words) : 18'(i_cfg.probe_words)) +
                     h_max_r + 18'(i_cfg.mgmt_words);

  function automatic logic [PROFILE_SEL_W-1:0] profile_select(logic [1:0] profile);
    return PROFILE_SEL_W'(profile);
  endfunction

  // ===========================================================================
  // Step sequence
  // ===========================================================================

  always_comb begin
    case (step_r)
      STEP_ONU: issue_limit = INDEX_W'(ONUS_PER_PORT - 1);
      STEP_SLA: issue_limit = INDEX_W'(ALLOCS_PER_PORT - 1);
      default:  issue_limit = INDEX_W'(WINDOWS_PER_PORT - 1);
    endcase
  end

  assign issue = issuing_r;
  assign issue_last = (issue_index_r == issue_limit) &&
                      ((step_r != STEP_PHASE) ||
                       (issue_phase_r == PHASE_W'((1 << period_max) - 1)));
  assign drained = !issuing_r && (valid_r == '0);

  always_comb begin
    step_nxt = step_r;
    if (failed) begin
      step_nxt = STEP_FINISH;
    end else begin
      case (step_r)
        STEP_IDLE: begin
          if (i_start) begin
            step_nxt = STEP_SETTINGS;
          end
        end
        STEP_SETTINGS: step_nxt = i_cfg.enable ? STEP_ONU : STEP_FINISH;
        STEP_ONU: begin
          if (drained) step_nxt = STEP_SLA;
        end
        STEP_SLA: begin
          if (drained) step_nxt = STEP_WINDOW;
        end
        STEP_WINDOW: begin
          if (drained) step_nxt = discovery_on ? STEP_SERIAL : STEP_PHASE;
        end
        STEP_SERIAL: begin
          if (drained) step_nxt = STEP_RANGING;
        end
        STEP_RANGING: begin
          if (drained) begin
            if ((candidate < serial_end_r) && (serial_start_r < candidate_end)) begin
              step_nxt = STEP_RANGING_AGAIN;
            end else begin
              step_nxt = STEP_PHASE;
            end
          end
        end
        STEP_RANGING_AGAIN: begin
          if (drained) step_nxt = STEP_PHASE;
        end
        STEP_PHASE: begin
          if (drained) step_nxt = STEP_FINISH;
        end
        default: step_nxt = STEP_IDLE;
      endcase
    end
  end

  // A step with a walk starts issuing in the cycle after it is entered.
  assign step_start = (step_nxt != step_r) &&
                      ((step_nxt == STEP_ONU) || (step_nxt == STEP_SLA) ||
                       (step_nxt == STEP_WINDOW) || (step_nxt == STEP_SERIAL) ||
                       (step_nxt == STEP_RANGING) || (step_nxt == STEP_RANGING_AGAIN) ||
                       (step_nxt == STEP_PHASE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r        <= STEP_IDLE;
      issuing_r     <= 1'b0;
      issue_index_r <= '0;
      issue_phase_r <= '0;
      valid_r       <= '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        index_r[stage] <= '0;
        phase_r[stage] <= '0;
      end
    end else begin
      step_r <= step_nxt;
      if (failed) begin
        issuing_r <= 1'b0;
      end else if (step_start) begin
        issuing_r     <= 1'b1;
        issue_index_r <= '0;
        issue_phase_r <= '0;
      end else if (issue) begin
        if (issue_last) begin
          issuing_r <= 1'b0;
        end
        if (issue_index_r == issue_limit) begin
          issue_index_r <= '0;
          issue_phase_r <= issue_phase_r + 1'b1;
        end else begin
          issue_index_r <= issue_index_r + 1'b1;
        end
      end
      valid_r    <= failed ? '0 : {valid_r[STAGES-2:0], issue};
      index_r[0] <= issue_index_r;
      phase_r[0] <= issue_phase_r;
      for (int stage = 1; stage < STAGES; stage++) begin
        index_r[stage] <= index_r[stage-1];
        phase_r[stage] <= phase_r[stage-1];
      end
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  always_comb begin
    o_onu_read     = 1'b0;
    o_onu_index    = '0;
    o_sla_read     = 1'b0;
    o_sla_alloc    = '0;
    o_window_read  = 1'b0;
    o_window_index = '0;
    o_live_onu     = ONU_W'(issue_index_r);
    case (step_r)
      STEP_ONU: begin
        o_onu_read  = issue;
        o_onu_index = ONU_W'(issue_index_r);
      end
      STEP_SLA: begin
        o_sla_read  = issue;
        o_sla_alloc = ALLOC_W'(issue_index_r);
        // The ONU of the entry read in the last cycle
        o_onu_read  = valid_r[0] && sla_data.enable && (32'(sla_data.onu) < ONUS_PER_PORT);
        o_onu_index = ONU_W'(sla_data.onu);
      end
      STEP_WINDOW: begin
        o_window_read = issue;
        o_window_index = WINDOW_W'(issue_index_r);
        o_sla_read = valid_r[0] && window_data.enable && (32'(window_data.alloc) < ALLOCS_PER_PORT);
        o_sla_alloc = ALLOC_W'(window_data.alloc);
        o_onu_read = valid_r[1] && window_onu_due && (32'(sla_data.onu) < ONUS_PER_PORT);
        o_onu_index = ONU_W'(sla_data.onu);
      end
      STEP_SERIAL, STEP_RANGING, STEP_RANGING_AGAIN, STEP_PHASE: begin
        o_window_read  = issue;
        o_window_index = WINDOW_W'(issue_index_r);
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Settings and constants
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int profile = 0; profile < PROFILES_PER_PORT; profile++) begin
        profile_overhead_r[profile] <= '0;
      end
      h_max_r         <= '0;
      split_reserve_r <= '0;
      poll_size_r     <= '0;
      poll_load_r     <= '0;
    end else if (step_r == STEP_SETTINGS) begin
      logic [17:0] largest;
      largest = '0;
      for (int profile = 0; profile < PROFILES_PER_PORT; profile++) begin
        profile_overhead_r[profile] <= 18'(gdb_pkg::profile_overhead(i_profiles[profile]));
        if (18'(gdb_pkg::profile_overhead(i_profiles[profile])) > largest) begin
          largest = 18'(gdb_pkg::profile_overhead(i_profiles[profile]));
        end
      end
      h_max_r <= largest;
    end else if (step_r == STEP_ONU) begin
      // min_grant is at least 1 here, so the reserve never wraps
      split_reserve_r <= h_max_r + 18'(i_cfg.mgmt_words) + 18'(i_cfg.min_grant) - 18'd1;
      poll_size_r     <= poll_size;
    end else if (step_r == STEP_SLA) begin
      poll_load_r <= SUM_W'(i_cfg.poll_slots) * SUM_W'(poll_size_r);
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  always_comb begin
    failed     = 1'b0;
    fail_error = ERROR_NONE;
    fail_entry = '0;
    case (step_r)

      // Settings
      STEP_SETTINGS: begin
        if (i_cfg.enable) begin
          if ((i_cfg.cutoff < WORD_W'(CUTOFF_MIN)) ||
              (18'(i_cfg.deadline) < (18'(i_cfg.cutoff) + 18'(SOLVE_BUDGET)))) begin
            failed     = 1'b1;
            fail_error = ERROR_CUTOFF;
          end else if (32'(i_cfg.deadline) > FRAME_WORDS - GRANTS_PER_LIST) begin
            failed     = 1'b1;
            fail_error = ERROR_DEADLINE;
          end else if (i_cfg.assured_poll_log2 > i_cfg.poll_log2) begin
            failed     = 1'b1;
            fail_error = ERROR_POLL;
          end else if (i_cfg.min_grant == '0) begin
            failed     = 1'b1;
            fail_error = ERROR_MIN_GRANT;
          end else if (discovery_on &&
                       ((i_cfg.serial_size == '0) || (i_cfg.ranging_size == '0))) begin
            failed     = 1'b1;
            fail_error = ERROR_DISCOVERY_SIZE;
          end
        end
      end

      // ONU table, one stage after the read
      STEP_ONU: begin
        fail_entry = 9'(index_r[0]);
        if (valid_r[0]) begin
          if (i_live_data.ranged && (i_live_data.eqd > i_cfg.eqd_max)) begin
            failed     = 1'b1;
            fail_error = ERROR_LIVE_DELAY;
          end else if (i_onu_bad) begin
            failed     = 1'b1;
            fail_error = ERROR_ONU_UNREADABLE;
          end else if (onu_data.enable &&
                       ((32'(onu_data.profile) >= PROFILES_PER_PORT) ||
                        (profile_overhead_r[profile_select(
                  onu_data.profile
              )] == '0))) begin
            failed     = 1'b1;
            fail_error = ERROR_ONU_PROFILE;
          end else if (onu_data.enable &&
                       ((onu_data.wake_log2 > 4'(WAKE_LOG2_MAX)) ||
                        (9'(onu_data.wake_phase) >= (9'd1 << onu_data.wake_log2)))) begin
            failed     = 1'b1;
            fail_error = ERROR_ONU_WAKE;
          end
        end
      end

      // SLA table, two stages after the read
      STEP_SLA: begin
        fail_entry = 9'(index_r[1]);
        if (valid_r[1] && sla_bad_s2_r) begin
          failed     = 1'b1;
          fail_error = ERROR_SLA_UNREADABLE;
        end else if (valid_r[1] && sla_s2_r.enable && onu_ok_s2_r && onu_read_r && i_onu_bad) begin
          // The ONU entry went bad after the ONU step read it
          failed     = 1'b1;
          fail_error = ERROR_ONU_UNREADABLE;
          fail_entry = 9'(sla_s2_r.onu);
        end else if (valid_r[1] && sla_s2_r.enable) begin
          if (!onu_ok_s2_r || !onu_data.enable) begin
            failed     = 1'b1;
            fail_error = ERROR_ALLOC_ONU;
          end else if ((sla_s2_r.tier == 2'd3) ||
                       ((sla_s2_r.tier != 2'd0) && (sla_s2_r.weight == '0))) begin
            failed     = 1'b1;
            fail_error = ERROR_ALLOC_TIER;
          end
        end
      end

      // Window table, four stages after the read
      STEP_WINDOW: begin
        fail_entry = window_entry_other ? window_entry : 9'(index_r[3]);
        failed     = window_failed;
        fail_error = window_error;
      end

      // Discovery placement, at the end of each pass, and every window read
      STEP_SERIAL, STEP_RANGING, STEP_RANGING_AGAIN: begin
        fail_entry = (step_r == STEP_SERIAL) ? 9'd0 : 9'd1;
        if (drained && (32'(candidate_end) > FRAME_WORDS)) begin
          failed     = 1'b1;
          fail_error = ERROR_DISCOVERY_PLACE;
        end else if (valid_r[0] && i_window_bad) begin
          failed     = 1'b1;
          fail_error = ERROR_WINDOW_UNREADABLE;
          fail_entry = 9'(index_r[0]);
        end
      end

      // Capacity of each frame phase, five stages after the last read
      STEP_PHASE: begin
        fail_entry = 9'(capacity_phase);
        if (capacity_valid && guarantee_fail) begin
          failed     = 1'b1;
          fail_error = ERROR_GUARANTEE;
        end else if (capacity_valid && slots_fail) begin
          failed     = 1'b1;
          fail_error = ERROR_SLOTS;
        end else if (valid_r[0] && i_window_bad) begin
          failed     = 1'b1;
          fail_error = ERROR_WINDOW_UNREADABLE;
          fail_entry = 9'(index_r[0]);
        end
      end

      default: ;
    endcase
  end

  // ===========================================================================
  // SLA sums
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sla_s2_r        <= '0;
      onu_ok_s2_r     <= 1'b0;
      sla_bad_s2_r    <= 1'b0;
      onu_read_r      <= 1'b0;
      assured_sum_r   <= '0;
      onu_cost_sum_r  <= '0;
      assured_count_r <= '0;
      has_assured_r   <= '0;
      guarantee_r     <= '0;
    end else begin
      if (step_r == STEP_SETTINGS) begin
        assured_sum_r   <= '0;
        onu_cost_sum_r  <= '0;
        assured_count_r <= '0;
        has_assured_r   <= '0;
      end
      onu_read_r <= o_onu_read;
      if ((step_r == STEP_SLA) && valid_r[0]) begin
        sla_s2_r     <= sla_data;
        onu_ok_s2_r  <= 32'(sla_data.onu) < ONUS_PER_PORT;
        sla_bad_s2_r <= i_sla_bad;
      end
      if ((step_r == STEP_SLA) && valid_r[1] && sla_s2_r.enable && !failed) begin
        assured_sum_r <= assured_sum_r + SUM_W'(sla_s2_r.assured_rate);
        if (sla_s2_r.assured_rate != '0) begin
          assured_count_r <= assured_count_r + 1'b1;
          if (!has_assured_r[ONU_W'(sla_s2_r.onu)]) begin
            has_assured_r[ONU_W'(sla_s2_r.onu)] <= 1'b1;
            onu_cost_sum_r <= onu_cost_sum_r + SUM_W'(profile_overhead_r[profile_select(
                onu_data.profile
            )]) + SUM_W'(i_cfg.mgmt_words);
          end
        end
      end
      if (step_r == STEP_WINDOW) begin
        guarantee_r <= assured_sum_r + onu_cost_sum_r + poll_load_r;
      end
    end
  end

  // ===========================================================================
  // Window checks and circuit-emulation size
  // ===========================================================================

  gdb_regs_walk_window #(
      .FRAME_WORDS    (FRAME_WORDS),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT),
      .ONUS_PER_PORT  (ONUS_PER_PORT)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (step_r == STEP_SETTINGS),
      .i_check       (step_r == STEP_WINDOW),
      .i_valid       (valid_r[3]),
      .i_window      (window_data),
      .i_window_bad  (i_window_bad),
      .i_sla         (sla_data),
      .i_sla_bad     (i_sla_bad),
      .i_onu_overhead(profile_overhead_r[profile_select(onu_data.profile)]),
      .i_onu_bad     (i_onu_bad),
      .o_onu_due     (window_onu_due),
      .o_failed      (window_failed),
      .o_error       (window_error),
      .o_entry_other (window_entry_other),
      .o_entry       (window_entry),
      .o_window_count(window_count),
      .o_period_max  (period_max),
      .o_ce_write    (window_ce_write),
      .o_ce_alloc    (window_ce_alloc),
      .o_ce_data     (window_ce_data)
  );

  // Every size word is cleared in the cycle after its entry is read, and a
  // fixed window writes its size over it later in the walk.
  always_comb begin
    o_ce_write = window_ce_write;
    o_ce_alloc = window_ce_alloc;
    o_ce_data  = window_ce_data;
    if ((step_r == STEP_SLA) && valid_r[0]) begin
      o_ce_write = 1'b1;
      o_ce_alloc = ALLOC_W'(index_r[0]);
      o_ce_data  = '0;
    end
  end

  // ===========================================================================
  // Discovery placement
  // ===========================================================================

  // A pass loads its candidate in the first cycle of its step, from
  // registers only, so the step decision stays off the candidate sum. The
  // first window of the pass reaches the compare two cycles later.
  assign place_load = step_first_r && place_step;

  always_comb begin
    place_offset = 18'(i_cfg.ranging_offset);
    place_size   = 18'(i_cfg.ranging_size);
    if (step_r == STEP_SERIAL) begin
      place_offset = 18'(i_cfg.serial_offset);
      place_size   = 18'(i_cfg.serial_size);
    end else if (step_r == STEP_RANGING_AGAIN) begin
      place_offset = serial_end_r;
    end
  end

  gdb_regs_place u_place (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (place_load),
      .i_offset       (place_offset),
      .i_size         (place_size),
      .i_valid        (place_step && valid_r[0]),
      .i_window       (window_data),
      .o_candidate    (candidate),
      .o_candidate_end(candidate_end)
  );

  assign place_step = (step_r == STEP_SERIAL) || (step_r == STEP_RANGING) ||
                      (step_r == STEP_RANGING_AGAIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_first_r    <= 1'b0;
      serial_start_r  <= '0;
      serial_end_r    <= '0;
      ranging_start_r <= '0;
    end else begin
      step_first_r <= step_start;
      if ((step_r == STEP_SERIAL) && drained) begin
        serial_start_r <= candidate;
        serial_end_r   <= candidate_end;
      end
      if (((step_r == STEP_RANGING) || (step_r == STEP_RANGING_AGAIN)) && drained) begin
        ranging_start_r <= candidate;
      end
      if (step_r == STEP_SETTINGS) begin
        serial_start_r  <= '0;
        serial_end_r    <= '0;
        ranging_start_r <= '0;
      end
    end
  end

  // ===========================================================================
  // Frame phases
  // ===========================================================================

  gdb_regs_capacity #(
      .FRAME_WORDS    (FRAME_WORDS),
      .GRANTS_PER_LIST(GRANTS_PER_LIST)
  ) u_capacity (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          ((step_r == STEP_PHASE) && valid_r[0]),
      .i_phase          (phase_r[0]),
      .i_first          (index_r[0] == '0),
      .i_last           (32'(index_r[0]) == WINDOWS_PER_PORT - 1),
      .i_window         (window_data),
      .i_window_count   (window_count),
      .i_assured_count  (assured_count_r),
      .i_poll_slots     (i_cfg.poll_slots),
      .i_guarantee      (guarantee_r),
      .i_split_reserve  (split_reserve_r),
      .i_discovery_words(discovery_words),
      .i_discovery_count(discovery_count),
      .o_valid          (capacity_valid),
      .o_phase          (capacity_phase),
      .o_guarantee_fail (guarantee_fail),
      .o_slots_fail     (slots_fail),
      .o_free_base      (free_base),
      .o_slots_base     (slots_base)
  );

  // A phase is written in the cycle it passes checks 20 and 21
  assign o_phase_write = (step_r == STEP_PHASE) && capacity_valid && !guarantee_fail && !slots_fail;
  assign o_phase_index = capacity_phase;
  assign o_phase_free = free_base;
  assign o_phase_slots = slots_base;

  // ===========================================================================
  // Outcome
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= '0;
      entry_r <= '0;
      done_r  <= 1'b0;
      pass_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (step_r == STEP_SETTINGS) begin
        error_r <= '0;
        entry_r <= '0;
      end
      if (failed) begin
        error_r <= fail_error;
        entry_r <= fail_entry;
      end
      if (step_r == STEP_FINISH) begin
        done_r <= 1'b1;
        pass_r <= (error_r == '0);
      end
    end
  end

  assign o_busy          = (step_r != STEP_IDLE);
  assign o_done          = done_r;
  assign o_pass          = pass_r;
  assign o_error         = error_r;
  assign o_entry         = entry_r;
  assign o_serial_start  = WORD_W'(serial_start_r);
  assign o_ranging_start = WORD_W'(ranging_start_r);
  assign o_assured_count = (ALLOC_W + 1)'(assured_count_r);
  assign o_period_max    = period_max;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (step_r == STEP_IDLE))
  else $error("gdb_regs_walk: start while a walk runs");

  a_one_read_per_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ce_write |-> (step_r == STEP_WINDOW) || (step_r == STEP_SLA))
  else $error("gdb_regs_walk: size written outside the window step");

  a_windows_deep_enough :
  assert property (@(posedge i_clk) WINDOWS_PER_PORT >= STAGES)
  else $error("gdb_regs_walk: window table shorter than the phase pipeline");
`endif

endmodule
