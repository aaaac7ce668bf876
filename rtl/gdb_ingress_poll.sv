// =============================================================================
// gdb_ingress_poll.sv : poll sweep of one port's due allocations
// =============================================================================

module gdb_ingress_poll
  import gdb_pkg::*;
#(
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_frame_start,
    input  logic [  SFC_W-1:0] i_frame_count,
    input  logic [  SFC_W-1:0] i_sweep_count,
    input  logic [        3:0] i_poll_log2,
    input  logic [        3:0] i_assured_poll_log2,
    input  logic [ ALLOCS-1:0] i_alloc_enable,
    input  logic [ ALLOCS-1:0] i_alloc_assured,
    input  logic [ ALLOCS-1:0] i_linked,
    input  logic               i_insert_valid,
    input  logic [INDEX_W-1:0] i_insert_index,
    input  logic               i_unlink_valid,
    input  logic [INDEX_W-1:0] i_unlink_index,
    input  logic               i_start,
    input  logic               i_rebuild,
    input  logic               i_hold,
    input  logic               i_writeback,
    output logic               o_running,
    output logic               o_rebuild,
    output logic               o_link,
    output logic [INDEX_W-1:0] o_index
);

  localparam int unsigned GROUP_SIZE = 32;
  localparam int unsigned GROUPS = (ALLOCS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned MEMBER_W = $clog2(GROUP_SIZE);
  localparam logic [GROUPS-1:0] SWEEP_ABOVE_FIRST = ~GROUPS'(1);

  function automatic logic due_at(logic [SFC_W-1:0] index, logic [SFC_W-1:0] count,
                                  logic [SFC_W-1:0] normal, logic [SFC_W-1:0] short, logic assured);
    return (((index ^ count) & normal) == '0) || (assured && (((index ^ count) & short) == '0));
  endfunction

  // Bit i of the result is set when any of bits 0..i is set
  function automatic logic [GROUPS-1:0] group_prefix(logic [GROUPS-1:0] bits);
    for (int shift = 1; shift < GROUPS; shift = shift * 2) begin
      bits = bits | (bits << shift);
    end
    return bits;
  endfunction

  function automatic logic [GROUP_SIZE-1:0] member_prefix(logic [GROUP_SIZE-1:0] bits);
    for (int shift = 1; shift < GROUP_SIZE; shift = shift * 2) begin
      bits = bits | (bits << shift);
    end
    return bits;
  endfunction

  function automatic logic [GROUP_W-1:0] group_number(logic [GROUPS-1:0] one_hot);
    logic [GROUP_W-1:0] number;
    number = '0;
    for (int group = 0; group < GROUPS; group++) begin
      number = number | (one_hot[group] ? GROUP_W'(group) : '0);
    end
    return number;
  endfunction

  function automatic logic [MEMBER_W-1:0] member_number(logic [GROUP_SIZE-1:0] one_hot);
    logic [MEMBER_W-1:0] number;
    number = '0;
    for (int member = 0; member < GROUP_SIZE; member++) begin
      number = number | (one_hot[member] ? MEMBER_W'(member) : '0);
    end
    return number;
  endfunction

  function automatic logic [INDEX_W-1:0] sweep_index(logic [GROUP_W-1:0] group,
                                                     logic [MEMBER_W-1:0] member);
    return INDEX_W'(32'(group) * GROUP_SIZE + 32'(member));
  endfunction

  // ===========================================================================
  // Candidates
  // ===========================================================================

  logic             running_r;
  logic [SFC_W-1:0] normal_mask;
  logic [SFC_W-1:0] assured_mask;
  logic [SFC_W-1:0] normal_mask_r;
  logic [SFC_W-1:0] assured_mask_r;

  assign normal_mask  = (SFC_W'(1) << i_poll_log2) - 1'b1;
  assign assured_mask = (SFC_W'(1) << i_assured_poll_log2) - 1'b1;

  always_ff @(posedge i_clk) begin
    normal_mask_r  <= normal_mask;
    assured_mask_r <= assured_mask;
  end

  // Candidates of this cycle, searched in two levels. A list rebuild
  // searches the linked allocations with the same find.
  logic [GROUPS-1:0][GROUP_SIZE-1:0] candidate;
  logic [GROUPS-1:0]                 summary_r;
  logic [GROUPS-1:0]                 linked_summary_r;
  logic [GROUPS-1:0]                 summary;
  logic                              rebuild_r;
  logic                              rebuild_now;

  assign rebuild_now = running_r ? rebuild_r : i_rebuild;
  assign summary     = rebuild_now ? linked_summary_r : summary_r;

  always_comb begin
    candidate = '0;
    for (int index = 0; index < ALLOCS; index++) begin
      candidate[index/GROUP_SIZE][index%GROUP_SIZE] = rebuild_now ? i_linked[index] :
          (i_alloc_enable[index] && !i_linked[index]
           && due_at(SFC_W'(index), i_sweep_count, normal_mask_r, assured_mask_r,
                     i_alloc_assured[index]));
    end
  end

  // ===========================================================================
  // Search
  // ===========================================================================

  // Next allocation in the scanned group
  logic [   GROUP_W-1:0] scan_group_r;
  logic [    GROUPS-1:0] groups_above_r;
  logic [GROUP_SIZE-1:0] scan_mask_r;
  logic [GROUP_SIZE-1:0] scan_bits;
  logic [GROUP_SIZE-1:0] scan_prefix;
  logic                  scan_found;
  logic [  MEMBER_W-1:0] scan_member;
  logic [   INDEX_W-1:0] scan_index;

  always_comb begin
    scan_bits = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (scan_group_r == GROUP_W'(group)) begin
        scan_bits = scan_bits | candidate[group];
      end
    end
    scan_bits = scan_bits & scan_mask_r;
  end

  assign scan_prefix = member_prefix(scan_bits);
  assign scan_found  = scan_prefix[GROUP_SIZE-1];
  assign scan_member = member_number(scan_bits & ~(scan_prefix << 1));
  assign scan_index  = sweep_index(scan_group_r, scan_member);

  // First summarized group above it, and its first allocation
  logic [    GROUPS-1:0] later_groups;
  logic [    GROUPS-1:0] later_prefix;
  logic [    GROUPS-1:0] later_one_hot;
  logic                  later_found;
  logic [GROUP_SIZE-1:0] later_bits;
  logic [GROUP_SIZE-1:0] later_member_prefix;
  logic                  later_member_found;
  logic [  MEMBER_W-1:0] later_member;

  assign later_groups  = summary & groups_above_r;
  assign later_prefix  = group_prefix(later_groups);
  assign later_found   = later_prefix[GROUPS-1];
  assign later_one_hot = later_groups & ~(later_prefix << 1);

  always_comb begin
    later_bits = '0;
    for (int group = 0; group < GROUPS; group++) begin
      later_bits = later_bits | (later_one_hot[group] ? candidate[group] : '0);
    end
  end

  assign later_member_prefix = member_prefix(later_bits);
  assign later_member_found = later_member_prefix[GROUP_SIZE-1];
  assign later_member = member_number(later_bits & ~(later_member_prefix << 1));

  // ===========================================================================
  // Sweep
  // ===========================================================================

  logic               visit_r;
  logic [INDEX_W-1:0] index_r;
  logic               due;
  logic               step;

  // The visit tests the allocation again with the bits of its own cycle
  assign due = due_at(
      SFC_W'(index_r), i_sweep_count, normal_mask_r, assured_mask_r, i_alloc_assured[index_r]
  );

  // The sweep yields its cycle to a write-back word, and holds while the
  // port holds it from a bank swap to the end of the SLA copy. The masks and
  // summary registered in the swap cycle lack the new bits. A rebuild links
  // on its own path and never holds.
  assign step = i_start || (running_r && (rebuild_r || (!i_writeback && !i_hold)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuild_r <= 1'b0;
    end else if (i_start) begin
      rebuild_r <= i_rebuild;
    end
  end

  // A summarized group whose candidates are gone costs one cycle without
  // a visit. The sweep then goes on above it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r      <= 1'b0;
      visit_r        <= 1'b0;
      index_r        <= '0;
      scan_group_r   <= '0;
      groups_above_r <= SWEEP_ABOVE_FIRST;
      scan_mask_r    <= '1;
    end else if (step) begin
      if (scan_found) begin
        running_r   <= 1'b1;
        visit_r     <= 1'b1;
        index_r     <= scan_index;
        scan_mask_r <= scan_prefix << 1;
      end else if (later_found) begin
        running_r      <= 1'b1;
        visit_r        <= later_member_found;
        index_r        <= sweep_index(group_number(later_one_hot), later_member);
        scan_group_r   <= group_number(later_one_hot);
        groups_above_r <= later_prefix << 1;
        scan_mask_r    <= later_member_prefix << 1;
      end else begin
        running_r      <= 1'b0;
        visit_r        <= 1'b0;
        scan_group_r   <= '0;
        groups_above_r <= SWEEP_ABOVE_FIRST;
        scan_mask_r    <= '1;
      end
    end
  end

  assign o_running = running_r;
  assign o_rebuild = rebuild_r;
  assign o_index = index_r;
  assign o_link    = running_r && visit_r
                     && (rebuild_r ? i_linked[index_r] :
                         (!i_hold && due && i_alloc_enable[index_r] && !i_linked[index_r]));

  // ===========================================================================
  // Summary
  // ===========================================================================

  // The next cycle's candidates use the count, the link flags and the masks
  // that the flops will hold then, so the registered summary matches the
  // candidates of its own cycle. Only a bank swap changes the enable and
  // assured bits, and the sweep holds in that cycle.
  logic [ SFC_W-1:0]                 count_next;
  logic [ALLOCS-1:0]                 linked_next;
  logic [GROUPS-1:0][GROUP_SIZE-1:0] candidate_next;

  assign count_next = i_frame_start ? i_frame_count : i_sweep_count;

  always_comb begin
    for (int index = 0; index < ALLOCS; index++) begin
      linked_next[index] = (i_linked[index] || (i_insert_valid && (i_insert_index == INDEX_W'(index))))
          && !(i_unlink_valid && (i_unlink_index == INDEX_W'(index)));
    end
  end

  logic [GROUPS-1:0][GROUP_SIZE-1:0] linked_group_next;

  always_comb begin
    linked_group_next = '0;
    for (int index = 0; index < ALLOCS; index++) begin
      linked_group_next[index/GROUP_SIZE][index%GROUP_SIZE] = linked_next[index];
    end
  end

  always_comb begin
    candidate_next = '0;
    for (int index = 0; index < ALLOCS; index++) begin
      candidate_next[index/GROUP_SIZE][index%GROUP_SIZE] = i_alloc_enable[index]
          && !linked_next[index]
          && due_at(SFC_W'(index), count_next, normal_mask, assured_mask, i_alloc_assured[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      summary_r[group]        <= candidate_next[group] != '0;
      linked_summary_r[group] <= linked_group_next[group] != '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [GROUPS-1:0] summary_now;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      summary_now[group] = candidate[group] != '0;
    end
  end

  a_sweep_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && step |-> (summary == summary_now))
  else $error("gdb_ingress_poll: sweep summary does not match its candidates");

  a_sweep_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && running_r && visit_r && step && scan_found |-> (scan_index > index_r))
  else $error("gdb_ingress_poll: poll sweep went back from %0d", index_r);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r)
  else $error("gdb_ingress_poll: sweep started while one runs");

  // Cycles of one sweep without a visit
  localparam int unsigned IDLE_W = $clog2(GROUPS + 2);

  logic               idle_cycle;
  logic [ IDLE_W-1:0] idle_count_r;
  logic [ GROUPS-1:0] idle_groups_r;
  logic [GROUP_W-1:0] idle_group;

  // A cycle that takes a write-back word or is held is a pause. A link
  // proposed in a write-back cycle is dropped by the port and repeated.
  assign idle_cycle = running_r && (rebuild_r || (!i_writeback && !i_hold)) && !o_link;
  assign idle_group = GROUP_W'(index_r >> MEMBER_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      idle_count_r  <= '0;
      idle_groups_r <= '0;
    end else if (idle_cycle) begin
      if (idle_count_r <= IDLE_W'(GROUPS)) begin
        idle_count_r <= idle_count_r + 1'b1;
      end
      idle_groups_r[idle_group] <= 1'b1;
    end
  end

  a_sweep_idle_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   idle_cycle |-> (idle_count_r < IDLE_W'(GROUPS)))
  else $error("gdb_ingress_poll: sweep spent more than %0d cycles without a visit", GROUPS);

  a_sweep_idle_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   idle_cycle |-> !idle_groups_r[idle_group])
  else $error("gdb_ingress_poll: second cycle without a visit in group %0d", idle_group);
`endif

endmodule
