// =============================================================================
// gdb_solver_level.sv : tier histograms, bucket scan and water level
// =============================================================================

module gdb_solver_level
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Histogram fill during Gather
    input  logic                       i_clear,
    input  logic                       i_hist_valid,
    input  logic                       i_hist_best_effort,
    input  logic        [  WORD_W-1:0] i_hist_extra,
    input  logic        [WEIGHT_W-1:0] i_hist_weight,
    // Level phase
    input  logic                       i_start,
    input  logic                       i_abort,
    input  logic signed [  POOL_W-1:0] i_pool,
    input  logic        [   SUM_W-1:0] i_catchup,
    input  logic        [   SUM_W-1:0] i_na_demand,
    input  logic        [  WSUM_W-1:0] i_na_weight,
    input  logic        [   SUM_W-1:0] i_be_demand,
    input  logic        [  WSUM_W-1:0] i_be_weight,
    output logic                       o_busy,
    output logic                       o_done,
    output logic                       o_catchup_whole,
    output logic        [  WORD_W-1:0] o_catchup_budget,
    output share_mode_e                o_na_mode,
    output share_mode_e                o_be_mode,
    output logic        [ LEVEL_W-1:0] o_level,
    // Every stage served whole, and the leftover P - K - Dn - Db
    output logic                       o_all_whole,
    output logic signed [  POOL_W-1:0] o_leftover
);

  typedef enum logic [2:0] {
    LEVEL_IDLE,
    LEVEL_TIERS,
    LEVEL_SELECT,
    LEVEL_SCAN,
    LEVEL_DIVIDE,
    LEVEL_DONE
  } level_state_e;

  localparam int unsigned SCAN_DEPTH = 4;
  localparam logic [BUCKET_W-1:0] LAST_BUCKET = BUCKET_W'(HIST_BUCKETS - 1);

  // ===========================================================================
  // Histograms
  // ===========================================================================

  logic [   SUM_W-1:0] demand_hist_r     [2][HIST_BUCKETS];
  logic [  WSUM_W-1:0] weight_hist_r     [2][HIST_BUCKETS];
  logic                insert_valid_r;
  logic                insert_tier_r;
  logic [BUCKET_W-1:0] insert_bucket_r;
  logic [  WORD_W-1:0] insert_extra_r;
  logic [WEIGHT_W-1:0] insert_weight_r;
  logic [   SUM_W-1:0] insert_demand_old;
  logic [  WSUM_W-1:0] insert_weight_old;
  logic [   SUM_W-1:0] insert_demand_sum;
  logic [  WSUM_W-1:0] insert_weight_sum;
  logic [   SUM_W-1:0] scan_demand;
  logic [  WSUM_W-1:0] scan_weight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      insert_valid_r <= 1'b0;
    end else begin
      insert_valid_r <= i_hist_valid && !i_clear;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hist_valid) begin
      insert_tier_r   <= i_hist_best_effort;
      insert_bucket_r <= bucket_of(i_hist_extra, i_hist_weight);
      insert_extra_r  <= i_hist_extra;
      insert_weight_r <= i_hist_weight;
    end
  end

  // Each bucket adds only when addressed, so back-to-back inserts into one
  // bucket need no forwarding.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tier = 0; tier < 2; tier++) begin
        for (int bucket = 0; bucket < HIST_BUCKETS; bucket++) begin
          demand_hist_r[tier][bucket] <= '0;
          weight_hist_r[tier][bucket] <= '0;
        end
      end
    end else if (i_clear) begin
      for (int tier = 0; tier < 2; tier++) begin
        for (int bucket = 0; bucket < HIST_BUCKETS; bucket++) begin
          demand_hist_r[tier][bucket] <= '0;
          weight_hist_r[tier][bucket] <= '0;
        end
      end
    end else if (insert_valid_r) begin
      for (int bucket = 0; bucket < HIST_BUCKETS; bucket++) begin
        if (insert_bucket_r == BUCKET_W'(bucket)) begin
          demand_hist_r[insert_tier_r][bucket] <= insert_demand_sum;
          weight_hist_r[insert_tier_r][bucket] <= insert_weight_sum;
        end
      end
    end
  end


  // ===========================================================================
  // Tier treatment
  // ===========================================================================

  level_state_e              state_r;
  logic                      catchup_whole_r;
  logic         [WORD_W-1:0] catchup_budget_r;
  share_mode_e               na_mode_r;
  share_mode_e               be_mode_r;
  logic signed  [POOL_W-1:0] pool_after_catchup_r;
  logic signed  [POOL_W-1:0] pool_after_na_r;
  logic         [WORD_W-1:0] level_pool_r;
  logic                      level_tier_r;
  logic         [WSUM_W-1:0] weight_total_r;

  logic signed  [POOL_W-1:0] pool_after_catchup;
  logic signed  [POOL_W-1:0] pool_after_na;
  logic signed  [POOL_W-1:0] pool_after_be;
  logic                      catchup_whole;
  logic                      na_whole;
  logic                      be_whole;

  assign pool_after_catchup = i_pool - POOL_W'(i_catchup);
  assign catchup_whole      = !pool_after_catchup[POOL_W-1];
  assign pool_after_na      = pool_after_catchup_r - POOL_W'(i_na_demand);
  assign na_whole           = catchup_whole_r && !pool_after_na[POOL_W-1];
  assign pool_after_be      = pool_after_na_r - POOL_W'(i_be_demand);
  assign be_whole           = !pool_after_be[POOL_W-1];

  // ===========================================================================
  // Bucket scan
  // ===========================================================================

  // Stage R reads a bucket and decodes Bfx(b) into a shift and a factor of 1
  // or 5, stage A keeps the running sums, stage B forms Bfx(b) * Wfrom(b),
  // stage C compares and keeps the highest fit.
  logic [  BUCKET_W-1:0] scan_bucket_r;
  logic [     SUM_W-1:0] below_demand_r;
  logic [    WSUM_W-1:0] below_weight_r;

  logic                  r_valid_r;
  logic [  BUCKET_W-1:0] r_bucket_r;
  logic                  r_zero_r;
  logic                  r_five_r;
  logic [           4:0] r_shift_r;
  logic [     SUM_W-1:0] r_demand_r;
  logic [    WSUM_W-1:0] r_weight_r;

  logic                  a_valid_r;
  logic [  BUCKET_W-1:0] a_bucket_r;
  logic                  a_zero_r;
  logic                  a_five_r;
  logic [           4:0] a_shift_r;
  logic [     SUM_W-1:0] a_below_r;
  logic [       SUM_W:0] a_slack_r;
  logic [    WSUM_W-1:0] a_from_r;

  logic                  b_valid_r;
  logic [  BUCKET_W-1:0] b_bucket_r;
  logic [     SUM_W-1:0] b_below_r;
  logic [       SUM_W:0] b_slack_r;
  logic [    WSUM_W-1:0] b_from_r;
  logic [ PRODUCT_W-1:0] b_product_r;

  logic [     SUM_W-1:0] best_below_r;
  logic [    WSUM_W-1:0] best_from_r;
  logic [SCAN_DEPTH-1:0] drain_r;

  logic [    WSUM_W+2:0] weight_multiple;
  logic [ PRODUCT_W-1:0] product;
  logic [ PRODUCT_W-1:0] slack_scaled;
  logic                  fits;

  // The factor is applied before the shift, so the adder is only as wide as
  // the weight sum and runs beside the shift decode.
  assign weight_multiple = a_five_r ? ((WSUM_W + 3)'(a_from_r) + ((WSUM_W + 3)'(a_from_r) << 2))
                                    : (WSUM_W + 3)'(a_from_r);
  assign product = a_zero_r ? '0 : (PRODUCT_W'(weight_multiple) << a_shift_r);

  // The pool left above the bucket is formed in stage A, so the fit test is
  // one compare: 256 * Dbelow + Bfx * Wfrom <= 256 * Q.
  assign slack_scaled = PRODUCT_W'(b_slack_r[SUM_W-1:0]) << LEVEL_FRAC_W;
  assign fits = !b_slack_r[SUM_W] && (b_product_r <= slack_scaled);

  // ===========================================================================
  // Divider
  // ===========================================================================

  logic               divide_start;
  logic               divide_busy;
  logic               divide_done;
  logic [LEVEL_W-1:0] quotient;
  logic [LEVEL_W-1:0] numerator;
  logic [LEVEL_W-1:0] level_r;

  assign numerator = LEVEL_W'(level_pool_r - WORD_W'(best_below_r)) << LEVEL_FRAC_W;

  gdb_divider #(
      .NUM_W(LEVEL_W),
      .DEN_W(WSUM_W),
      .QUO_W(LEVEL_W)
  ) u_divider (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (divide_start),
      .i_numerator  (numerator),
      .i_denominator(best_from_r),
      .o_busy       (divide_busy),
      .o_done       (divide_done),
      .o_quotient   (quotient)
  );

  // ===========================================================================
  // Control
  // ===========================================================================

  logic scan_issue;
  logic level_na;
  logic level_be;

  assign scan_issue   = (state_r == LEVEL_SCAN) && (drain_r == '0);
  assign divide_start = (state_r == LEVEL_SCAN) && (drain_r == SCAN_DEPTH'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= LEVEL_IDLE;
      r_valid_r <= 1'b0;
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      drain_r   <= '0;
    end else if (i_abort) begin
      state_r   <= LEVEL_IDLE;
      r_valid_r <= 1'b0;
      a_valid_r <= 1'b0;
      b_valid_r <= 1'b0;
      drain_r   <= '0;
    end else begin
      r_valid_r <= scan_issue;
      a_valid_r <= r_valid_r;
      b_valid_r <= a_valid_r;
      case (state_r)
        LEVEL_IDLE: begin
          if (i_start) begin
            state_r <= LEVEL_TIERS;
          end
        end
        LEVEL_TIERS: begin
          state_r <= LEVEL_SELECT;
        end
        LEVEL_SELECT: begin
          state_r <= (level_na || level_be) ? LEVEL_SCAN : LEVEL_DONE;
        end
        LEVEL_SCAN: begin
          if (scan_issue && (scan_bucket_r == LAST_BUCKET)) begin
            drain_r <= SCAN_DEPTH'(SCAN_DEPTH);
          end else if (drain_r != '0) begin
            drain_r <= drain_r - 1'b1;
            if (drain_r == SCAN_DEPTH'(1)) begin
              state_r <= LEVEL_DIVIDE;
            end
          end
        end
        LEVEL_DIVIDE: begin
          if (divide_done) begin
            state_r <= LEVEL_DONE;
          end
        end
        default: begin
          state_r <= LEVEL_IDLE;
        end
      endcase
    end
  end

  assign level_na = (na_mode_r == SHARE_LEVEL);
  assign level_be = (na_mode_r == SHARE_WHOLE) && !be_whole;

  // Stage decisions, one stage per cycle
  always_ff @(posedge i_clk) begin
    if ((state_r == LEVEL_IDLE) && i_start) begin
      catchup_whole_r      <= catchup_whole;
      catchup_budget_r     <= i_pool[POOL_W-1] ? '0 : WORD_W'(i_pool);
      pool_after_catchup_r <= pool_after_catchup;
    end
    if (state_r == LEVEL_TIERS) begin
      pool_after_na_r <= pool_after_na;
      na_mode_r       <= !catchup_whole_r ? SHARE_NONE : na_whole ? SHARE_WHOLE : SHARE_LEVEL;
    end
    if (state_r == LEVEL_SELECT) begin
      be_mode_r <= (na_mode_r != SHARE_WHOLE) ? SHARE_NONE : be_whole ? SHARE_WHOLE : SHARE_LEVEL;
      level_tier_r <= level_be;
      level_pool_r <= level_be ? WORD_W'(pool_after_na_r) : WORD_W'(pool_after_catchup_r);
      weight_total_r <= level_be ? i_be_weight : i_na_weight;
    end
  end

  // Bucket reads decode the index against the 47 buckets, so an index past
  // the end reads 0 instead of an undefined entry.
  always_comb begin
    insert_demand_old = '0;
    insert_weight_old = '0;
    scan_demand       = '0;
    scan_weight       = '0;
    for (int bucket = 0; bucket < HIST_BUCKETS; bucket++) begin
      if (insert_bucket_r == BUCKET_W'(bucket)) begin
        insert_demand_old = demand_hist_r[insert_tier_r][bucket];
        insert_weight_old = weight_hist_r[insert_tier_r][bucket];
      end
      if (scan_bucket_r == BUCKET_W'(bucket)) begin
        scan_demand = demand_hist_r[level_tier_r][bucket];
        scan_weight = weight_hist_r[level_tier_r][bucket];
      end
    end
  end

  assign insert_demand_sum = insert_demand_old + SUM_W'(insert_extra_r);
  assign insert_weight_sum = insert_weight_old + WSUM_W'(insert_weight_r);

  // Scan sums
  always_ff @(posedge i_clk) begin
    if (state_r == LEVEL_SELECT) begin
      scan_bucket_r  <= '0;
      below_demand_r <= '0;
      below_weight_r <= '0;
      best_below_r   <= '0;
      best_from_r    <= level_be ? i_be_weight : i_na_weight;
    end else begin
      if (scan_issue) begin
        scan_bucket_r <= scan_bucket_r + 1'b1;
        r_bucket_r    <= scan_bucket_r;
        r_zero_r      <= (scan_bucket_r == '0);
        r_five_r      <= bucket_five(scan_bucket_r);
        r_shift_r     <= bucket_shift(scan_bucket_r);
        r_demand_r    <= scan_demand;
        r_weight_r    <= scan_weight;
      end
      if (r_valid_r) begin
        below_demand_r <= below_demand_r + r_demand_r;
        below_weight_r <= below_weight_r + r_weight_r;
        a_bucket_r     <= r_bucket_r;
        a_zero_r       <= r_zero_r;
        a_five_r       <= r_five_r;
        a_shift_r      <= r_shift_r;
        a_below_r      <= below_demand_r;
        a_slack_r      <= (SUM_W + 1)'(level_pool_r) - (SUM_W + 1)'(below_demand_r);
        a_from_r       <= weight_total_r - below_weight_r;
      end
      if (a_valid_r) begin
        b_bucket_r  <= a_bucket_r;
        b_below_r   <= a_below_r;
        b_slack_r   <= a_slack_r;
        b_from_r    <= a_from_r;
        b_product_r <= product;
      end
      if (b_valid_r && fits) begin
        best_below_r <= b_below_r;
        best_from_r  <= b_from_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == LEVEL_SELECT) begin
      level_r <= '0;
    end else if (divide_done) begin
      level_r <= quotient;
    end
  end

  assign o_busy           = (state_r != LEVEL_IDLE);
  assign o_done           = (state_r == LEVEL_DONE);
  assign o_catchup_whole  = catchup_whole_r;
  assign o_catchup_budget = catchup_budget_r;
  assign o_na_mode        = na_mode_r;
  assign o_be_mode        = be_mode_r;
  assign o_level          = level_r;
  assign o_all_whole      = (be_mode_r == SHARE_WHOLE);
  assign o_leftover       = pool_after_be;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_bucket_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   insert_valid_r |-> (insert_bucket_r <= LAST_BUCKET))
  else $error("gdb_solver_level: bucket out of range");

  a_bucket_zero_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r && (b_bucket_r == '0) |-> fits)
  else $error("gdb_solver_level: bucket 0 does not fit");

  a_divider_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> !divide_busy)
  else $error("gdb_solver_level: divider started while busy");

  a_level_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> (best_from_r != '0))
  else $error("gdb_solver_level: zero weight at the chosen bucket");

  a_pool_below_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == LEVEL_SCAN) |-> (best_below_r <= SUM_W'(level_pool_r)))
  else $error("gdb_solver_level: demand below the chosen bucket exceeds the pool");
`endif

endmodule
