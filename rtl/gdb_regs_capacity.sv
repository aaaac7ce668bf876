// =============================================================================
// gdb_regs_capacity.sv : free capacity and list entries per frame phase
// =============================================================================

module gdb_regs_capacity #(
    parameter  int unsigned FRAME_WORDS     = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned GRANTS_PER_LIST = gdb_pkg::GRANTS_PER_LIST,
    localparam int unsigned PHASE_W         = gdb_pkg::PHASE_W,
    localparam int unsigned SUM_W           = 32
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  logic                   [PHASE_W-1:0] i_phase,
    input  logic                                 i_first,
    input  logic                                 i_last,
    // The kind and the allocation do not change the capacity.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_pkg::window_entry_t               i_window,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   [        7:0] i_window_count,
    input  logic                   [        9:0] i_assured_count,
    input  logic                   [        7:0] i_poll_slots,
    input  logic                   [  SUM_W-1:0] i_guarantee,
    input  logic                   [       17:0] i_split_reserve,
    input  logic                   [       17:0] i_discovery_words,
    input  logic                   [        1:0] i_discovery_count,
    output logic                                 o_valid,
    output logic                   [PHASE_W-1:0] o_phase,
    output logic                                 o_guarantee_fail,
    output logic                                 o_slots_fail,
    // Reserved part of the phase, without the discovery windows
    output logic                   [       15:0] o_free_base,
    output logic                   [        7:0] o_slots_base
);

  // Stage 1: window reserved in the phase
  logic                      valid_s1_r;
  logic                      first_s1_r;
  logic                      last_s1_r;
  logic        [PHASE_W-1:0] phase_s1_r;
  logic                      reserved_s1_r;
  logic        [       17:0] start_s1_r;
  logic        [       17:0] size_s1_r;
  logic        [       17:0] end_s1_r;

  // Stage 2: sums of the phase
  logic        [  SUM_W-1:0] reserved_sum_r;
  logic        [        7:0] run_count_r;
  logic                      run_valid_r;
  logic        [       17:0] run_end_r;
  logic                      valid_s2_r;
  logic        [PHASE_W-1:0] phase_s2_r;
  logic        [  SUM_W-1:0] reserved_total_s2_r;
  logic        [        7:0] run_total_s2_r;

  // Stages 3 and 4: capacity and entries of the reserved windows
  logic                      valid_s3_r;
  logic        [PHASE_W-1:0] phase_s3_r;
  logic        [  SUM_W-1:0] split_words_s3_r;
  logic        [  SUM_W-1:0] taken_words_s3_r;
  logic        [        7:0] slots_s3_r;
  logic                      valid_s4_r;
  logic        [PHASE_W-1:0] phase_s4_r;
  logic signed [    SUM_W:0] free_s4_r;
  logic        [        7:0] slots_s4_r;

  // Load of a frame beside its reserved windows
  logic        [    SUM_W:0] need_words_r;
  logic        [        9:0] need_entries_r;

  logic        [  SUM_W-1:0] reserved_sum;
  logic        [        7:0] run_count;
  logic                      run_open;
  logic        [PHASE_W-1:0] period_mask;

  // ===========================================================================
  // Stage 1
  // ===========================================================================

  assign period_mask = (PHASE_W'(1) << i_window.period_log2) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r    <= 1'b0;
      first_s1_r    <= 1'b0;
      last_s1_r     <= 1'b0;
      phase_s1_r    <= '0;
      reserved_s1_r <= 1'b0;
      start_s1_r    <= '0;
      size_s1_r     <= '0;
      end_s1_r      <= '0;
    end else begin
      valid_s1_r    <= i_valid;
      first_s1_r    <= i_first;
      last_s1_r     <= i_last;
      phase_s1_r    <= i_phase;
      reserved_s1_r <= i_window.enable && ((i_phase & period_mask) == i_window.phase);
      start_s1_r    <= 18'(i_window.start);
      size_s1_r     <= 18'(i_window.size);
      end_s1_r      <= 18'(i_window.start) + 18'(i_window.size);
    end
  end

  // ===========================================================================
  // Stage 2
  // ===========================================================================

  // A reserved window that does not start where the last one ended opens a
  // new run, and every run is one split point.
  always_comb begin
    reserved_sum = first_s1_r ? '0 : reserved_sum_r;
    run_count    = first_s1_r ? '0 : run_count_r;
    run_open     = !first_s1_r && run_valid_r;
    if (reserved_s1_r) begin
      reserved_sum = reserved_sum + SUM_W'(size_s1_r);
      if (!(run_open && (start_s1_r == run_end_r))) begin
        run_count = run_count + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_sum_r      <= '0;
      run_count_r         <= '0;
      run_valid_r         <= 1'b0;
      run_end_r           <= '0;
      valid_s2_r          <= 1'b0;
      phase_s2_r          <= '0;
      reserved_total_s2_r <= '0;
      run_total_s2_r      <= '0;
    end else begin
      valid_s2_r <= valid_s1_r && last_s1_r;
      if (valid_s1_r) begin
        reserved_sum_r <= reserved_sum;
        run_count_r    <= run_count;
        run_valid_r    <= run_open || reserved_s1_r;
        if (reserved_s1_r) begin
          run_end_r <= end_s1_r;
        end
      end
      if (valid_s1_r && last_s1_r) begin
        phase_s2_r          <= phase_s1_r;
        reserved_total_s2_r <= reserved_sum;
        run_total_s2_r      <= run_count;
      end
    end
  end

  // ===========================================================================
  // Stages 3 and 4
  // ===========================================================================

  // The stages form the reserved part of a phase, which the phase table
  // keeps. The guarantee, the open discovery windows (each a split point and
  // a list entry), the polls and the assured allocations are the same in
  // every phase and are added on the other side of each check.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s3_r       <= 1'b0;
      phase_s3_r       <= '0;
      split_words_s3_r <= '0;
      taken_words_s3_r <= '0;
      slots_s3_r       <= '0;
      valid_s4_r       <= 1'b0;
      phase_s4_r       <= '0;
      free_s4_r        <= '0;
      slots_s4_r       <= '0;
    end else begin
      valid_s3_r <= valid_s2_r;
      phase_s3_r <= phase_s2_r;
      split_words_s3_r <= SUM_W'(run_total_s2_r) * SUM_W'(i_split_reserve);
      taken_words_s3_r <= reserved_total_s2_r;
      slots_s3_r <= i_window_count + run_total_s2_r;

      valid_s4_r <= valid_s3_r;
      phase_s4_r <= phase_s3_r;
      free_s4_r <= $signed(
          (SUM_W + 1)'(FRAME_WORDS)
      ) - $signed(
          {1'b0, taken_words_s3_r}
      ) - $signed(
          {1'b0, split_words_s3_r}
      );
      slots_s4_r <= slots_s3_r;
    end
  end

  // The inputs hold still through the phase step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_words_r   <= '0;
      need_entries_r <= '0;
    end else begin
      need_words_r <= (SUM_W + 1)'(i_guarantee) + (SUM_W + 1)'(i_discovery_words)
          + (SUM_W + 1)'(i_discovery_count) * (SUM_W + 1)'(i_split_reserve);
      need_entries_r <= 10'(2 * i_discovery_count) + 10'(i_poll_slots) + i_assured_count;
    end
  end

  assign o_valid          = valid_s4_r;
  assign o_phase          = phase_s4_r;
  assign o_guarantee_fail = $signed({1'b0, need_words_r}) > $signed({free_s4_r[SUM_W], free_s4_r});
  assign o_slots_fail     = (32'(slots_s4_r) + 32'(need_entries_r)) > GRANTS_PER_LIST;
  assign o_free_base      = free_s4_r[15:0];
  assign o_slots_base     = slots_s4_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_phase_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && $past(
      i_valid
  ) && ($past(
      i_phase
  ) != i_phase) |-> i_first)
  else $error("gdb_regs_capacity: a phase began without its first window");

  a_base_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_s4_r && !o_guarantee_fail && !o_slots_fail
                   |-> (free_s4_r >= 0) && (free_s4_r <= (SUM_W + 1)'(FRAME_WORDS)))
  else $error("gdb_regs_capacity: passing phase with a free capacity outside the frame");

  a_result_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_s2_r |-> $past(last_s1_r))
  else $error("gdb_regs_capacity: phase result without its last window");
`endif

endmodule
