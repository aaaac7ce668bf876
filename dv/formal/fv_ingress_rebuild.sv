// =============================================================================
// fv_ingress_rebuild.sv : list rebuild order and length
// =============================================================================

module fv_ingress_rebuild
  import gdb_pkg::*;
#(
    parameter  int unsigned ALLOCS  = 64,
    parameter  bit          CHECK   = 1'b1,
    parameter  bit          REACH   = 1'b0,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1,
    localparam int unsigned GROUPS  = (ALLOCS + 31) / 32,
    localparam int unsigned BOUND   = ALLOCS + ALLOCS / 32 + 1,
    localparam int unsigned COUNT_W = $clog2(BOUND + 2)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_frame_start,
    input logic [  SFC_W-1:0] i_frame_count,
    input logic [  SFC_W-1:0] i_sweep_count,
    input logic [        3:0] i_poll_log2,
    input logic [        3:0] i_assured_poll_log2,
    input logic [ ALLOCS-1:0] i_alloc_enable,
    input logic [ ALLOCS-1:0] i_alloc_assured,
    input logic               i_start,
    input logic               i_hold,
    input logic               i_writeback,
    input logic               i_insert_valid,
    input logic [INDEX_W-1:0] i_insert_index,
    input logic               i_unlink_valid,
    input logic [INDEX_W-1:0] i_unlink_index
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================

  logic started_r = 1'b0;
  logic out_of_reset_r;

  always_ff @(posedge i_clk) begin
    started_r      <= 1'b1;
    out_of_reset_r <= i_rst_n;
  end

  always_comb begin
    assume (started_r || !i_rst_n);
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // The linked flags have no reset here, so a rebuild can start from any set
  logic [ ALLOCS-1:0] linked_r;
  logic               running;
  logic               rebuild;
  logic               link;
  logic [INDEX_W-1:0] index;

  gdb_ingress_poll #(
      .ALLOCS(ALLOCS)
  ) u_poll (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_start      (i_frame_start),
      .i_frame_count      (i_frame_count),
      .i_sweep_count      (i_sweep_count),
      .i_poll_log2        (i_poll_log2),
      .i_assured_poll_log2(i_assured_poll_log2),
      .i_alloc_enable     (i_alloc_enable),
      .i_alloc_assured    (i_alloc_assured),
      .i_linked           (linked_r),
      .i_insert_valid     (i_insert_valid),
      .i_insert_index     (i_insert_index),
      .i_unlink_valid     (i_unlink_valid),
      .i_unlink_index     (i_unlink_index),
      .i_start            (i_start),
      .i_rebuild          (1'b1),
      .i_hold             (i_hold),
      .i_writeback        (i_writeback),
      .o_running          (running),
      .o_rebuild          (rebuild),
      .o_link             (link),
      .o_index            (index)
  );

  always_ff @(posedge i_clk) begin
    if (i_insert_valid) begin
      linked_r[i_insert_index] <= 1'b1;
    end
    if (i_unlink_valid) begin
      linked_r[i_unlink_index] <= 1'b0;
    end
  end

  // ===========================================================================
  // Port around the rebuild
  // ===========================================================================

  // A visit links its allocation in the next cycle. The port starts a
  // rebuild only when none runs, and nothing links or unlinks an
  // allocation from the start to the end of the rebuild. The frame start,
  // the settings, a bank swap hold and write-back words are free.
  logic link_r;
  logic active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_r <= 1'b0;
    end else begin
      link_r <= link;
    end
  end

  assign active = i_start || running || link_r;

  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_start || (!running && !link_r && out_of_reset_r));
      assume (!active || (!i_insert_valid && !i_unlink_valid));
    end
  end

  // ===========================================================================
  // Order, completeness and length
  // ===========================================================================

  // Allocations visited since the start, the cycle of the rebuild counted
  // from 0 at the start, and whether the last cycle still ran the find
  logic [ ALLOCS-1:0] visited_r;
  logic [COUNT_W-1:0] cycle_r;
  logic               finding_r;
  logic [ ALLOCS-1:0] below;
  logic               ends;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visited_r <= '0;
      cycle_r   <= '0;
      finding_r <= 1'b0;
    end else begin
      finding_r <= i_start || running;
      if (i_start) begin
        visited_r <= '0;
        cycle_r   <= COUNT_W'(1);
      end else if (active) begin
        if (link) begin
          visited_r[index] <= 1'b1;
        end
        if (cycle_r <= COUNT_W'(BOUND)) begin
          cycle_r <= cycle_r + 1'b1;
        end
      end
    end
  end

  assign below = (ALLOCS'(1) << index) - 1'b1;
  assign ends  = finding_r && !running;

  always_comb begin
    if (CHECK && started_r && i_rst_n) begin

      // Every cycle of the find visits a linked allocation, whatever holds
      // or write-back words come, and the visits ascend without a gap
      assert (!running || rebuild);
      assert (!running || link);
      assert (!link || linked_r[index]);
      assert (!link || (visited_r == (linked_r & below)));

      // The find ends once every linked allocation is visited
      assert (!ends || (visited_r == linked_r));

      // Visit k falls in cycle k, so the last link is made by cycle
      // ALLOCS + 1, within the bound of ALLOCS + ALLOCS / 32 + 1
      assert (!running || (32'(cycle_r) == $countones(visited_r) + 1));
      assert (!active || i_start || (32'(cycle_r) <= BOUND));
    end
  end

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  logic [GROUPS-1:0] linked_groups;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      linked_groups[group] = linked_r[group*32+:32] != '0;
    end
  end

  always_comb begin
    if (CHECK && started_r && i_rst_n && out_of_reset_r) begin
      assert (u_poll.linked_summary_r == linked_groups);
      assert (!link_r || (cycle_r != '0));
      assert (!running || u_poll.visit_r);
      if (!running) begin
        assert (u_poll.scan_group_r == '0);
        assert (u_poll.scan_mask_r == '1);
        assert (u_poll.groups_above_r == ~GROUPS'(1));
      end else begin
        assert (u_poll.rebuild_r);
        assert (u_poll.scan_group_r == INDEX_W'(index >> 5));
        assert (u_poll.scan_mask_r == ((32'hffff_ffff << index[4:0]) << 1));
        assert (u_poll.groups_above_r == ((GROUPS'('1) << u_poll.scan_group_r) << 1));
      end
      if (!active) begin
        assert (!finding_r || !running);
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================

  // A rebuild that links allocations of both groups and ends
  always_comb begin
    if (REACH && started_r && i_rst_n) begin
      cover (ends && ($countones(visited_r) >= 3) && (visited_r[ALLOCS-1:32] != '0)
             && (visited_r[31:0] != '0));
    end
  end

endmodule
