// =============================================================================
// gdb_ingress_lists.sv : two-level circular active list of one port
// =============================================================================

module gdb_ingress_lists
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
#(
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    parameter  int unsigned ONUS    = ONUS_PER_PORT,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1,
    localparam int unsigned ONU_IW  = (ONUS > 1) ? $clog2(ONUS) : 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_sleep_occupancy,
    input  logic                     i_insert_valid,
    input  logic       [ALLOC_W-1:0] i_insert_alloc,
    input  logic       [  ONU_W-1:0] i_insert_onu,
    input  logic                     i_insert_poll,
    input  logic                     i_poll_clear,
    input  logic       [ALLOC_W-1:0] i_poll_clear_alloc,
    input  logic                     i_walk_begin,
    output logic                     o_ring_empty,
    output logic                     o_walking,
    output logic                     o_walk_read,
    output logic       [ALLOC_W-1:0] o_walk_read_alloc,
    output logic                     o_walk_meta_valid,
    output walk_meta_t               o_walk_meta,
    input  logic                     i_decision_valid,
    input  walk_meta_t               i_decision_meta,
    input  logic                     i_decision_unlink,
    input  logic                     i_rotation_valid,
    input  logic                     i_rotation_left_out,
    input  logic       [  ONU_W-1:0] i_rotation_onu,
    input  logic       [ALLOC_W-1:0] i_rotation_alloc,
    output logic                     o_rotation_busy,
    output logic       [ ALLOCS-1:0] o_linked,
    output logic       [ ALLOCS-1:0] o_poll
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic        [ ALLOCS-1:0]              linked_r;
  logic        [ ALLOCS-1:0]              poll_r;
  logic        [   ONUS-1:0]              in_ring_r;
  logic        [   ONUS-1:0][  ONU_W-1:0] onu_next_r;
  logic        [   ONUS-1:0][ALLOC_W-1:0] alloc_head_r;
  logic        [   ONUS-1:0][ALLOC_W-1:0] alloc_tail_r;
  logic        [   ONUS-1:0]              onu_first_kept_r;
  logic        [   ONUS-1:0][  ONU_W-1:0] onu_previous_r;
  logic                                   ring_empty_r;
  logic        [  ONU_W-1:0]              ring_head_r;
  logic        [  ONU_W-1:0]              ring_tail_r;

  // Walk
  logic                                   walking_r;
  logic                                   issued_r;
  logic        [ALLOC_W-1:0]              issued_alloc_r;
  logic        [  ONU_W-1:0]              issued_onu_r;
  logic                                   issued_first_r;
  logic                                   issued_onu_last_r;
  logic                                   issued_last_r;
  logic                                   jump_r;
  logic        [ALLOC_W-1:0]              jump_alloc_r;
  logic        [  ONU_W-1:0]              jump_onu_r;

  // Decisions
  logic                                   onu_kept_r;
  logic        [ALLOC_W-1:0]              last_kept_alloc_r;
  logic                                   ring_kept_r;
  logic        [  ONU_W-1:0]              last_kept_onu_r;
  logic                                   head_removed_r;

  // Rotation
  logic                                   rotate_r;
  logic        [ALLOC_W-1:0]              rotate_alloc_r;
  logic        [  ONU_W-1:0]              rotate_named_onu_r;

  // RAM ports
  logic        [ALLOC_W-1:0]              next_read_data;
  logic                                   next_write;
  logic        [ALLOC_W-1:0]              next_write_alloc;
  logic        [ALLOC_W-1:0]              next_write_data;
  logic                                   kept_write;
  kept_entry_t                            kept_write_data;
  kept_entry_t                            kept_read_data;

  function automatic logic [INDEX_W-1:0] link_index(logic [ALLOC_W-1:0] alloc);
    return INDEX_W'(alloc);
  endfunction

  function automatic logic [ONU_IW-1:0] onu_index(logic [ONU_W-1:0] onu);
    return ONU_IW'(onu);
  endfunction

  assign o_linked     = linked_r;
  assign o_poll       = poll_r;
  assign o_ring_empty = ring_empty_r;

  // ===========================================================================
  // Walk issue
  // ===========================================================================

  // The link read in one cycle addresses the next read directly, so the walk
  // takes one allocation per cycle. At the tail of an ONU the head of the
  // next ONU was looked up from flops in the cycle before.
  logic               issue;
  logic [ALLOC_W-1:0] issue_alloc;
  logic [  ONU_W-1:0] issue_onu;
  logic               issue_first;
  logic               issue_onu_last;
  logic               issue_last;
  logic [  ONU_W-1:0] following_onu;

  assign issue = (i_walk_begin && !ring_empty_r) || walking_r;

  always_comb begin
    if (i_walk_begin) begin
      issue_alloc = alloc_head_r[onu_index(ring_head_r)];
      issue_onu   = ring_head_r;
      issue_first = 1'b1;
    end else if (jump_r) begin
      issue_alloc = jump_alloc_r;
      issue_onu   = jump_onu_r;
      issue_first = 1'b1;
    end else begin
      issue_alloc = next_read_data;
      issue_onu   = issued_onu_r;
      issue_first = 1'b0;
    end
  end

  assign issue_onu_last = (issue_alloc == alloc_tail_r[onu_index(issue_onu)]);
  assign issue_last     = issue_onu_last && (issue_onu == ring_tail_r);
  assign following_onu  = onu_next_r[onu_index(issue_onu)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walking_r <= 1'b0;
      issued_r  <= 1'b0;
      jump_r    <= 1'b0;
    end else begin
      walking_r <= issue && !issue_last;
      issued_r  <= issue;
      jump_r    <= issue && issue_onu_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      issued_alloc_r    <= issue_alloc;
      issued_onu_r      <= issue_onu;
      issued_first_r    <= issue_first;
      issued_onu_last_r <= issue_onu_last;
      issued_last_r     <= issue_last;
      jump_onu_r        <= following_onu;
      jump_alloc_r      <= alloc_head_r[onu_index(following_onu)];
    end
  end

  assign o_walking             = walking_r;
  assign o_walk_read           = issue;
  assign o_walk_read_alloc     = issue_alloc;
  assign o_walk_meta_valid     = issued_r;
  assign o_walk_meta.alloc     = issued_alloc_r;
  assign o_walk_meta.onu       = issued_onu_r;
  assign o_walk_meta.next      = next_read_data;
  assign o_walk_meta.onu_first = issued_first_r;
  assign o_walk_meta.onu_last  = issued_onu_last_r;
  assign o_walk_meta.last      = issued_last_r;

  // ===========================================================================
  // Decisions
  // ===========================================================================

  // Decisions come in walk order, so the last kept allocation of the ONU and
  // the last kept ONU of the ring are the predecessors of an unlinked entry.
  // A removed head is followed by its successor and a removed tail by its
  // predecessor. Link writes only touch entries the walk has passed.
  walk_meta_t decision;
  logic       decision_onu_kept;
  logic       decision_ring_kept;
  logic       decision_kept_after;

  assign decision            = i_decision_meta;
  assign decision_onu_kept   = !decision.onu_first && onu_kept_r;
  assign decision_ring_kept  = ring_kept_r;
  assign decision_kept_after = decision_onu_kept || !i_decision_unlink;

  // An ONU removed before any ONU was kept is the walk's first, so the head
  // has already moved on to the next ONU that stays.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      onu_kept_r     <= 1'b0;
      ring_kept_r    <= 1'b0;
      head_removed_r <= 1'b0;
    end else if (i_walk_begin) begin
      onu_kept_r     <= 1'b0;
      ring_kept_r    <= 1'b0;
      head_removed_r <= 1'b0;
    end else if (i_decision_valid) begin
      onu_kept_r <= decision_kept_after;
      if (decision.onu_last && decision_kept_after) begin
        ring_kept_r <= 1'b1;
      end
      if (decision.onu_last && !decision_kept_after && !decision_ring_kept) begin
        head_removed_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decision_valid && !i_decision_unlink) begin
      last_kept_alloc_r <= decision.alloc;
    end
    if (i_decision_valid && decision.onu_last && decision_kept_after) begin
      last_kept_onu_r <= decision.onu;
    end
  end

  assign kept_write               = i_decision_valid && !i_decision_unlink;
  assign kept_write_data.first    = !decision_onu_kept;
  assign kept_write_data.previous = last_kept_alloc_r;
  assign kept_write_data.onu      = decision.onu;

  // ===========================================================================
  // Rotation
  // ===========================================================================

  logic rotate_start;
  logic advance;

  assign rotate_start = i_rotation_valid && i_rotation_left_out && linked_r[link_index(
      i_rotation_alloc
  )];
  // The head advances past the old head ONU only when that ONU stayed
  assign advance      = i_rotation_valid && !rotate_start && !ring_empty_r
                        && (ring_head_r != ring_tail_r) && !head_removed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotate_r <= 1'b0;
    end else begin
      rotate_r <= rotate_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rotate_start) begin
      rotate_alloc_r     <= i_rotation_alloc;
      rotate_named_onu_r <= i_rotation_onu;
    end
  end

  assign o_rotation_busy = rotate_r;

  // ===========================================================================
  // Link RAM writes
  // ===========================================================================

  logic [ONU_W-1:0] insert_onu;
  logic             insert;
  logic             insert_new_onu;
  logic [ONU_W-1:0] rotate_onu;

  assign insert         = i_insert_valid && !linked_r[link_index(i_insert_alloc)];
  assign insert_onu     = i_insert_onu;
  assign insert_new_onu = !in_ring_r[onu_index(insert_onu)];
  assign rotate_onu     = kept_read_data.onu;

  // Inserts, decisions and rotations never meet, so the address and data
  // are chosen by the early decision and rotation flags, and only the write
  // enable waits for the insert's demand test.
  logic insert_write;
  logic unlink_write;
  logic rotate_write;

  assign insert_write = insert && !insert_new_onu;
  assign unlink_write = i_decision_valid && i_decision_unlink && decision_onu_kept
                        && !decision.onu_last;
  assign rotate_write = rotate_r && !kept_read_data.first;
  assign next_write = insert_write || unlink_write || rotate_write;

  always_comb begin
    if (i_decision_valid) begin
      next_write_alloc = last_kept_alloc_r;
      next_write_data  = decision.next;
    end else if (rotate_r) begin
      next_write_alloc = alloc_tail_r[onu_index(rotate_onu)];
      next_write_data  = alloc_head_r[onu_index(rotate_onu)];
    end else begin
      next_write_alloc = alloc_tail_r[onu_index(insert_onu)];
      next_write_data  = i_insert_alloc;
    end
  end

  gdb_ram_1r1w #(
      .DEPTH(ALLOCS),
      .WIDTH(ALLOC_W)
  ) u_next_ram (
      .i_clk       (i_clk),
      .i_sleep     (i_sleep_occupancy),
      .i_read      (issue),
      .i_read_addr (link_index(issue_alloc)),
      .o_read_data (next_read_data),
      .i_write     (next_write),
      .i_write_addr(link_index(next_write_alloc)),
      .i_write_data(next_write_data)
  );

  gdb_ram_1r1w #(
      .DEPTH(ALLOCS),
      .WIDTH($bits(kept_entry_t))
  ) u_kept_ram (
      .i_clk       (i_clk),
      .i_sleep     (i_sleep_occupancy),
      .i_read      (rotate_start),
      .i_read_addr (link_index(i_rotation_alloc)),
      .o_read_data (kept_read_data),
      .i_write     (kept_write),
      .i_write_addr(link_index(decision.alloc)),
      .i_write_data(kept_write_data)
  );

  // ===========================================================================
  // List flops
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r         <= '0;
      poll_r           <= '0;
      in_ring_r        <= '0;
      onu_next_r       <= '0;
      alloc_head_r     <= '0;
      alloc_tail_r     <= '0;
      onu_first_kept_r <= '0;
      onu_previous_r   <= '0;
      ring_empty_r     <= 1'b1;
      ring_head_r      <= '0;
      ring_tail_r      <= '0;
    end else begin

      // Insert at the tail
      if (insert) begin
        linked_r[link_index(i_insert_alloc)] <= 1'b1;
        poll_r[link_index(i_insert_alloc)]   <= i_insert_poll;
        alloc_tail_r[onu_index(insert_onu)]  <= i_insert_alloc;
        if (insert_new_onu) begin
          alloc_head_r[onu_index(insert_onu)] <= i_insert_alloc;
          in_ring_r[onu_index(insert_onu)]    <= 1'b1;
          ring_tail_r                         <= insert_onu;
          if (ring_empty_r) begin
            ring_head_r  <= insert_onu;
            ring_empty_r <= 1'b0;
          end else begin
            onu_next_r[onu_index(ring_tail_r)] <= insert_onu;
          end
        end
      end

      // Poll served
      if (i_poll_clear) begin
        poll_r[link_index(i_poll_clear_alloc)] <= 1'b0;
      end

      // Decision
      if (i_decision_valid && i_decision_unlink) begin
        linked_r[link_index(decision.alloc)] <= 1'b0;
        poll_r[link_index(decision.alloc)]   <= 1'b0;
        if (!decision_onu_kept && !decision.onu_last) begin
          alloc_head_r[onu_index(decision.onu)] <= decision.next;
        end
        if (decision_onu_kept && decision.onu_last) begin
          alloc_tail_r[onu_index(decision.onu)] <= last_kept_alloc_r;
        end
      end

      if (i_decision_valid && decision.onu_last) begin
        if (!decision_kept_after) begin
          in_ring_r[onu_index(decision.onu)] <= 1'b0;
          if (!decision_ring_kept) begin
            if (decision.last) begin
              ring_empty_r <= 1'b1;
            end else begin
              ring_head_r <= onu_next_r[onu_index(decision.onu)];
            end
          end else if (decision.last) begin
            ring_tail_r <= last_kept_onu_r;
          end else begin
            onu_next_r[onu_index(last_kept_onu_r)] <= onu_next_r[onu_index(decision.onu)];
          end
        end else begin
          onu_first_kept_r[onu_index(decision.onu)] <= !decision_ring_kept;
          onu_previous_r[onu_index(decision.onu)]   <= last_kept_onu_r;
        end
      end

      // Head advances by one ONU
      if (advance) begin
        onu_next_r[onu_index(ring_tail_r)] <= ring_head_r;
        ring_tail_r                        <= ring_head_r;
        ring_head_r                        <= onu_next_r[onu_index(ring_head_r)];
      end

      // Rotation to the first allocation left out
      if (rotate_r) begin
        if (!kept_read_data.first) begin
          alloc_head_r[onu_index(rotate_onu)] <= rotate_alloc_r;
          alloc_tail_r[onu_index(rotate_onu)] <= kept_read_data.previous;
        end
        if (!onu_first_kept_r[onu_index(rotate_onu)]) begin
          onu_next_r[onu_index(ring_tail_r)] <= ring_head_r;
          ring_head_r                        <= rotate_onu;
          ring_tail_r                        <= onu_previous_r[onu_index(rotate_onu)];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_link_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_insert_valid, i_decision_valid, i_rotation_valid || rotate_r, i_walk_begin}
  ))
  else $error("gdb_ingress_lists: insert, decision, rotation and walk start met");

  a_no_insert_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking_r |-> !i_insert_valid)
  else $error("gdb_ingress_lists: insert during a walk");

  a_begin_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_begin |-> !walking_r)
  else $error("gdb_ingress_lists: walk started while one runs");

  a_walk_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> linked_r[link_index(
      issue_alloc
  )])
  else $error("gdb_ingress_lists: walk reached unlinked allocation %0d", issue_alloc);

  a_ring_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_empty_r == (in_ring_r == '0))
  else $error("gdb_ingress_lists: ring empty flag disagrees with the ONU bits");

  a_poll_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (poll_r & ~linked_r) == '0)
  else $error("gdb_ingress_lists: poll mark on an unlinked allocation");

  // The list keeps the ONU each allocation was walked under and uses that
  a_rotation_onu_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rotate_r |-> (rotate_onu == rotate_named_onu_r))
  else
    $error(
        "gdb_ingress_lists: rotation names ONU %0d, list holds %0d", rotate_named_onu_r, rotate_onu
    );

  a_rotation_onu_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotate_r |-> in_ring_r[onu_index(
      rotate_onu
  )])
  else $error("gdb_ingress_lists: rotation to an ONU outside the ring");
`endif

endmodule
