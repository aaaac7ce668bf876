// =============================================================================
// gdb_solver_gather.sv : Gather phase pipeline over the walk
// =============================================================================

module gdb_solver_gather
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter int unsigned LIST_SIZE = GRANTS_PER_LIST,
    parameter int unsigned PROFILES  = PROFILES_PER_PORT
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_start,
    input  logic           [       SFC_W-1:0]             i_frame,
    input  logic           [      WORD_W-1:0]             i_min_grant,
    input  logic           [   SETTING_W-1:0]             i_report_words,
    input  logic           [   SETTING_W-1:0]             i_mgmt_words,
    input  logic           [      WORD_W-1:0]             i_probe_words,
    input  logic           [   SETTING_W-1:0]             i_poll_slots,
    input  logic           [    PROFILES-1:0][WORD_W-1:0] i_overheads,
    input  logic           [WORK_COUNT_W-1:0]             i_extra_limit,
    // Walk
    input  logic                                          i_walk_valid,
    input  walk_entry_t                                   i_walk_entry,
    input  logic                                          i_walk_empty,
    output logic                                          o_decision_valid,
    output walk_decision_t                                o_decision,
    // Lookups
    output logic                                          o_entitle_valid,
    output logic           [     ALLOC_W-1:0]             o_entitle_alloc,
    input  entitlement_t                                  i_entitlement,
    input  logic                                          i_entitle_bad,
    output logic                                          o_estimate_valid,
    output logic           [     ALLOC_W-1:0]             o_estimate_alloc,
    /* verilator lint_off UNUSEDSIGNAL */
    // The fraction bits of the estimate are dropped
    input  logic           [       OCC_W-1:0]             i_estimate,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          o_estimate_used,
    output logic                                          o_onu_read_valid,
    output logic           [       ONU_W-1:0]             o_onu_read_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // Eligibility reads a part of the ONU entry and live state
    input  onu_entry_t                                    i_onu_entry,
    input  logic                                          i_onu_bad,
    input  onu_live_t                                     i_onu_live,
    /* verilator lint_on UNUSEDSIGNAL */
    // Work RAM and histograms
    output logic                                          o_work_write,
    output logic           [ WORK_ADDR_W-1:0]             o_work_addr,
    output work_entry_t                                   o_work_data,
    output logic                                          o_hist_valid,
    output logic                                          o_hist_best_effort,
    output logic           [      WORD_W-1:0]             o_hist_extra,
    output logic           [    WEIGHT_W-1:0]             o_hist_weight,
    // Results
    output logic                                          o_busy,
    output logic                                          o_done,
    output logic           [       SUM_W-1:0]             o_guaranteed,
    output logic           [    CHARGE_W-1:0]             o_onu_charge,
    output logic           [       SUM_W-1:0]             o_catchup,
    output logic           [       SUM_W-1:0]             o_na_demand,
    output logic           [      WSUM_W-1:0]             o_na_weight,
    output logic           [       SUM_W-1:0]             o_be_demand,
    output logic           [      WSUM_W-1:0]             o_be_weight,
    output logic           [WORK_COUNT_W-1:0]             o_work_count,
    output rotation_t                                     o_rotation
);

  localparam logic [WORK_COUNT_W-1:0] WORK_FULL = WORK_COUNT_W'(LIST_SIZE);

  // ===========================================================================
  // Stage 1: requests
  // ===========================================================================

  logic        busy_r;
  logic        s1_valid_r;
  walk_entry_t s1_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_walk_valid && busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_walk_valid && busy_r) begin
      s1_entry_r <= i_walk_entry;
    end
  end

  assign o_entitle_valid  = s1_valid_r;
  assign o_entitle_alloc  = s1_entry_r.alloc;
  assign o_estimate_valid = s1_valid_r;
  assign o_estimate_alloc = s1_entry_r.alloc;
  assign o_onu_read_valid = s1_valid_r && s1_entry_r.onu_first;
  assign o_onu_read_index = s1_entry_r.onu;

  // ===========================================================================
  // Stage 2: ONU eligibility and estimate
  // ===========================================================================

  logic                                    s2_valid_r;
  walk_entry_t                             s2_entry_r;
  logic                                    onu_eligible_r;
  logic        [            PROFILE_W-1:0] onu_profile_r;
  logic                                    onu_mgmt_r;
  logic                                    wake_match;
  logic                                    eligible_now;
  logic                                    s2_eligible;
  logic        [            PROFILE_W-1:0] s2_profile;
  logic                                    s2_mgmt;
  logic        [OCC_W-ESTIMATE_FRAC_W-1:0] estimate_words;
  logic        [               WORD_W-1:0] estimate_clamped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_entry_r <= s1_entry_r;
    end
  end

  assign wake_match = ((i_frame & ((SFC_W'(1) << i_onu_entry.wake_log2) - 1'b1))
                       == SFC_W'(i_onu_entry.wake_phase));
  // An ONU entry that reads as uncorrectable makes the ONU ineligible
  assign eligible_now = !i_onu_bad && i_onu_entry.enable && i_onu_live.ranged
      && (i_onu_live.power != POWER_OFF)
      && ((i_onu_live.power == POWER_ACTIVE) || i_onu_live.awake || wake_match);

  assign s2_eligible = s2_entry_r.onu_first ? eligible_now : onu_eligible_r;
  assign s2_profile = s2_entry_r.onu_first ? i_onu_entry.profile : onu_profile_r;
  assign s2_mgmt = s2_entry_r.onu_first ? i_onu_live.mgmt_req : onu_mgmt_r;

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_entry_r.onu_first) begin
      onu_eligible_r <= eligible_now;
      onu_profile_r  <= i_onu_entry.profile;
      onu_mgmt_r     <= i_onu_live.mgmt_req;
    end
  end

  // The monitor keeps the estimate in sixteenths of a word
  assign estimate_words = i_estimate[OCC_W-1:ESTIMATE_FRAC_W];
  assign estimate_clamped = (|estimate_words[OCC_W-ESTIMATE_FRAC_W-1:WORD_W]) ? DEMAND_MAX
                                                              : estimate_words[WORD_W-1:0];

  // ===========================================================================
  // Stage 3: ONU charge
  // ===========================================================================

  logic                        s3_valid_r;
  walk_entry_t                 s3_entry_r;
  logic                        s3_eligible_r;
  logic        [PROFILE_W-1:0] s3_profile_r;
  logic                        s3_mgmt_r;
  logic        [   WORD_W-1:0] s3_estimate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_entry_r    <= s2_entry_r;
      s3_eligible_r <= s2_eligible;
      s3_profile_r  <= s2_profile;
      s3_mgmt_r     <= s2_mgmt;
      s3_estimate_r <= estimate_clamped;
    end
  end

  logic                        s4_valid_r;
  walk_entry_t                 s4_entry_r;
  logic                        s4_eligible_r;
  logic        [PROFILE_W-1:0] s4_profile_r;
  logic                        s4_mgmt_r;
  logic        [   WORD_W-1:0] s4_estimate_r;
  logic        [   WORD_W-1:0] s4_charge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_entry_r    <= s3_entry_r;
      s4_eligible_r <= s3_eligible_r;
      s4_profile_r  <= s3_profile_r;
      s4_mgmt_r     <= s3_mgmt_r;
      s4_estimate_r <= s3_estimate_r;
      s4_charge_r   <= i_overheads[s3_profile_r] + (s3_mgmt_r ? WORD_W'(i_mgmt_words) : '0);
    end
  end

  // ===========================================================================
  // Stage 4: entitlement, demand and decision
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // The fixed and circuit-emulation fields belong to the placer
  sla_entry_t              sla;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    mismatch;
  logic       [WORD_W-1:0] walk_demand;
  logic       [WORD_W-1:0] demand;
  logic                    demand_zero;
  logic       [WORD_W-1:0] demand_min;

  assign sla = i_entitlement.sla;
  // A bad SLA entry is taken as a disabled one
  assign mismatch = i_entitle_bad || !sla.enable || (sla.onu != s4_entry_r.onu);
  assign walk_demand = (|s4_entry_r.demand[OCC_W-1:WORD_W]) ? DEMAND_MAX
                                                            : s4_entry_r.demand[WORD_W-1:0];
  assign demand = sla.reporting ? walk_demand : s4_estimate_r;
  assign demand_zero = (demand == '0);
  assign demand_min = (!demand_zero && (demand < i_min_grant)) ? i_min_grant : demand;

  // The monitor counts the errors of a lookup only when its estimate is
  // taken as the demand, for an entry that matches and does not report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_decision_valid <= 1'b0;
      o_estimate_used  <= 1'b0;
    end else begin
      o_decision_valid <= s4_valid_r;
      o_estimate_used  <= s4_valid_r && !mismatch && !sla.reporting;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      o_decision.alloc  <= s4_entry_r.alloc;
      o_decision.unlink <= mismatch || (demand_zero && !s4_entry_r.poll);
      o_decision.clear  <= mismatch;
    end
  end

  logic                        s5_valid_r;
  walk_entry_t                 s5_entry_r;
  logic                        s5_active_r;
  logic        [PROFILE_W-1:0] s5_profile_r;
  logic                        s5_mgmt_r;
  logic        [   WORD_W-1:0] s5_charge_r;
  logic        [   WORD_W-1:0] s5_demand_r;
  logic        [  DEPTH_W-1:0] s5_assured_tokens_r;
  logic        [  DEPTH_W-1:0] s5_peak_tokens_r;
  logic        [   RATE_W-1:0] s5_rate_r;
  logic        [          1:0] s5_tier_r;
  logic        [ WEIGHT_W-1:0] s5_weight_r;
  logic                        s5_reporting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_entry_r          <= s4_entry_r;
      s5_active_r         <= s4_eligible_r && !mismatch;
      s5_profile_r        <= s4_profile_r;
      s5_mgmt_r           <= s4_mgmt_r;
      s5_charge_r         <= s4_charge_r;
      s5_demand_r         <= demand_min;
      s5_assured_tokens_r <= (sla.assured_rate != '0) ? i_entitlement.assured_tokens : '0;
      s5_peak_tokens_r    <= i_entitlement.peak_tokens;
      s5_rate_r           <= sla.assured_rate;
      s5_tier_r           <= sla.tier;
      s5_weight_r         <= (sla.weight == '0) ? WEIGHT_W'(1) : sla.weight;
      s5_reporting_r      <= sla.reporting;
    end
  end

  // ===========================================================================
  // Stage 5: token limits
  // ===========================================================================

  logic [WORD_W-1:0] demand_at;
  logic [WORD_W-1:0] demand_pt;
  logic [WORD_W-1:0] assured;

  assign demand_at = (DEPTH_W'(s5_demand_r) < s5_assured_tokens_r) ? s5_demand_r
                                                                    : WORD_W'(s5_assured_tokens_r);
  assign demand_pt = (DEPTH_W'(s5_demand_r) < s5_peak_tokens_r) ? s5_demand_r
                                                                 : WORD_W'(s5_peak_tokens_r);
  assign assured = (demand_at < s5_rate_r) ? demand_at : s5_rate_r;

  logic                        s6_valid_r;
  walk_entry_t                 s6_entry_r;
  logic                        s6_active_r;
  logic        [PROFILE_W-1:0] s6_profile_r;
  logic                        s6_mgmt_r;
  logic        [   WORD_W-1:0] s6_charge_r;
  logic                        s6_demand_zero_r;
  logic        [   WORD_W-1:0] s6_demand_at_r;
  logic        [   WORD_W-1:0] s6_demand_pt_r;
  logic        [   WORD_W-1:0] s6_assured_r;
  logic                        s6_rated_r;
  logic        [          1:0] s6_tier_r;
  logic        [ WEIGHT_W-1:0] s6_weight_r;
  logic                        s6_reporting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r <= 1'b0;
    end else begin
      s6_valid_r <= s5_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s5_valid_r) begin
      s6_entry_r       <= s5_entry_r;
      s6_active_r      <= s5_active_r;
      s6_profile_r     <= s5_profile_r;
      s6_mgmt_r        <= s5_mgmt_r;
      s6_charge_r      <= s5_charge_r;
      s6_demand_zero_r <= (s5_demand_r == '0);
      s6_demand_at_r   <= demand_at;
      s6_demand_pt_r   <= demand_pt;
      s6_assured_r     <= assured;
      s6_rated_r       <= (s5_rate_r != '0);
      s6_tier_r        <= s5_tier_r;
      s6_weight_r      <= s5_weight_r;
      s6_reporting_r   <= s5_reporting_r;
    end
  end

  // ===========================================================================
  // Stage 6: catch-up, extra demand and poll candidate
  // ===========================================================================

  logic              shared_tier;
  logic [WORD_W-1:0] catchup;
  logic [WORD_W-1:0] extra;
  logic [WORD_W-1:0] poll_size;
  logic              poll_candidate;

  assign shared_tier = (s6_tier_r == TIER_NON_ASSURED) || (s6_tier_r == TIER_BEST_EFFORT);
  assign catchup = s6_demand_at_r - s6_assured_r;
  assign extra = (shared_tier && (s6_demand_pt_r > s6_demand_at_r))
      ? (s6_demand_pt_r - s6_demand_at_r) : '0;
  assign poll_size = s6_reporting_r ? WORD_W'(i_report_words) : i_probe_words;
  assign poll_candidate = s6_active_r && s6_entry_r.poll && s6_demand_zero_r && (poll_size != '0);

  logic                        s7_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // Demand and first-of-ONU are spent by this stage
  walk_entry_t                 s7_entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [PROFILE_W-1:0] s7_profile_r;
  logic                        s7_mgmt_r;
  logic        [   WORD_W-1:0] s7_charge_r;
  logic                        s7_poll_candidate_r;
  logic        [   WORD_W-1:0] s7_poll_size_r;
  logic                        s7_has_value_r;
  logic        [   WORD_W-1:0] s7_assured_r;
  logic        [   WORD_W-1:0] s7_catchup_r;
  logic        [   WORD_W-1:0] s7_extra_r;
  logic                        s7_rated_r;
  logic        [          1:0] s7_tier_r;
  logic        [ WEIGHT_W-1:0] s7_weight_r;
  logic                        s7_reporting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s7_valid_r <= 1'b0;
    end else begin
      s7_valid_r <= s6_valid_r;
    end
  end

  // An ineligible or mismatched entry carries no values
  always_ff @(posedge i_clk) begin
    if (s6_valid_r) begin
      s7_entry_r          <= s6_entry_r;
      s7_profile_r        <= s6_profile_r;
      s7_mgmt_r           <= s6_mgmt_r;
      s7_charge_r         <= s6_charge_r;
      s7_poll_candidate_r <= poll_candidate;
      s7_poll_size_r      <= poll_size;
      s7_has_value_r      <= s6_active_r && ((s6_demand_at_r != '0) || (extra != '0));
      s7_assured_r        <= s6_active_r ? s6_assured_r : '0;
      s7_catchup_r        <= s6_active_r ? catchup : '0;
      s7_extra_r          <= s6_active_r ? extra : '0;
      s7_rated_r          <= s6_rated_r;
      s7_tier_r           <= s6_tier_r;
      s7_weight_r         <= s6_weight_r;
      s7_reporting_r      <= s6_reporting_r;
    end
  end

  // ===========================================================================
  // Stage 7: slots, work entry and sums
  // ===========================================================================

  logic        [WORK_COUNT_W-1:0] work_count_r;
  logic        [WORK_COUNT_W-1:0] extra_count_r;
  logic        [   SETTING_W-1:0] poll_count_r;
  logic                           onu_work_r;
  logic                           left_seen_r;
  rotation_t                      rotation_r;
  logic        [       SUM_W-1:0] guaranteed_r;
  logic        [    CHARGE_W-1:0] onu_charge_r;
  logic        [       SUM_W-1:0] catchup_sum_r;
  logic        [       SUM_W-1:0] na_demand_r;
  logic        [      WSUM_W-1:0] na_weight_r;
  logic        [       SUM_W-1:0] be_demand_r;
  logic        [      WSUM_W-1:0] be_weight_r;
  logic                           done_r;

  logic                           poll_served;
  logic                           needs_entry;
  logic                           extra_only;
  logic                           admit;
  logic                           left_out;
  logic                           onu_work;
  logic        [      WORD_W-1:0] base;
  work_entry_t                    work_entry;

  assign poll_served = s7_poll_candidate_r && (poll_count_r < i_poll_slots);
  assign needs_entry = poll_served || s7_has_value_r;
  assign extra_only = needs_entry && !poll_served && !s7_rated_r;
  assign admit = needs_entry && (work_count_r != WORK_FULL)
      && (!extra_only || (extra_count_r < i_extra_limit));
  assign left_out = needs_entry && !admit;
  assign onu_work = onu_work_r || admit;
  assign base = poll_served ? s7_poll_size_r : s7_assured_r;

  always_comb begin
    work_entry            = '0;
    work_entry.alloc      = s7_entry_r.alloc;
    work_entry.onu        = s7_entry_r.onu;
    work_entry.profile    = s7_profile_r;
    work_entry.mgmt       = s7_mgmt_r;
    work_entry.reporting  = s7_reporting_r;
    work_entry.poll_mark  = s7_entry_r.poll;
    work_entry.poll_grant = poll_served;
    work_entry.tier       = s7_tier_r;
    work_entry.weight     = s7_weight_r;
    work_entry.base       = base;
    work_entry.catchup    = s7_catchup_r;
    work_entry.extra      = s7_extra_r;
  end

  assign o_work_write       = s7_valid_r && admit;
  assign o_work_addr        = WORK_ADDR_W'(work_count_r);
  assign o_work_data        = work_entry;
  assign o_hist_valid       = s7_valid_r && admit && (s7_extra_r != '0);
  assign o_hist_best_effort = (s7_tier_r == TIER_BEST_EFFORT);
  assign o_hist_extra       = s7_extra_r;
  assign o_hist_weight      = s7_weight_r;

  // Counters and ONU state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      done_r        <= 1'b0;
      work_count_r  <= '0;
      extra_count_r <= '0;
      poll_count_r  <= '0;
      onu_work_r    <= 1'b0;
      left_seen_r   <= 1'b0;
    end else begin
      done_r <= busy_r && ((s7_valid_r && s7_entry_r.last) || i_walk_empty);
      if (i_start) begin
        busy_r        <= 1'b1;
        work_count_r  <= '0;
        extra_count_r <= '0;
        poll_count_r  <= '0;
        onu_work_r    <= 1'b0;
        left_seen_r   <= 1'b0;
      end else begin
        if (done_r) begin
          busy_r <= 1'b0;
        end
        if (s7_valid_r) begin
          work_count_r  <= work_count_r + WORK_COUNT_W'(admit);
          extra_count_r <= extra_count_r + WORK_COUNT_W'(admit && extra_only);
          poll_count_r  <= poll_count_r + SETTING_W'(poll_served);
          onu_work_r    <= onu_work && !s7_entry_r.onu_last;
          if (left_out) begin
            left_seen_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      rotation_r.left_out <= 1'b0;
    end else if (s7_valid_r && left_out && !left_seen_r) begin
      rotation_r.left_out <= 1'b1;
      rotation_r.onu      <= s7_entry_r.onu;
      rotation_r.alloc    <= s7_entry_r.alloc;
    end
  end

  // Sums
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      guaranteed_r  <= '0;
      onu_charge_r  <= '0;
      catchup_sum_r <= '0;
      na_demand_r   <= '0;
      na_weight_r   <= '0;
      be_demand_r   <= '0;
      be_weight_r   <= '0;
    end else if (s7_valid_r) begin
      if (admit) begin
        guaranteed_r  <= guaranteed_r + SUM_W'(base);
        catchup_sum_r <= catchup_sum_r + SUM_W'(s7_catchup_r);
      end
      if (o_hist_valid && !o_hist_best_effort) begin
        na_demand_r <= na_demand_r + SUM_W'(s7_extra_r);
        na_weight_r <= na_weight_r + WSUM_W'(s7_weight_r);
      end
      if (o_hist_valid && o_hist_best_effort) begin
        be_demand_r <= be_demand_r + SUM_W'(s7_extra_r);
        be_weight_r <= be_weight_r + WSUM_W'(s7_weight_r);
      end
      if (s7_entry_r.onu_last && onu_work) begin
        onu_charge_r <= onu_charge_r + CHARGE_W'(s7_charge_r);
      end
    end
  end

  assign o_busy       = busy_r;
  assign o_done       = done_r;
  assign o_guaranteed = guaranteed_r;
  assign o_onu_charge = onu_charge_r;
  assign o_catchup    = catchup_sum_r;
  assign o_na_demand  = na_demand_r;
  assign o_na_weight  = na_weight_r;
  assign o_be_demand  = be_demand_r;
  assign o_be_weight  = be_weight_r;
  assign o_work_count = work_count_r;
  assign o_rotation   = rotation_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_walk_only_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_valid || i_walk_empty |-> busy_r)
  else $error("gdb_solver_gather: walk entry outside Gather");

  a_empty_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_walk_empty |-> !i_walk_valid && !s1_valid_r && !s7_valid_r)
  else $error("gdb_solver_gather: walk-empty pulse during a walk");

  a_no_entry_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_walk_valid && i_walk_entry.last |=> !i_walk_valid [* 7])
  else $error("gdb_solver_gather: walk entry after the last one");

  a_guaranteed_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s7_valid_r && needs_entry && !extra_only |-> admit)
  else $error("gdb_solver_gather: work RAM full for a guaranteed entry");

  a_onu_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_valid_r && s2_valid_r && !s1_entry_r.onu_first
                   |-> (s1_entry_r.onu == s2_entry_r.onu))
  else $error("gdb_solver_gather: ONU changes without onu_first");
`endif

endmodule
