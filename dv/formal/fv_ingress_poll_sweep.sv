// =============================================================================
// fv_ingress_poll_sweep.sv : poll sweep cycles without a visit
// =============================================================================

module fv_ingress_poll_sweep
  import gdb_pkg::*;
#(
    parameter  int unsigned ALLOCS  = 64,
    parameter  bit          CHECK   = 1'b1,
    parameter  bit          REACH   = 1'b0,
    parameter  bit          DISTURB = 1'b0,
    parameter  bit          HELPERS = 1'b1,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1,
    localparam int unsigned GROUPS  = (ALLOCS + 31) / 32,
    localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned IDLE_W  = $clog2(GROUPS + 2)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_frame_start,
    input logic [  SFC_W-1:0] i_frame_count,
    input logic [        3:0] i_poll_log2,
    input logic [        3:0] i_assured_poll_log2,
    input logic [ ALLOCS-1:0] i_alloc_enable,
    input logic [ ALLOCS-1:0] i_alloc_assured,
    input logic               i_start,
    input logic               i_hold,
    input logic               i_writeback,
    input logic               i_word_valid,
    input logic               i_word_links,
    input logic [INDEX_W-1:0] i_word_index,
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

  logic [  SFC_W-1:0] sweep_count_r;
  logic [ ALLOCS-1:0] linked_r;
  logic               insert;
  logic               running;
  logic               link;
  logic [INDEX_W-1:0] index;
  logic               b_valid_r;
  logic               b_links_r;
  logic [INDEX_W-1:0] b_index_r;

  gdb_ingress_poll #(
      .ALLOCS(ALLOCS)
  ) u_poll (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_start      (i_frame_start),
      .i_frame_count      (i_frame_count),
      .i_sweep_count      (sweep_count_r),
      .i_poll_log2        (i_poll_log2),
      .i_assured_poll_log2(i_assured_poll_log2),
      .i_alloc_enable     (i_alloc_enable),
      .i_alloc_assured    (i_alloc_assured),
      .i_linked           (linked_r),
      .i_insert_valid     (insert),
      .i_insert_index     (b_index_r),
      .i_unlink_valid     (i_unlink_valid),
      .i_unlink_index     (i_unlink_index),
      .i_start            (i_start),
      .i_rebuild          (1'b0),
      .i_hold             (i_hold),
      .i_writeback        (i_writeback),
      .o_running          (running),
      .o_rebuild          (),
      .o_link             (link),
      .o_index            (index)
  );

  // ===========================================================================
  // Port around the sweep
  // ===========================================================================

  // Stage A takes a write-back word, else the sweep's link while it runs,
  // else a FIFO word. No word leaves the FIFO in the start cycle, and a
  // write-back word never links. Stage B links one cycle later, and the
  // list shows the flag in the cycle after that.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_links_r <= 1'b0;
      b_index_r <= '0;
    end else if (i_writeback) begin
      b_valid_r <= 1'b0;
    end else if (running) begin
      b_valid_r <= link;
      b_links_r <= 1'b1;
      b_index_r <= index;
    end else begin
      b_valid_r <= i_word_valid && !i_start;
      b_links_r <= i_word_links;
      b_index_r <= i_word_index;
    end
  end

  assign insert = b_valid_r && b_links_r && !linked_r[b_index_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
    end else begin
      if (insert) begin
        linked_r[b_index_r] <= 1'b1;
      end
      if (i_unlink_valid) begin
        linked_r[i_unlink_index] <= 1'b0;
      end
    end
  end

  // The sweep takes the count of its frame start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r <= '0;
    end else if (i_frame_start) begin
      sweep_count_r <= i_frame_count;
    end
  end

  // ===========================================================================
  // Inputs
  // ===========================================================================

  // A sweep starts at the earliest in the cycle after a frame start, which
  // itself comes after reset. The settings and bits change only in the bank
  // swap pulse, which holds the sweep. Without DISTURB no frame start or
  // swap meets a running sweep, as at the block's frame length. With it one
  // of them may, once in a sweep.
  logic [ALLOCS-1:0] enable_r;
  logic [ALLOCS-1:0] assured_r;
  logic [       3:0] poll_log2_r;
  logic [       3:0] assured_poll_log2_r;
  logic              changed;
  logic              disturbed_r;

  always_ff @(posedge i_clk) begin
    enable_r            <= i_alloc_enable;
    assured_r           <= i_alloc_assured;
    poll_log2_r         <= i_poll_log2;
    assured_poll_log2_r <= i_assured_poll_log2;
  end

  assign changed = (i_alloc_enable != enable_r) || (i_alloc_assured != assured_r)
                   || (i_poll_log2 != poll_log2_r) || (i_assured_poll_log2 != assured_poll_log2_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      disturbed_r <= 1'b0;
    end else if (running && (i_frame_start || changed)) begin
      disturbed_r <= 1'b1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!changed || i_hold);
      assume (!i_start || (!running && !i_hold && !i_frame_start && out_of_reset_r));
      if (!DISTURB) begin
        assume (!running || !(i_frame_start || changed));
      end else begin
        assume (!running || !disturbed_r || !(i_frame_start || changed));
      end
    end
  end

  // ===========================================================================
  // Cycles without a visit
  // ===========================================================================

  logic               idle;
  logic [GROUP_W-1:0] idle_group;
  logic [ IDLE_W-1:0] idle_count_r;
  logic [ GROUPS-1:0] idle_groups_r;

  assign idle       = running && !i_writeback && !i_hold && !link;
  assign idle_group = GROUP_W'(index >> 5);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      idle_count_r  <= '0;
      idle_groups_r <= '0;
    end else if (idle) begin
      if (idle_count_r <= IDLE_W'(GROUPS)) begin
        idle_count_r <= idle_count_r + 1'b1;
      end
      idle_groups_r[idle_group] <= 1'b1;
    end
  end

  always_comb begin
    if (CHECK && started_r && i_rst_n) begin
      assert (!idle || (idle_count_r < IDLE_W'(GROUPS)));
      assert (!idle || !idle_groups_r[idle_group]);
    end
  end

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Only the first visit of a sweep can find its allocation linked, by the
  // word in stage B in the start cycle. Every later visit links, because
  // stage B then holds the sweep's own link of a lower allocation.
  logic first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b0;
    end else if (i_start) begin
      first_r <= 1'b1;
    end else if (running && !i_writeback && !i_hold) begin
      first_r <= 1'b0;
    end
  end

  always_comb begin
    if (CHECK && HELPERS && !DISTURB && started_r && i_rst_n) begin
      assert (!u_poll.rebuild_r);
      assert (!running || u_poll.visit_r);
      assert (!idle || first_r);
      assert (!running || !first_r || (idle_count_r == '0));
      assert (32'(idle_count_r) <= 1);
      assert ((idle_count_r == '0) == (idle_groups_r == '0));
      if (!running) begin
        assert (u_poll.scan_group_r == '0);
        assert (u_poll.scan_mask_r == '1);
        assert (u_poll.groups_above_r == ~GROUPS'(1));
      end else begin
        assert (u_poll.scan_group_r == GROUP_W'(index >> 5));
        assert (u_poll.scan_mask_r == ((32'hffff_ffff << index[4:0]) << 1));
        assert (u_poll.groups_above_r == ((GROUPS'('1) << u_poll.scan_group_r) << 1));
      end
      if (running && !first_r) begin
        assert (u_poll.due && i_alloc_enable[index] && !linked_r[index]);
        assert (!(b_valid_r && b_links_r) || (b_index_r < index));
      end
    end
  end

  // A sweep that starts on a word's link and then links others
  logic linked_after_idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      linked_after_idle_r <= 1'b0;
    end else if (running && link && !i_writeback && (idle_count_r != '0)) begin
      linked_after_idle_r <= 1'b1;
    end
  end

  always_comb begin
    if (REACH && started_r && i_rst_n) begin
      cover (linked_after_idle_r && !running);
    end
  end

endmodule
