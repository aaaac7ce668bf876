// =============================================================================
// gdb_solver_grant.sv : Count and Grant passes over the work RAM
// =============================================================================

module gdb_solver_grant
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter int unsigned ONUS       = ONUS_PER_PORT,
    parameter int unsigned PROFILES   = PROFILES_PER_PORT,
    parameter int unsigned FIFO_DEPTH = 16
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_count_start,
    input  logic                                         i_grant_start,
    input  logic                                         i_abort,
    input  logic          [WORK_COUNT_W-1:0]             i_work_count,
    input  logic          [      WORD_W-1:0]             i_min_grant,
    input  logic          [   SETTING_W-1:0]             i_mgmt_words,
    input  logic          [    PROFILES-1:0][WORD_W-1:0] i_overheads,
    input  logic signed   [      POOL_W-1:0]             i_pool,
    // Leftover of a Grant pass that starts without its Count pass
    input  logic signed   [      POOL_W-1:0]             i_leftover,
    input  logic                                         i_catchup_whole,
    input  logic          [      WORD_W-1:0]             i_catchup_budget,
    input  share_mode_e                                  i_na_mode,
    input  share_mode_e                                  i_be_mode,
    input  logic          [     LEVEL_W-1:0]             i_level,
    // Work RAM
    output logic                                         o_work_read,
    output logic          [ WORK_ADDR_W-1:0]             o_work_read_addr,
    input  work_entry_t                                  i_work_data,
    input  logic                                         i_work_bad,
    output logic                                         o_work_used,
    output logic                                         o_work_write,
    output logic          [ WORK_ADDR_W-1:0]             o_work_write_addr,
    output work_entry_t                                  o_work_write_data,
    // Records
    output logic                                         o_record_valid,
    input  logic                                         i_record_ready,
    output grant_record_t                                o_record,
    // Status
    output logic                                         o_busy,
    output logic                                         o_count_done,
    output logic                                         o_grant_done
);

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_COUNT,
    PASS_COUNT_CLOSE,
    PASS_COUNT_SUM,
    PASS_GRANT,
    PASS_GRANT_CLOSE,
    PASS_GRANT_DRAIN,
    PASS_FLUSH
  } pass_state_e;

  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RECORD_W = $bits(grant_record_t);
  localparam int unsigned STAGES = 7;
  localparam int unsigned ONU_INDEX_W = (ONUS > 1) ? $clog2(ONUS) : 1;

  pass_state_e                    state_r;
  logic        [WORK_COUNT_W-1:0] issue_index_r;
  logic                           issue;
  logic                           issue_done;
  logic                           granting;
  logic        [      STAGES-1:0] stage_valid;
  logic                           pipeline_empty;
  logic        [FIFO_COUNT_W-1:0] fifo_count;
  logic        [ IN_FLIGHT_W-1:0] in_flight;
  logic                           room_for_records;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  // Each entry pushes at most one record and the close pushes one more, so
  // reads stop while the FIFO could not take every entry in flight, the new
  // one and the close.
  always_comb begin
    in_flight = '0;
    for (int stage = 1; stage < STAGES; stage++) begin
      in_flight = in_flight + IN_FLIGHT_W'(stage_valid[stage]);
    end
  end

  assign room_for_records = (32'(fifo_count) + 32'(in_flight) + 3) <= FIFO_DEPTH;
  assign issue_done = (issue_index_r == i_work_count);
  assign granting = (state_r == PASS_GRANT);
  assign issue = !issue_done && ((state_r == PASS_COUNT) || (granting && room_for_records));

  assign o_work_read = issue;
  assign o_work_read_addr = WORK_ADDR_W'(issue_index_r);

  // ===========================================================================
  // Stage 1: entry read, in the decode stage of the work RAM
  // ===========================================================================

  logic                                             s0_valid_r;
  logic          [                 WORK_ADDR_W-1:0] s0_index_r;
  logic                                             s1_valid_r;
  logic          [                 WORK_ADDR_W-1:0] s1_index_r;

  // ===========================================================================
  // Stage 2: weight times level
  // ===========================================================================

  logic                                             s2_valid_r;
  logic          [                 WORK_ADDR_W-1:0] s2_index_r;
  work_entry_t                                      s2_entry_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits of weight times level are truncated
  logic          [             SHARE_PRODUCT_W-1:0] s2_product_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [                        WORD_W:0] s2_catchup_extra_r;
  logic          [                      WORD_W-1:0] s2_charge_r;

  // ===========================================================================
  // Stage 3: tier part and catch-up in walk order
  // ===========================================================================

  logic                                             s3_valid_r;
  logic          [                 WORK_ADDR_W-1:0] s3_index_r;
  work_entry_t                                      s3_entry_r;
  logic          [                        WORD_W:0] s3_catchup_extra_r;
  logic          [                      WORD_W-1:0] s3_charge_r;
  logic          [                      WORD_W+1:0] s3_charge_extra_r;
  logic          [                        WORD_W:0] s3_charge_minimum_r;
  logic          [                      WORD_W-1:0] s3_tier_part_r;
  logic          [                      WORD_W-1:0] s3_catchup_part_r;
  logic          [                      WORD_W-1:0] catchup_left_r;

  share_mode_e                                      mode;
  logic          [SHARE_PRODUCT_W-LEVEL_FRAC_W-1:0] level_share;
  logic          [                      WORD_W-1:0] tier_part;
  logic          [                        WORD_W:0] catchup_after;
  logic          [                      WORD_W-1:0] catchup_part;

  // ===========================================================================
  // Stage 4: share, base grant and room
  // ===========================================================================

  logic                                             s4_valid_r;
  logic          [                 WORK_ADDR_W-1:0] s4_index_r;
  work_entry_t                                      s4_entry_r;
  logic          [                      WORD_W-1:0] s4_charge_r;
  logic          [                      WORD_W-1:0] s4_share_r;
  logic          [                      WORD_W-1:0] s4_base_grant_r;
  logic          [                      WORD_W-1:0] s4_room_r;
  logic          [                      WORD_W+1:0] s4_charge_room_r;
  logic          [                        WORD_W:0] s4_charge_minimum_r;
  logic                                             s4_onu_granted_r;

  logic          [                      WORD_W-1:0] share;

  // ===========================================================================
  // Stage 5: ONU runs, sums and fill
  // ===========================================================================

  logic                                             s5_valid_r;
  logic          [                 WORK_ADDR_W-1:0] s5_index_r;
  work_entry_t                                      s5_entry_r;
  logic          [                      WORD_W-1:0] s5_base_grant_r;
  logic          [                      WORD_W-1:0] s5_fill_r;

  logic          [                        ONUS-1:0] onu_granted_r;
  logic                                             run_valid_r;
  logic          [                       ONU_W-1:0] run_onu_r;
  logic          [                      WORD_W-1:0] run_charge_r;
  logic                                             run_granted_r;
  logic                                             run_charged_r;
  logic          [                       SUM_W-1:0] share_sum_r;
  logic          [                    CHARGE_W-1:0] handback_r;
  logic signed   [                      POOL_W-1:0] leftover_r;

  logic                                             new_run;
  logic                                             positive;
  logic                                             has_grant;
  logic          [                      WORD_W-1:0] minimum;
  logic signed   [                      POOL_W-1:0] less_room;
  logic          [                      WORD_W-1:0] charge_fill;
  logic signed   [                      POOL_W-1:0] less_charge_room;
  logic signed   [                      POOL_W-1:0] less_charge_minimum;
  logic                                             charge;
  logic          [                      WORD_W-1:0] fill;
  logic signed   [                      POOL_W-1:0] leftover_nxt;

  // ===========================================================================
  // Stage 6: final grant and record hold
  // ===========================================================================

  logic                                             held_valid_r;
  grant_record_t                                    held_r;
  logic          [                      WORD_W-1:0] final_grant;
  logic                                             record_new;
  grant_record_t                                    record;
  logic                                             push_valid;
  grant_record_t                                    push_data;
  logic                                             push_ready;
  logic                                             pop_valid;
  grant_record_t                                    pop_data;
  logic                                             flushing;

  assign stage_valid = {
    s5_valid_r, s4_valid_r, s3_valid_r, s2_valid_r, s1_valid_r, s0_valid_r, issue
  };
  assign pipeline_empty = (stage_valid == '0);

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else if (i_abort) begin
      s0_valid_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= issue;
      s1_valid_r <= s0_valid_r;
      s2_valid_r <= s1_valid_r && !i_work_bad;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r && granting;
    end
  end

  // Stage 1 and 2. An entry that reads as uncorrectable leaves the pass
  // here, so it is neither counted, granted nor written back.
  assign o_work_used = s1_valid_r;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s0_index_r <= WORK_ADDR_W'(issue_index_r);
    end
    if (s0_valid_r) begin
      s1_index_r <= s0_index_r;
    end
    if (s1_valid_r) begin
      s2_index_r <= s1_index_r;
      s2_entry_r <= i_work_data;
      s2_product_r <= SHARE_PRODUCT_W'(i_work_data.weight) * SHARE_PRODUCT_W'(i_level);
      s2_catchup_extra_r <= (WORD_W + 1)'(i_work_data.catchup) + (WORD_W + 1)'(i_work_data.extra);
      s2_charge_r        <= i_overheads[i_work_data.profile]
                          + (i_work_data.mgmt ? WORD_W'(i_mgmt_words) : '0);
    end
  end

  // Stage 3
  assign minimum = (i_min_grant == '0) ? WORD_W'(1) : i_min_grant;

  always_comb begin
    case (s2_entry_r.tier)
      TIER_NON_ASSURED: mode = i_na_mode;
      TIER_BEST_EFFORT: mode = i_be_mode;
      default:          mode = SHARE_NONE;
    endcase
  end

  assign level_share = s2_product_r[SHARE_PRODUCT_W-1:LEVEL_FRAC_W];
  assign tier_part = (mode == SHARE_WHOLE) ? s2_entry_r.extra
                   : (mode != SHARE_LEVEL) ? '0
                   : (level_share < (SHARE_PRODUCT_W - LEVEL_FRAC_W)'(s2_entry_r.extra)) ? WORD_W'(level_share)
                   : s2_entry_r.extra;
  assign catchup_after = {1'b0, catchup_left_r} - {1'b0, s2_entry_r.catchup};
  assign catchup_part = i_catchup_whole ? s2_entry_r.catchup
                      : catchup_after[WORD_W] ? catchup_left_r : s2_entry_r.catchup;

  always_ff @(posedge i_clk) begin
    if (i_count_start || i_grant_start) begin
      catchup_left_r <= i_catchup_budget;
    end else if (s2_valid_r && !i_catchup_whole) begin
      catchup_left_r <= catchup_after[WORD_W] ? '0 : catchup_after[WORD_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_index_r          <= s2_index_r;
      s3_entry_r          <= s2_entry_r;
      s3_catchup_extra_r  <= s2_catchup_extra_r;
      s3_charge_r         <= s2_charge_r;
      s3_charge_extra_r   <= (WORD_W + 2)'(s2_catchup_extra_r) + (WORD_W + 2)'(s2_charge_r);
      s3_charge_minimum_r <= (WORD_W + 1)'(s2_charge_r) + (WORD_W + 1)'(minimum);
      s3_tier_part_r      <= tier_part;
      s3_catchup_part_r   <= catchup_part;
    end
  end

  // Stage 4
  assign share = s3_catchup_part_r + s3_tier_part_r;

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_index_r <= s3_index_r;
      s4_entry_r <= s3_entry_r;
      s4_charge_r <= s3_charge_r;
      s4_share_r <= share;
      s4_base_grant_r <= s3_entry_r.base + share;
      s4_room_r <= s3_entry_r.poll_grant ? '0 : WORD_W'(s3_catchup_extra_r - (WORD_W + 1)'(share));
      s4_charge_room_r <= s3_charge_extra_r - (WORD_W + 2)'(share);
      s4_charge_minimum_r <= s3_charge_minimum_r;
      s4_onu_granted_r <= onu_granted_r[ONU_INDEX_W'(s3_entry_r.onu)];
    end
  end

  // Stage 5, ONU runs
  assign new_run = !run_valid_r || (s4_entry_r.onu != run_onu_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else if (i_count_start || i_grant_start || i_abort) begin
      run_valid_r <= 1'b0;
    end else if (s4_valid_r) begin
      run_valid_r <= 1'b1;
    end
  end

  // With every stage whole each ONU with a work entry has a grant, and
  // every room is 0, so a Grant pass without Count fills nothing.
  always_ff @(posedge i_clk) begin
    if (i_count_start) begin
      onu_granted_r <= '0;
      share_sum_r   <= '0;
      handback_r    <= '0;
    end else if (i_grant_start && (state_r == PASS_IDLE)) begin
      onu_granted_r <= '1;
    end else if ((state_r == PASS_COUNT) && s4_valid_r) begin
      share_sum_r <= share_sum_r + SUM_W'(s4_share_r);
      if (new_run && run_valid_r) begin
        onu_granted_r[ONU_INDEX_W'(run_onu_r)] <= run_granted_r;
        if (!run_granted_r) begin
          handback_r <= handback_r + CHARGE_W'(run_charge_r);
        end
      end
    end else if ((state_r == PASS_COUNT_CLOSE) && run_valid_r) begin
      onu_granted_r[ONU_INDEX_W'(run_onu_r)] <= run_granted_r;
      if (!run_granted_r) begin
        handback_r <= handback_r + CHARGE_W'(run_charge_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      run_onu_r     <= s4_entry_r.onu;
      run_charge_r  <= s4_charge_r;
      run_granted_r <= (new_run ? 1'b0 : run_granted_r) || (s4_base_grant_r != '0);
      run_charged_r <= (new_run ? 1'b0 : run_charged_r) || charge;
    end
  end

  // Stage 5, fill from the leftover
  assign positive = !leftover_r[POOL_W-1] && (leftover_r != '0);
  assign has_grant = s4_onu_granted_r || (!new_run && run_charged_r);
  // Charge plus room and charge plus minimum come from earlier stages, so
  // every candidate here is one subtract from the leftover.
  assign less_room = leftover_r - POOL_W'(s4_room_r);
  assign charge_fill = WORD_W'(leftover_r) - s4_charge_r;
  assign less_charge_room = leftover_r - POOL_W'(s4_charge_room_r);
  assign less_charge_minimum = leftover_r - POOL_W'(s4_charge_minimum_r);

  always_comb begin
    charge       = 1'b0;
    fill         = '0;
    leftover_nxt = leftover_r;
    if (positive && (s4_room_r != '0)) begin
      if (has_grant) begin
        if (!less_room[POOL_W-1]) begin
          fill         = s4_room_r;
          leftover_nxt = less_room;
        end else begin
          fill         = WORD_W'(leftover_r);
          leftover_nxt = '0;
        end
      end else if (!less_charge_minimum[POOL_W-1]) begin
        charge = 1'b1;
        if (!less_charge_room[POOL_W-1]) begin
          fill         = s4_room_r;
          leftover_nxt = less_charge_room;
        end else begin
          fill         = charge_fill;
          leftover_nxt = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == PASS_COUNT_SUM) begin
      leftover_r <= i_pool - POOL_W'(share_sum_r) + POOL_W'(handback_r);
    end else if (i_grant_start && (state_r == PASS_IDLE)) begin
      leftover_r <= i_leftover;
    end else if (granting && s4_valid_r) begin
      leftover_r <= leftover_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_index_r      <= s4_index_r;
      s5_entry_r      <= s4_entry_r;
      s5_base_grant_r <= s4_base_grant_r;
      s5_fill_r       <= fill;
    end
  end

  // Stage 6, final grant, work RAM update and record hold
  assign final_grant = s5_base_grant_r + s5_fill_r;
  assign record_new  = s5_valid_r && (final_grant != '0);

  always_comb begin
    record           = '0;
    record.alloc     = s5_entry_r.alloc;
    record.onu       = s5_entry_r.onu;
    record.words     = final_grant;
    record.report    = s5_entry_r.reporting;
    record.onu_first = !held_valid_r || (held_r.onu != s5_entry_r.onu);
    record.mgmt      = record.onu_first && s5_entry_r.mgmt;
  end

  always_comb begin
    o_work_write_data         = s5_entry_r;
    o_work_write_data.granted = final_grant;
  end

  assign o_work_write      = s5_valid_r;
  assign o_work_write_addr = s5_index_r;

  always_comb begin
    push_valid = 1'b0;
    push_data  = held_r;
    if (record_new && held_valid_r) begin
      push_valid         = 1'b1;
      push_data.onu_last = (held_r.onu != s5_entry_r.onu);
    end else if (state_r == PASS_GRANT_CLOSE) begin
      push_valid = 1'b1;
      if (held_valid_r) begin
        push_data.onu_last = 1'b1;
        push_data.last     = 1'b1;
      end else begin
        push_data      = '0;
        push_data.last = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (i_grant_start || i_abort) begin
      held_valid_r <= 1'b0;
    end else if (record_new) begin
      held_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_new) begin
      held_r <= record;
    end
  end

  // ===========================================================================
  // Record FIFO
  // ===========================================================================

  // An abandoned solve drains the FIFO without showing it to the placer
  assign flushing = (state_r == PASS_FLUSH);

  gdb_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_record_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (i_record_ready || flushing),
      .o_pop_data  (pop_data),
      .o_count     (fifo_count)
  );

  assign o_record_valid = pop_valid && !flushing;
  assign o_record       = pop_data;

  // ===========================================================================
  // Pass control
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PASS_IDLE;
      issue_index_r <= '0;
    end else if (i_abort) begin
      state_r       <= PASS_FLUSH;
      issue_index_r <= '0;
    end else begin
      if (issue) begin
        issue_index_r <= issue_index_r + 1'b1;
      end
      case (state_r)
        PASS_IDLE: begin
          if (i_count_start) begin
            state_r       <= PASS_COUNT;
            issue_index_r <= '0;
          end else if (i_grant_start) begin
            state_r       <= PASS_GRANT;
            issue_index_r <= '0;
          end
        end
        PASS_COUNT: begin
          if (issue_done && pipeline_empty) begin
            state_r <= PASS_COUNT_CLOSE;
          end
        end
        PASS_COUNT_CLOSE: begin
          state_r <= PASS_COUNT_SUM;
        end
        PASS_COUNT_SUM: begin
          state_r <= i_grant_start ? PASS_GRANT : PASS_IDLE;
          issue_index_r <= '0;
        end
        PASS_GRANT: begin
          if (issue_done && pipeline_empty) begin
            state_r <= PASS_GRANT_CLOSE;
          end
        end
        PASS_GRANT_CLOSE: begin
          state_r <= PASS_GRANT_DRAIN;
        end
        PASS_GRANT_DRAIN: begin
          if (fifo_count == '0) begin
            state_r <= PASS_IDLE;
          end
        end
        default: begin
          if (fifo_count == '0) begin
            state_r <= PASS_IDLE;
          end
        end
      endcase
    end
  end

  assign o_busy       = (state_r != PASS_IDLE);
  assign o_count_done = (state_r == PASS_COUNT_SUM);
  assign o_grant_done = (state_r == PASS_GRANT_DRAIN) && (fifo_count == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_valid |-> push_ready)
  else $error("gdb_solver_grant: record FIFO full");

  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_record_valid && !i_record_ready && !i_abort
                   |=> o_record_valid && $stable(
      o_record
  ))
  else $error("gdb_solver_grant: record changed before it was taken");

  a_grant_within_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s5_valid_r && !s5_entry_r.poll_grant
                   |-> (32'(final_grant) <= 32'(s5_entry_r.base) + 32'(s5_entry_r.catchup)
                        + 32'(s5_entry_r.extra)))
  else $error("gdb_solver_grant: grant above the entitled demand");

  a_leftover_not_overspent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   granting && s4_valid_r && positive |-> !leftover_nxt[POOL_W-1])
  else $error("gdb_solver_grant: fill spent more than the leftover");

  a_count_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count_start |-> (state_r == PASS_IDLE))
  else $error("gdb_solver_grant: Count pass started while busy");

  // The Grant pass follows its Count pass in the cycle the leftover is
  // formed, or starts alone
  a_grant_after_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_start |-> (state_r == PASS_COUNT_SUM) || (state_r == PASS_IDLE))
  else $error("gdb_solver_grant: Grant pass started while busy");

  a_no_fill_without_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grant_start && (state_r == PASS_IDLE) |=> granting && !i_count_start)
  else $error("gdb_solver_grant: Grant pass without Count did not start");
`endif

endmodule
