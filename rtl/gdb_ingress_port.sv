// =============================================================================
// gdb_ingress_port.sv : reports, polls, walk and write-back of one port
// =============================================================================

module gdb_ingress_port
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
#(
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    parameter  int unsigned ONUS    = ONUS_PER_PORT,
    parameter  int unsigned PORT    = 0,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_init_write,
    input  logic           [INDEX_W-1:0] i_init_index,
    input  logic                         i_sleep_occupancy,
    /* verilator lint_off UNUSEDSIGNAL */
    // The port reads the strobes, the count and the poll and staleness fields
    input  frame_status_t                i_frame_status,
    input  port_cfg_t                    i_port_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_busy,
    input  logic           [ ALLOCS-1:0] i_alloc_enable,
    input  logic           [ ALLOCS-1:0] i_alloc_assured,
    input  logic                         i_bank_swap,
    input  logic                         i_push_valid,
    input  ingress_word_t                i_push_word,
    output logic                         o_push_ready,
    input  logic                         i_sla_copy_valid,
    input  logic           [ALLOC_W-1:0] i_sla_copy_alloc,
    input  logic                         i_sla_copy_reporting,
    input  logic           [  ONU_W-1:0] i_sla_copy_onu,
    input  logic                         i_walk_start,
    output logic                         o_walk_valid,
    output walk_entry_t                  o_walk_entry,
    output logic                         o_walk_empty,
    output logic                         o_cut_applied,
    input  logic                         i_decision_valid,
    input  walk_decision_t               i_decision,
    input  logic                         i_writeback_valid,
    input  writeback_t                   i_writeback,
    input  logic                         i_rotation_valid,
    input  logic                         i_rotation_left_out,
    input  logic           [  ONU_W-1:0] i_rotation_onu,
    input  logic           [ALLOC_W-1:0] i_rotation_alloc,
    output logic                         o_rotation_ready,
    input  logic                         i_host_read_valid,
    input  logic           [ALLOC_W-1:0] i_host_read_alloc,
    input  logic                         i_host_read_word,
    output logic                         o_host_read_done,
    output logic           [       31:0] o_host_read_data,
    output logic                         o_host_read_error,
    output logic                         o_written_valid,
    output logic           [  ONU_W-1:0] o_written_onu,
    output logic           [  OCC_W-1:0] o_written_occupancy,
    output logic                         o_report_malformed,
    output logic                         o_walk_active,
    output logic                         o_active,
    output logic                         o_ram_active,
    input  logic                         i_slot_start,
    input  inject_t                      i_inject,
    output ram_report_t                  o_demand_report,
    output ram_report_t                  o_flight_report,
    output ram_report_t                  o_link_report,
    output ram_report_t                  o_kept_report
);

  localparam int unsigned COUNT_W = $clog2(INGRESS_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    OP_REPORT     = 2'd0,
    OP_ACTIVATION = 2'd1,
    OP_POLL       = 2'd2,
    OP_WRITEBACK  = 2'd3
  } op_e;

  // Walk entry with what its decision needs
  typedef struct packed {
    walk_meta_t       meta;
    logic             stale;
    logic [SFC_W-1:0] stamp;
    logic [TAG_W-1:0] tag;
  } pending_t;

  function automatic logic [INDEX_W-1:0] alloc_index(logic [ALLOC_W-1:0] alloc);
    return INDEX_W'(alloc);
  endfunction

  // ===========================================================================
  // Ingress FIFO
  // ===========================================================================

  logic                        fifo_valid;
  logic                        fifo_pop;
  ingress_word_t               fifo_word;
  logic          [COUNT_W-1:0] fifo_count;

  gdb_fifo #(
      .WIDTH($bits(ingress_word_t)),
      .DEPTH(INGRESS_FIFO_DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (i_push_word),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_word),
      .o_count     (fifo_count)
  );

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // Enable and assured bits come from the active bank, the reporting bit
  // from the copy stream.
  logic [ALLOCS-1:0] reporting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reporting_r <= '0;
    end else if (i_sla_copy_valid) begin
      reporting_r[alloc_index(i_sla_copy_alloc)] <= i_sla_copy_reporting;
    end
  end

  // ===========================================================================
  // Freeze and ordering
  // ===========================================================================

  // Counters of FIFO words that came before the cutoff and before the sweep
  // put the reports, the sweep and the walk in acceptance order.
  logic               frozen_r;
  logic               busy_seen_r;
  logic [COUNT_W-1:0] cut_ahead_r;
  logic [  SFC_W-1:0] cut_count_r;
  logic               sweep_pending_r;
  logic [COUNT_W-1:0] sweep_ahead_r;
  logic [  SFC_W-1:0] sweep_count_r;
  logic               sweep_pre_cut_r;
  logic               freeze_end;
  logic               sweep_running;
  logic               sweep_start;
  logic               rebuild_start;
  logic               rebuild_running;
  logic               rebuild_insert_r;
  logic               rebuild_active;
  logic [COUNT_W-1:0] words_before;

  assign words_before = fifo_count - COUNT_W'(fifo_pop);
  assign freeze_end   = frozen_r && busy_seen_r && !i_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r        <= 1'b0;
      busy_seen_r     <= 1'b0;
      cut_ahead_r     <= '0;
      cut_count_r     <= '0;
      sweep_pending_r <= 1'b0;
      sweep_ahead_r   <= '0;
      sweep_count_r   <= '0;
      sweep_pre_cut_r <= 1'b0;
    end else begin

      // Freeze from the cutoff until the solver's busy falls
      if (i_frame_status.cutoff) begin
        frozen_r        <= 1'b1;
        busy_seen_r     <= i_busy;
        cut_ahead_r     <= words_before;
        cut_count_r     <= i_frame_status.count;
        sweep_pre_cut_r <= sweep_pending_r;
      end else begin
        if (frozen_r && i_busy) begin
          busy_seen_r <= 1'b1;
        end
        if (freeze_end) begin
          frozen_r    <= 1'b0;
          busy_seen_r <= 1'b0;
        end
        if (fifo_pop && (cut_ahead_r != '0)) begin
          cut_ahead_r <= cut_ahead_r - 1'b1;
        end
      end

      // Sweep of each frame start, after the words accepted before it
      if (i_frame_status.frame_start) begin
        sweep_pending_r <= 1'b1;
        sweep_ahead_r   <= words_before;
        sweep_count_r   <= i_frame_status.count;
        sweep_pre_cut_r <= 1'b0;
      end else begin
        if (sweep_start) begin
          sweep_pending_r <= 1'b0;
        end
        if (fifo_pop && (sweep_ahead_r != '0)) begin
          sweep_ahead_r <= sweep_ahead_r - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Poll sweep
  // ===========================================================================

  logic               sweep_link;
  logic [INDEX_W-1:0] sweep_alloc;
  logic [ ALLOCS-1:0] linked;
  logic               unlink;

  // Copy wait of a bank swap
  logic               copy_wait_r;
  logic               copy_last;
  logic               copy_hold;

  assign copy_last = i_sla_copy_valid && (i_sla_copy_alloc == ALLOC_W'(ALLOCS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_wait_r <= 1'b0;
    end else if (i_bank_swap) begin
      copy_wait_r <= 1'b1;
    end else if (copy_last) begin
      copy_wait_r <= 1'b0;
    end
  end

  // No word leaves the FIFO and the sweep neither starts nor visits from the
  // swap pulse through the last SLA copy word, so every word and poll link
  // after the swap takes the ONU and reporting bit of the new bank. The
  // sweep also needs the pulse cycle held, whose bits its registered masks
  // and summary lack.
  assign copy_hold = i_bank_swap || copy_wait_r;
  assign sweep_start = sweep_pending_r && (sweep_ahead_r == '0) && !sweep_running
                       && (!frozen_r || sweep_pre_cut_r) && !i_frame_status.frame_start
                       && !copy_hold && !rebuild_active;

  // Rotation, registered before the list takes it
  logic               rotation_busy;
  logic               rotation_pending_r;
  logic               rotation_left_out_r;
  logic [  ONU_W-1:0] rotation_onu_r;
  logic [ALLOC_W-1:0] rotation_alloc_r;

  // ===========================================================================
  // Stage A: select, check and read
  // ===========================================================================

  logic               pop_allowed;
  logic               a_valid;
  op_e                a_op;
  logic [ALLOC_W-1:0] a_alloc;
  logic               a_malformed;
  logic               a_dropped;
  logic               a_proceed;
  logic               host_take;
  logic               walk_read;
  logic [ALLOC_W-1:0] walk_read_alloc;

  assign pop_allowed = fifo_valid && !i_writeback_valid && !sweep_running && !copy_hold
                       && !rotation_pending_r && !rotation_busy
                       && !(sweep_pending_r && (sweep_ahead_r == '0))
                       && (!frozen_r || (cut_ahead_r != '0)) && !rebuild_active;
  assign fifo_pop = pop_allowed;

  always_comb begin
    a_valid = 1'b1;
    a_op    = OP_REPORT;
    a_alloc = fifo_word.report.alloc;
    if (i_writeback_valid) begin
      a_op    = OP_WRITEBACK;
      a_alloc = i_writeback.alloc;
    end else if (sweep_running) begin
      a_valid = sweep_link;
      a_op    = OP_POLL;
      a_alloc = ALLOC_W'(sweep_alloc);
    end else if (fifo_pop) begin
      a_op = (fifo_word.kind == WORD_ACTIVATION) ? OP_ACTIVATION : OP_REPORT;
    end else begin
      a_valid = 1'b0;
    end
  end

  assign a_malformed = a_valid && (a_op == OP_REPORT)
                       && ((fifo_word.report.reserved != '0) || (32'(a_alloc) >= ALLOCS));
  always_comb begin
    a_dropped = 1'b0;
    if (a_op == OP_REPORT) begin
      a_dropped = !i_alloc_enable[alloc_index(a_alloc)];
    end else if (a_op == OP_ACTIVATION) begin
      a_dropped = (32'(a_alloc) >= ALLOCS) || !i_alloc_enable[alloc_index(a_alloc)] ||
          reporting_r[alloc_index(a_alloc)];
    end
  end
  assign a_proceed = a_valid && !a_malformed && !a_dropped;

  assign o_report_malformed = a_malformed;

  // ===========================================================================
  // Occupancy RAMs
  // ===========================================================================

  // A report uses the flight entry and a write-back the demand entry, so
  // each reads only the RAM it uses.
  logic                        demand_read;
  logic                        flight_read;
  logic          [ALLOC_W-1:0] occupancy_read_alloc;
  demand_entry_t               demand_read_data;
  flight_entry_t               flight_read_data;
  logic                        demand_bad;
  logic                        flight_bad;
  logic          [  ONU_W-1:0] onu_read_data;
  logic                        rebuild_visit;
  logic                        landing;

  assign demand_read = walk_read || host_take || (a_proceed && (a_op == OP_WRITEBACK));
  assign flight_read = walk_read || host_take || (a_proceed && (a_op == OP_REPORT));

  always_comb begin
    if (walk_read) begin
      occupancy_read_alloc = walk_read_alloc;
    end else if (a_proceed) begin
      occupancy_read_alloc = a_alloc;
    end else begin
      occupancy_read_alloc = i_host_read_alloc;
    end
  end

  // ONU of each allocation, from the configuration copy
  gdb_ram_1r1w #(
      .DEPTH(ALLOCS),
      .WIDTH(ONU_W)
  ) u_onu_ram (
      .i_clk       (i_clk),
      .i_sleep     (i_sleep_occupancy),
      .i_read      ((a_proceed && (a_op != OP_WRITEBACK)) || rebuild_visit),
      .i_read_addr (rebuild_visit ? sweep_alloc : alloc_index(a_alloc)),
      .o_read_data (onu_read_data),
      .i_write     (i_sla_copy_valid || i_init_write),
      .i_write_addr(i_init_write ? i_init_index : alloc_index(i_sla_copy_alloc)),
      .i_write_data(i_init_write ? '0 : i_sla_copy_onu)
  );

  // ===========================================================================
  // Stage B: write and link
  // ===========================================================================

  logic               b_valid_r;
  op_e                b_op_r;
  logic [ALLOC_W-1:0] b_alloc_r;
  logic [  OCC_W-1:0] b_occupancy_r;
  logic [  TAG_W-1:0] b_rx_tag_r;
  logic [  SFC_W-1:0] b_stamp_r;
  logic [ WORD_W-1:0] b_words_r;
  logic [  TAG_W-1:0] b_tag_r;
  logic               b_poll_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_proceed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_proceed) begin
      b_op_r        <= a_op;
      b_alloc_r     <= a_alloc;
      b_occupancy_r <= fifo_word.report.occupancy;
      b_rx_tag_r    <= fifo_word.report.rx_tag;
      b_stamp_r     <= fifo_word.stamp;
      b_words_r     <= i_writeback.words;
      b_tag_r       <= i_writeback.tag;
      b_poll_done_r <= i_writeback.poll_done;
    end
  end

  logic report_nonzero;

  logic b_report;
  logic b_writeback;
  logic b_fresh;
  logic b_insert;

  assign b_report = b_valid_r && (b_op_r == OP_REPORT);
  assign b_writeback = b_valid_r && (b_op_r == OP_WRITEBACK);
  assign b_fresh = !linked[alloc_index(b_alloc_r)];
  assign b_insert = b_valid_r && b_fresh
                    && ((b_op_r == OP_ACTIVATION) || (b_op_r == OP_POLL)
                        || ((b_op_r == OP_REPORT) && report_nonzero));

  assign o_written_valid = b_report && reporting_r[alloc_index(b_alloc_r)];
  assign o_written_onu = onu_read_data;
  assign o_written_occupancy = b_occupancy_r;

  // ===========================================================================
  // Walk
  // ===========================================================================

  logic                     cut_ready;
  logic                     cut_applied_r;
  logic                     cut_applied;
  logic                     walk_request_r;
  logic                     walk_active_r;
  logic                     walk_begin;
  logic                     ring_empty;
  logic                     empty_r        [               2];
  logic                     meta_valid;
  walk_meta_t               meta;
  logic        [ SFC_W-1:0] age;
  logic                     stale;
  logic        [ALLOCS-1:0] poll;
  logic                     entry_valid_r;
  pending_t                 entry_r;
  walk_entry_t              walk_entry_r;
  logic                     pending_valid_r[DECISION_LATENCY];
  pending_t                 pending_r      [DECISION_LATENCY];
  pending_t                 decided;
  logic                     walking;

  // Words and sweep before the cutoff applied. The terms are flops only, to
  // keep the list's error decode off the solver's start path, so the first
  // cycle of a rebuild is left out. A rebuild starts only after a walk, never
  // before the level rises (a_rebuild_after_cut).
  assign cut_ready = frozen_r && (cut_ahead_r == '0) && !sweep_running
                     && !(sweep_pending_r && sweep_pre_cut_r) && !b_valid_r && !rebuild_running
                     && !rebuild_insert_r;

  // Held until the freeze ends, so a later rebuild or write-back word does
  // not drop it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_applied_r <= 1'b0;
    end else if (i_frame_status.cutoff || freeze_end) begin
      cut_applied_r <= 1'b0;
    end else if (cut_ready) begin
      cut_applied_r <= 1'b1;
    end
  end

  assign cut_applied   = cut_applied_r || cut_ready;
  assign o_cut_applied = cut_applied;
  assign walk_begin    = walk_request_r && cut_applied && !walk_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_request_r <= 1'b0;
      walk_active_r  <= 1'b0;
      empty_r        <= '{default: 1'b0};
    end else begin
      if (i_walk_start) begin
        walk_request_r <= 1'b1;
      end else if (walk_begin) begin
        walk_request_r <= 1'b0;
      end
      if (walk_begin && !ring_empty) begin
        walk_active_r <= 1'b1;
      end else if (i_decision_valid && decided.meta.last) begin
        walk_active_r <= 1'b0;
      end
      empty_r[0] <= walk_begin && ring_empty;
      empty_r[1] <= empty_r[0];
    end
  end

  assign age   = cut_count_r - demand_read_data.stamp;
  assign stale = (age > SFC_W'(i_port_cfg.stale_frames));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r   <= 1'b0;
      pending_valid_r <= '{default: 1'b0};
    end else begin
      entry_valid_r      <= meta_valid;
      pending_valid_r[0] <= entry_valid_r;
      for (int stage = 1; stage < DECISION_LATENCY; stage++) begin
        pending_valid_r[stage] <= pending_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (meta_valid) begin
      entry_r.meta           <= meta;
      entry_r.stale          <= stale;
      entry_r.stamp          <= demand_read_data.stamp;
      entry_r.tag            <= flight_read_data.tag;
      walk_entry_r.alloc     <= meta.alloc;
      walk_entry_r.onu       <= meta.onu;
      walk_entry_r.onu_first <= meta.onu_first;
      walk_entry_r.onu_last  <= meta.onu_last;
      walk_entry_r.last      <= meta.last;
      walk_entry_r.demand    <= (stale || demand_bad || flight_bad) ? '0 : demand_read_data.demand;
      walk_entry_r.poll      <= poll[alloc_index(meta.alloc)];
    end
    pending_r[0] <= entry_r;
    for (int stage = 1; stage < DECISION_LATENCY; stage++) begin
      pending_r[stage] <= pending_r[stage-1];
    end
  end

  assign decided = pending_r[DECISION_LATENCY-1];

  assign o_walk_valid = entry_valid_r;
  assign o_walk_entry = walk_entry_r;
  assign o_walk_empty = empty_r[1];
  assign o_walk_active = walk_request_r || walk_active_r || walking;

  // ===========================================================================
  // Occupancy updates
  // ===========================================================================

  logic decision_demand;
  logic decision_flight;

  assign decision_demand = i_decision_valid && (i_decision.unlink || i_decision.clear
                                                || decided.stale);
  assign decision_flight = i_decision_valid && i_decision.clear;

  gdb_ingress_occupancy #(
      .ALLOCS(ALLOCS),
      .PORT  (PORT)
  ) u_occupancy (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sleep_occupancy (i_sleep_occupancy),
      .i_init_write      (i_init_write),
      .i_init_index      (i_init_index),
      .i_read_demand     (demand_read),
      .i_read_flight     (flight_read),
      .i_read_alloc      (occupancy_read_alloc),
      .o_read_demand     (demand_read_data),
      .o_read_flight     (flight_read_data),
      .o_demand_bad      (demand_bad),
      .o_flight_bad      (flight_bad),
      .i_update_alloc    (b_alloc_r),
      .i_report          (b_report),
      .i_report_occupancy(b_occupancy_r),
      .i_report_tag      (b_rx_tag_r),
      .i_report_stamp    (b_stamp_r),
      .o_report_nonzero  (report_nonzero),
      .i_writeback       (b_writeback),
      .i_writeback_words (b_words_r),
      .i_writeback_tag   (b_tag_r),
      .i_clear_alloc     (decided.meta.alloc),
      .i_clear_demand    (decision_demand),
      .i_clear_flight    (decision_flight),
      .i_clear_stamp     (decided.stamp),
      .i_clear_tag       (decided.tag),
      .i_slot_start      (i_slot_start),
      .i_inject          (i_inject),
      .o_demand_report   (o_demand_report),
      .o_flight_report   (o_flight_report),
      .o_landing         (landing)
  );

  // ===========================================================================
  // Active list
  // ===========================================================================

  // A rebuild visit reads the ONU copy and links in the next cycle, beside
  // any write-back word in stage B.
  logic [ALLOC_W-1:0] rebuild_alloc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebuild_insert_r <= 1'b0;
    end else begin
      rebuild_insert_r <= rebuild_visit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rebuild_visit) begin
      rebuild_alloc_r <= ALLOC_W'(sweep_alloc);
    end
  end

  assign rebuild_active = rebuild_start || rebuild_running || rebuild_insert_r;

  gdb_ingress_lists #(
      .ALLOCS(ALLOCS),
      .ONUS  (ONUS),
      .PORT  (PORT)
  ) u_lists (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_sleep_occupancy  (i_sleep_occupancy),
      .i_init_write       (i_init_write),
      .i_init_index       (i_init_index),
      .i_insert_valid     (b_insert || rebuild_insert_r),
      .i_insert_rebuild   (rebuild_insert_r),
      .i_insert_alloc     (rebuild_insert_r ? rebuild_alloc_r : b_alloc_r),
      .i_insert_onu       (onu_read_data),
      .i_insert_poll      (b_op_r == OP_POLL),
      .i_poll_clear       (b_writeback && b_poll_done_r),
      .i_poll_clear_alloc (b_alloc_r),
      .i_walk_begin       (walk_begin),
      .o_ring_empty       (ring_empty),
      .o_walking          (walking),
      .o_walk_read        (walk_read),
      .o_walk_read_alloc  (walk_read_alloc),
      .o_walk_meta_valid  (meta_valid),
      .o_walk_meta        (meta),
      .i_decision_valid   (i_decision_valid),
      .i_decision_meta    (decided.meta),
      .i_decision_unlink  (i_decision.unlink),
      .i_rotation_valid   (rotation_pending_r),
      .i_rotation_left_out(rotation_left_out_r),
      .i_rotation_onu     (rotation_onu_r),
      .i_rotation_alloc   (rotation_alloc_r),
      .o_rotation_busy    (rotation_busy),
      .i_rebuild_running  (rebuild_running || rebuild_insert_r),
      .o_rebuild_start    (rebuild_start),
      .o_linked           (linked),
      .o_poll             (poll),
      .i_slot_start       (i_slot_start),
      .i_inject           (i_inject),
      .o_link_report      (o_link_report),
      .o_kept_report      (o_kept_report)
  );

  // The rotation is registered before the list looks up its allocation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotation_pending_r <= 1'b0;
    end else begin
      rotation_pending_r <= i_rotation_valid && o_rotation_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rotation_valid && o_rotation_ready) begin
      rotation_left_out_r <= i_rotation_left_out;
      rotation_onu_r      <= i_rotation_onu;
      rotation_alloc_r    <= i_rotation_alloc;
    end
  end

  assign o_rotation_ready = !rotation_pending_r && !rotation_busy;

  // ===========================================================================
  // Poll sweep of each frame start
  // ===========================================================================

  assign unlink = i_decision_valid && i_decision.unlink;

  logic poll_running;
  logic poll_rebuild;
  logic poll_link;

  gdb_ingress_poll #(
      .ALLOCS(ALLOCS)
  ) u_poll (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_frame_start      (i_frame_status.frame_start),
      .i_frame_count      (i_frame_status.count),
      .i_sweep_count      (sweep_count_r),
      .i_poll_log2        (i_port_cfg.poll_log2),
      .i_assured_poll_log2(i_port_cfg.assured_poll_log2),
      .i_alloc_enable     (i_alloc_enable),
      .i_alloc_assured    (i_alloc_assured),
      .i_linked           (linked),
      .i_insert_valid     (b_insert),
      .i_insert_index     (alloc_index(b_alloc_r)),
      .i_unlink_valid     (unlink),
      .i_unlink_index     (alloc_index(decided.meta.alloc)),
      .i_start            (sweep_start || rebuild_start),
      .i_rebuild          (rebuild_start),
      .i_hold             (copy_hold),
      .i_writeback        (i_writeback_valid),
      .o_running          (poll_running),
      .o_rebuild          (poll_rebuild),
      .o_link             (poll_link),
      .o_index            (sweep_alloc)
  );

  assign sweep_running   = poll_running && !poll_rebuild;
  assign rebuild_running = poll_running && poll_rebuild;
  assign sweep_link      = poll_link && !poll_rebuild;
  assign rebuild_visit   = poll_link && poll_rebuild;

  // ===========================================================================
  // Host reads
  // ===========================================================================

  logic               host_pending_r;
  logic               host_answer_r;
  logic [ALLOC_W-1:0] host_alloc_r;
  logic               host_word_r;

  assign host_take = i_host_read_valid && !host_pending_r && !host_answer_r && !walk_read
                     && !a_proceed && !i_init_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_pending_r <= 1'b0;
      host_answer_r  <= 1'b0;
    end else begin
      host_pending_r <= host_take;
      host_answer_r  <= host_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (host_take) begin
      host_alloc_r <= i_host_read_alloc;
      host_word_r  <= i_host_read_word;
    end
    if (host_pending_r) begin
      o_host_read_error <= demand_bad || flight_bad;
      if (demand_bad || flight_bad) begin
        o_host_read_data <= '0;
      end else if (host_word_r) begin
        o_host_read_data <= {demand_read_data.stamp, flight_read_data.words};
      end else begin
        o_host_read_data <= {
          1'b0,
          linked[alloc_index(host_alloc_r)],
          poll[alloc_index(host_alloc_r)],
          1'b0,
          flight_read_data.tag,
          demand_read_data.demand
        };
      end
    end
  end

  assign o_host_read_done = host_answer_r;

  // ===========================================================================
  // Activity
  // ===========================================================================

  // A cycle is active when it takes a word, applies one, reaches a RAM or
  // changes a control flop. Words held by the freeze or the SLA copy, a
  // sweep waiting for either and a walk request waiting for them change
  // nothing.
  assign o_active = i_push_valid
                    || (fifo_valid && (!frozen_r || (cut_ahead_r != '0)) && !copy_hold)
                    || b_valid_r
                    || (((sweep_pending_r && (!frozen_r || sweep_pre_cut_r)) || sweep_running)
                        && !copy_hold)
                    || i_frame_status.frame_start || i_frame_status.cutoff
                    || (frozen_r && (i_busy != busy_seen_r)) || (cut_ready && !cut_applied_r)
                    || i_sla_copy_valid
                    || i_walk_start || walk_begin || walk_active_r || walking
                    || entry_valid_r || empty_r[0] || empty_r[1]
                    || i_writeback_valid || (i_rotation_valid && o_rotation_ready)
                    || rotation_pending_r || rotation_busy || i_host_read_valid || host_pending_r
                    || host_answer_r || landing || rebuild_active;

  // RAM accesses, which wake the occupancy group
  assign o_ram_active = i_init_write || i_sla_copy_valid || a_proceed || host_take || walk_read
                        || b_valid_r || i_decision_valid || rotation_pending_r || rotation_busy
                        || landing || rebuild_visit || rebuild_insert_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_decision_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_decision_valid == pending_valid_r[DECISION_LATENCY-1])
  else $error("gdb_ingress_port: decision not %0d cycles after its entry", DECISION_LATENCY);

  a_decision_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_decision_valid |-> (i_decision.alloc == decided.meta.alloc))
  else
    $error(
        "gdb_ingress_port: decision for %0d, entry was %0d", i_decision.alloc, decided.meta.alloc
    );

  a_writeback_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_writeback_valid |-> frozen_r && !walk_active_r)
  else $error("gdb_ingress_port: write-back outside a freeze or during the walk");

  a_walk_start_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_start |-> frozen_r)
  else $error("gdb_ingress_port: walk start without a cutoff");

  a_cutoff_not_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_status.cutoff |-> !frozen_r)
  else $error("gdb_ingress_port: cutoff while the previous solve holds the freeze");

  a_no_pop_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   fifo_pop && frozen_r |-> (cut_ahead_r != '0))
  else $error("gdb_ingress_port: word applied past the cutoff during the freeze");

  a_cut_applied_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_applied |-> frozen_r)
  else $error("gdb_ingress_port: cut applied outside a freeze");

  a_no_write_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_written_valid |-> !cut_applied)
  else $error("gdb_ingress_port: report written after the cut was applied");

  a_rebuild_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rebuild_start && frozen_r |-> cut_applied)
  else $error("gdb_ingress_port: rebuild started before the words before the cutoff were applied");

  a_walk_begin_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   walk_begin |-> !b_valid_r && !sweep_running && !rebuild_active)
  else $error("gdb_ingress_port: walk began beside a word, a sweep or a rebuild");

  a_walk_no_stage_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_read |-> !a_proceed && !b_valid_r)
  else $error("gdb_ingress_port: report or poll during the walk");

  a_no_poll_copy_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (sweep_start || sweep_link) |-> !copy_wait_r && !i_bank_swap)
  else $error("gdb_ingress_port: poll sweep step before the SLA copy of the swap ended");

  a_no_pop_copy_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_wait_r |-> !fifo_pop)
  else $error("gdb_ingress_port: word applied before the SLA copy of the swap ended");

  a_swap_after_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_swap |-> !copy_wait_r)
  else $error("gdb_ingress_port: bank swap before the SLA copy of the last swap ended");

  // Rebuild length, counted from its first cycle as cycle 0
  localparam int unsigned REBUILD_BOUND = ALLOCS + ALLOCS / 32 + 1;

  int unsigned rebuild_cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rebuild_start) begin
      rebuild_cycle_r <= 1;
    end else if (rebuild_active) begin
      rebuild_cycle_r <= rebuild_cycle_r + 1;
    end
  end

  a_rebuild_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rebuild_active && !rebuild_start |-> (rebuild_cycle_r <= REBUILD_BOUND))
  else $error("gdb_ingress_port: rebuild still runs %0d cycles after its start", rebuild_cycle_r);

  a_rebuild_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rebuild_start |-> !rebuild_running && !rebuild_insert_r && !walk_active_r)
  else $error("gdb_ingress_port: rebuild started while a rebuild or a walk runs");

  a_rotation_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rotation_valid |-> !walk_active_r && frozen_r)
  else $error("gdb_ingress_port: rotation outside the freeze or during the walk");
`endif

endmodule
