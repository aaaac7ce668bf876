// =============================================================================
// gdb_ingress_lists.sv : two-level circular active list of one port
// =============================================================================

module gdb_ingress_lists
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    parameter  int unsigned ONUS    = ONUS_PER_PORT,
    parameter  int unsigned PORT    = 0,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1,
    localparam int unsigned ONU_IW  = (ONUS > 1) ? $clog2(ONUS) : 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_sleep_occupancy,
    input  logic                      i_init_write,
    input  logic        [INDEX_W-1:0] i_init_index,
    input  logic                      i_insert_valid,
    input  logic                      i_insert_rebuild,
    input  logic        [ALLOC_W-1:0] i_insert_alloc,
    input  logic        [  ONU_W-1:0] i_insert_onu,
    input  logic                      i_insert_poll,
    input  logic                      i_poll_clear,
    input  logic        [ALLOC_W-1:0] i_poll_clear_alloc,
    input  logic                      i_walk_begin,
    output logic                      o_ring_empty,
    output logic                      o_walking,
    output logic                      o_walk_read,
    output logic        [ALLOC_W-1:0] o_walk_read_alloc,
    output logic                      o_walk_meta_valid,
    output walk_meta_t                o_walk_meta,
    input  logic                      i_decision_valid,
    input  walk_meta_t                i_decision_meta,
    input  logic                      i_decision_unlink,
    input  logic                      i_rotation_valid,
    input  logic                      i_rotation_left_out,
    input  logic        [  ONU_W-1:0] i_rotation_onu,
    input  logic        [ALLOC_W-1:0] i_rotation_alloc,
    output logic                      o_rotation_busy,
    input  logic                      i_rebuild_running,
    output logic                      o_rebuild_start,
    output logic        [ ALLOCS-1:0] o_linked,
    output logic        [ ALLOCS-1:0] o_poll,
    input  logic                      i_slot_start,
    input  inject_t                   i_inject,
    output ram_report_t               o_link_report,
    output ram_report_t               o_kept_report
);

  localparam int unsigned LINK_W = ALLOC_W;
  localparam int unsigned KEPT_W = $bits(kept_entry_t);
  localparam int unsigned LINK_CODE_W = code_width(1'b1, LINK_W, LINK_W);
  localparam int unsigned KEPT_CODE_W = code_width(1'b1, KEPT_W, KEPT_W);
  localparam bit LINK_CODED = ALLOCS * LINK_W > RAM_FLOP_MAX_BITS;
  localparam bit KEPT_CODED = ALLOCS * KEPT_W > RAM_FLOP_MAX_BITS;

  // ===========================================================================
  // State
  // ===========================================================================

  logic        [     ALLOCS-1:0]              linked_r;
  logic        [     ALLOCS-1:0]              poll_r;
  logic        [       ONUS-1:0]              in_ring_r;
  logic        [       ONUS-1:0][  ONU_W-1:0] onu_next_r;
  logic        [       ONUS-1:0][ALLOC_W-1:0] alloc_head_r;
  logic        [       ONUS-1:0][ALLOC_W-1:0] alloc_tail_r;
  logic        [       ONUS-1:0]              onu_first_kept_r;
  logic        [       ONUS-1:0][  ONU_W-1:0] onu_previous_r;
  logic                                       ring_empty_r;
  logic        [      ONU_W-1:0]              ring_head_r;
  logic        [      ONU_W-1:0]              ring_tail_r;

  // Walk
  logic                                       walking_r;
  logic                                       issued_r;
  logic        [    ALLOC_W-1:0]              issued_alloc_r;
  logic        [      ONU_W-1:0]              issued_onu_r;
  logic                                       issued_first_r;
  logic                                       issued_onu_last_r;
  logic                                       issued_last_r;
  logic                                       jump_r;
  logic        [    ALLOC_W-1:0]              jump_alloc_r;
  logic        [      ONU_W-1:0]              jump_onu_r;

  // Decisions
  logic                                       onu_kept_r;
  logic        [    ALLOC_W-1:0]              last_kept_alloc_r;
  logic                                       ring_kept_r;
  logic        [      ONU_W-1:0]              last_kept_onu_r;
  logic                                       head_removed_r;

  // Rotation
  logic                                       rotate_r;
  logic        [    ALLOC_W-1:0]              rotate_alloc_r;
  logic        [      ONU_W-1:0]              rotate_named_onu_r;

  // RAM ports
  logic        [    ALLOC_W-1:0]              next_read_data;
  logic                                       link_corrected;
  logic                                       link_uncorrectable;
  logic        [LINK_CODE_W-1:0]              link_code;
  logic                                       kept_corrected;
  logic                                       kept_uncorrectable;
  logic        [KEPT_CODE_W-1:0]              kept_code;
  logic                                       rebuild_request_r;
  logic                                       rotation_void_r;
  logic                                       link_cut;
  logic                                       kept_bad;
  logic                                       next_write;
  logic        [    ALLOC_W-1:0]              next_write_alloc;
  logic        [    ALLOC_W-1:0]              next_write_data;
  logic                                       kept_write;
  kept_entry_t                                kept_write_data;
  kept_entry_t                                kept_read_data;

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

  // An uncorrectable link of an entry that is not its ONU's last ends the
  // walk at that entry, and the lists are rebuilt after its decision.
  assign link_cut = issued_r && !issued_onu_last_r && link_uncorrectable;
  assign issue    = (i_walk_begin && !ring_empty_r) || (walking_r && !link_cut);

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
  assign o_walk_meta.onu_last  = issued_onu_last_r || link_cut;
  assign o_walk_meta.last      = issued_last_r || link_cut;
  assign o_walk_meta.cut       = link_cut;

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
  // The first kept entry of an ONU has no previous allocation, and the
  // register holding it has no reset, so 0 is written to keep the stored
  // check bits defined for the scrub.
  assign kept_write_data.previous = decision_onu_kept ? last_kept_alloc_r : '0;
  assign kept_write_data.onu      = decision.onu;

  // ===========================================================================
  // Rotation
  // ===========================================================================

  logic rotation_apply;
  logic rotate_start;
  logic advance;
  logic rotate_apply;

  // The rotation of a solve whose walk was cut, and any rotation during a
  // rebuild, describes lists that are gone, so it is taken and dropped.
  assign rotation_apply = i_rotation_valid && !rotation_void_r && !i_rebuild_running;
  assign rotate_start = rotation_apply && i_rotation_left_out && linked_r[link_index(
      i_rotation_alloc
  )];
  // The head advances past the old head ONU only when that ONU stayed
  assign advance      = rotation_apply && !rotate_start && !ring_empty_r
                        && (ring_head_r != ring_tail_r) && !head_removed_r;

  // A kept entry that reads uncorrectable drops the rotation and rebuilds
  assign kept_bad = rotate_r && kept_uncorrectable;
  assign rotate_apply = rotate_r && !kept_uncorrectable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuild_request_r <= 1'b0;
      rotation_void_r   <= 1'b0;
    end else begin
      rebuild_request_r <= i_decision_valid && decision.cut;
      if (i_decision_valid && decision.cut) begin
        rotation_void_r <= 1'b1;
      end else if (i_walk_begin || i_rotation_valid) begin
        rotation_void_r <= 1'b0;
      end
    end
  end

  assign o_rebuild_start = rebuild_request_r || kept_bad;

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

  assign insert = i_insert_valid && (i_insert_rebuild || !linked_r[link_index(i_insert_alloc)]);
  assign insert_onu = i_insert_onu;
  assign insert_new_onu = !in_ring_r[onu_index(insert_onu)];
  assign rotate_onu = kept_read_data.onu;

  // Inserts, decisions and rotations never meet, so the address and data
  // are chosen by the early decision and rotation flags, and only the write
  // enable waits for the insert's demand test.
  logic insert_write;
  logic unlink_write;
  logic rotate_write;

  assign insert_write = insert && !insert_new_onu;
  // A removed tail also writes its predecessor's link. That link is not
  // used, but the word is then written by every unlink with a kept
  // predecessor.
  assign unlink_write = i_decision_valid && i_decision_unlink && decision_onu_kept;
  assign rotate_write = rotate_apply && !kept_read_data.first;
  assign next_write = insert_write || unlink_write || rotate_write;

  always_comb begin
    if (i_init_write) begin
      next_write_alloc = ALLOC_W'(i_init_index);
      next_write_data  = '0;
    end else if (i_decision_valid) begin
      // The link of an entry that ends the walk read uncorrectable, so it is
      // not passed on
      next_write_alloc = last_kept_alloc_r;
      next_write_data  = decision.cut ? '0 : decision.next;
    end else if (rotate_r) begin
      next_write_alloc = alloc_tail_r[onu_index(rotate_onu)];
      next_write_data  = alloc_head_r[onu_index(rotate_onu)];
    end else begin
      next_write_alloc = alloc_tail_r[onu_index(insert_onu)];
      next_write_data  = i_insert_alloc;
    end
  end

  // Link RAM
  logic                   link_port_write;
  logic [    INDEX_W-1:0] link_port_addr;
  logic [    ALLOC_W-1:0] link_port_data;
  logic                   link_scrub_read;
  logic [    INDEX_W-1:0] link_scrub_addr;
  logic                   link_scrub_write;
  logic [    INDEX_W-1:0] link_scrub_write_addr;
  logic [    ALLOC_W-1:0] link_scrub_data;
  logic                   link_scrub_raw;
  logic [LINK_CODE_W-1:0] link_scrub_code;
  logic                   link_scrub_corrected;
  logic                   link_scrub_uncorrectable;
  logic [    INDEX_W-1:0] link_scrub_counted_addr;
  logic                   link_datapath_write;

  assign link_datapath_write = next_write || i_init_write;
  assign link_port_write = link_datapath_write || link_scrub_write;
  assign link_port_addr = link_datapath_write ? link_index(
      next_write_alloc
  ) : link_scrub_write_addr;
  assign link_port_data = link_datapath_write ? next_write_data : link_scrub_data;

  gdb_ram_1r1w #(
      .DEPTH       (ALLOCS),
      .WIDTH       (LINK_W),
      .SECDED      (1'b1),
      .LANE_W      (LINK_W),
      .DECODE_STAGE(1'b0),
      .WRITE_STAGE (1'b0)
  ) u_next_ram (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep             (i_sleep_occupancy),
      .i_read              (issue || link_scrub_read),
      .i_read_addr         (issue ? link_index(issue_alloc) : link_scrub_addr),
      .o_read_data         (next_read_data),
      .o_read_corrected    (link_corrected),
      .o_read_uncorrectable(link_uncorrectable),
      .o_read_code         (link_code),
      .i_write             (link_port_write),
      .i_write_addr        (link_port_addr),
      .i_write_data        (link_port_data),
      .i_write_raw         (!link_datapath_write && link_scrub_raw),
      .i_write_code        (link_scrub_code)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Neither RAM has a write stage, so the word as the scrub read it is not used
  logic        [ALLOC_W-1:0] unused_link_before;
  logic                      unused_link_before_corrected;
  logic                      unused_link_before_uncorrectable;
  kept_entry_t               unused_kept_before;
  logic                      unused_kept_before_corrected;
  logic                      unused_kept_before_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  gdb_ingress_scrub #(
      .DEPTH (ALLOCS),
      .WIDTH (LINK_W),
      .CODE_W(LINK_CODE_W),
      .CODED (LINK_CODED),
      .STAGED(1'b0)
  ) u_link_scrub (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slot_start(i_slot_start),
      .i_inject_valid(i_inject.valid && (i_inject.ram == RAM_INSTANCE_W'(INSTANCE_LINK + PORT))),
      .i_inject_addr(INDEX_W'(i_inject.word)),
      .i_inject_first(i_inject.first),
      .i_inject_second(i_inject.second),
      .i_inject_two(i_inject.two),
      .i_read_busy(issue),
      .i_read_addr(link_index(issue_alloc)),
      .i_write_busy(link_datapath_write),
      .i_land_valid(link_datapath_write),
      .i_land_addr(link_index(next_write_alloc)),
      .i_land_read(1'b0),
      .o_read(link_scrub_read),
      .o_read_addr(link_scrub_addr),
      .i_read_data(next_read_data),
      .i_read_corrected(link_corrected),
      .i_read_uncorrectable(link_uncorrectable),
      .i_read_code(link_code),
      .o_write(link_scrub_write),
      .o_write_addr(link_scrub_write_addr),
      .o_write_data(link_scrub_data),
      .o_write_raw(link_scrub_raw),
      .o_write_code(link_scrub_code),
      .o_corrected(link_scrub_corrected),
      .o_uncorrectable(link_scrub_uncorrectable),
      .o_counted_addr(link_scrub_counted_addr),
      .o_scrub_write(o_link_report.scrub_write),
      .o_inject_done(o_link_report.inject_done),
      .o_before_data(unused_link_before),
      .o_before_corrected(unused_link_before_corrected),
      .o_before_uncorrectable(unused_link_before_uncorrectable)
  );

  // Kept entry RAM
  logic                          kept_datapath_write;
  logic                          kept_port_write;
  logic        [    INDEX_W-1:0] kept_port_addr;
  kept_entry_t                   kept_port_data;
  logic                          kept_scrub_read;
  logic        [    INDEX_W-1:0] kept_scrub_addr;
  logic                          kept_scrub_write;
  logic        [    INDEX_W-1:0] kept_scrub_write_addr;
  kept_entry_t                   kept_scrub_data;
  logic                          kept_scrub_raw;
  logic        [KEPT_CODE_W-1:0] kept_scrub_code;
  logic                          kept_scrub_corrected;
  logic                          kept_scrub_uncorrectable;
  logic        [    INDEX_W-1:0] kept_scrub_counted_addr;
  logic        [    INDEX_W-1:0] kept_write_index;

  assign kept_datapath_write = kept_write || i_init_write;
  assign kept_write_index    = i_init_write ? i_init_index : link_index(decision.alloc);
  assign kept_port_write     = kept_datapath_write || kept_scrub_write;
  assign kept_port_addr      = kept_datapath_write ? kept_write_index : kept_scrub_write_addr;
  assign kept_port_data      = i_init_write ? '0 : (kept_write ? kept_write_data : kept_scrub_data);

  gdb_ram_1r1w #(
      .DEPTH       (ALLOCS),
      .WIDTH       (KEPT_W),
      .SECDED      (1'b1),
      .LANE_W      (KEPT_W),
      .DECODE_STAGE(1'b0),
      .WRITE_STAGE (1'b0)
  ) u_kept_ram (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep             (i_sleep_occupancy),
      .i_read              (rotate_start || kept_scrub_read),
      .i_read_addr         (rotate_start ? link_index(i_rotation_alloc) : kept_scrub_addr),
      .o_read_data         (kept_read_data),
      .o_read_corrected    (kept_corrected),
      .o_read_uncorrectable(kept_uncorrectable),
      .o_read_code         (kept_code),
      .i_write             (kept_port_write),
      .i_write_addr        (kept_port_addr),
      .i_write_data        (kept_port_data),
      .i_write_raw         (!kept_datapath_write && kept_scrub_raw),
      .i_write_code        (kept_scrub_code)
  );

  gdb_ingress_scrub #(
      .DEPTH (ALLOCS),
      .WIDTH (KEPT_W),
      .CODE_W(KEPT_CODE_W),
      .CODED (KEPT_CODED),
      .STAGED(1'b0)
  ) u_kept_scrub (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slot_start(i_slot_start),
      .i_inject_valid(i_inject.valid && (i_inject.ram == RAM_INSTANCE_W'(INSTANCE_KEPT + PORT))),
      .i_inject_addr(INDEX_W'(i_inject.word)),
      .i_inject_first(i_inject.first),
      .i_inject_second(i_inject.second),
      .i_inject_two(i_inject.two),
      .i_read_busy(rotate_start),
      .i_read_addr(link_index(i_rotation_alloc)),
      .i_write_busy(kept_datapath_write),
      .i_land_valid(kept_datapath_write),
      .i_land_addr(kept_write_index),
      .i_land_read(1'b0),
      .o_read(kept_scrub_read),
      .o_read_addr(kept_scrub_addr),
      .i_read_data(kept_read_data),
      .i_read_corrected(kept_corrected),
      .i_read_uncorrectable(kept_uncorrectable),
      .i_read_code(kept_code),
      .o_write(kept_scrub_write),
      .o_write_addr(kept_scrub_write_addr),
      .o_write_data(kept_scrub_data),
      .o_write_raw(kept_scrub_raw),
      .o_write_code(kept_scrub_code),
      .o_corrected(kept_scrub_corrected),
      .o_uncorrectable(kept_scrub_uncorrectable),
      .o_counted_addr(kept_scrub_counted_addr),
      .o_scrub_write(o_kept_report.scrub_write),
      .o_inject_done(o_kept_report.inject_done),
      .o_before_data(unused_kept_before),
      .o_before_corrected(unused_kept_before_corrected),
      .o_before_uncorrectable(unused_kept_before_uncorrectable)
  );

  // Error reports. The link of an ONU's last entry is not used, so it is
  // not counted. A scrub read takes only cycles without a walk or rotation
  // read.
  logic link_counted;

  assign link_counted = issued_r && !issued_onu_last_r;

  always_comb begin
    o_link_report.corrected     = link_scrub_corrected;
    o_link_report.uncorrectable = link_scrub_uncorrectable;
    o_link_report.word          = ERROR_WORD_W'(link_scrub_counted_addr);
    if (link_counted) begin
      o_link_report.corrected     = link_corrected;
      o_link_report.uncorrectable = link_uncorrectable;
      o_link_report.word          = ERROR_WORD_W'(issued_alloc_r);
    end
    o_kept_report.corrected     = kept_scrub_corrected;
    o_kept_report.uncorrectable = kept_scrub_uncorrectable;
    o_kept_report.word          = ERROR_WORD_W'(kept_scrub_counted_addr);
    if (rotate_r) begin
      o_kept_report.corrected     = kept_corrected;
      o_kept_report.uncorrectable = kept_uncorrectable;
      o_kept_report.word          = ERROR_WORD_W'(rotate_alloc_r);
    end
  end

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
        if (!i_insert_rebuild) begin
          poll_r[link_index(i_insert_alloc)] <= i_insert_poll;
        end
        alloc_tail_r[onu_index(insert_onu)] <= i_insert_alloc;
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
        if (decision_onu_kept && decision.onu_last && !decision.cut) begin
          alloc_tail_r[onu_index(decision.onu)] <= last_kept_alloc_r;
        end
      end

      if (i_decision_valid && decision.onu_last && !decision.cut) begin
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
      if (rotate_apply) begin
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

      // A rebuild first empties the ring and every ONU list
      if (o_rebuild_start) begin
        in_ring_r    <= '0;
        ring_empty_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_link_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_insert_valid, i_decision_valid, rotation_apply || rotate_r, i_walk_begin}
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
                   rotate_apply |-> (rotate_onu == rotate_named_onu_r))
  else
    $error(
        "gdb_ingress_lists: rotation names ONU %0d, list holds %0d", rotate_named_onu_r, rotate_onu
    );

  a_rotation_onu_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotate_apply |-> in_ring_r[onu_index(
      rotate_onu
  )])
  else $error("gdb_ingress_lists: rotation to an ONU outside the ring");
  a_rebuild_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rebuild_start |-> !walking_r && !issued_r && !i_insert_valid)
  else $error("gdb_ingress_lists: rebuild started while the lists are in use");
`endif

endmodule
