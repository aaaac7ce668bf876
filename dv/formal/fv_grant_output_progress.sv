// =============================================================================
// fv_grant_output_progress.sv : abandon, fallback publish and stream progress
// =============================================================================

module fv_grant_output_progress
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned PORTS        = 2,
    parameter  int unsigned LIST_ENTRIES = 8,
    parameter  int unsigned READY_GAP    = 2,
    parameter  int unsigned DEADLINE_GAP = 24,
    parameter  int unsigned STREAM_BOUND = 24,
    parameter  int unsigned STREAM_SLACK = 10,
    parameter  bit          CHECK_BUILD  = 1'b1,
    parameter  bit          CHECK_STREAM = 1'b1,
    parameter  bit          CHECK_OFFER  = 1'b0,
    parameter  int unsigned OFFER_SLACK  = 8,
    parameter  int          PROOF_PORT   = -1,
    localparam int unsigned COUNT_W      = $clog2(LIST_ENTRIES + 1),
    localparam int unsigned INDEX_W      = (LIST_ENTRIES > 1) ? $clog2(LIST_ENTRIES) : 1
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    // Frame timers
    input logic        [  PORTS-1:0]              i_frame_start,
    input logic        [  PORTS-1:0]              i_deadline,
    input logic        [  PORTS-1:0]              i_in_sync,
    input logic        [  PORTS-1:0][  EQD_W-1:0] i_eqd_max,
    // Solver and placer
    input logic                                   i_solve_start,
    input logic        [ PORT_W-1:0]              i_solve_port,
    input logic                                   i_list_write,
    input logic        [ PORT_W-1:0]              i_list_write_port,
    input logic        [INDEX_W-1:0]              i_list_write_index,
    input list_entry_t                            i_list_write_entry,
    input logic                                   i_list_done,
    input logic        [ PORT_W-1:0]              i_list_done_port,
    input logic        [COUNT_W-1:0]              i_list_done_count,
    // Register unit, framers and burst supervisor
    input onu_entry_t  [  PORTS-1:0]              i_onu_entry,
    input onu_live_t   [  PORTS-1:0]              i_onu_live,
    input logic        [  PORTS-1:0]              i_grant_ready,
    input logic        [  PORTS-1:0]              i_supervisor_read,
    input logic        [  PORTS-1:0]              i_supervisor_previous,
    input logic        [  PORTS-1:0][ENTRY_W-1:0] i_supervisor_index
);

  // Wide enough for the largest bound, so that no age wraps before it fails
  localparam int unsigned AGE_MAX = (STREAM_BOUND > DEADLINE_GAP) ? STREAM_BOUND : DEADLINE_GAP;
  localparam int unsigned AGE_W = $clog2(
      ((AGE_MAX > LIST_ENTRIES + OFFER_SLACK) ? AGE_MAX : LIST_ENTRIES + OFFER_SLACK) + 1
  );

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================

  // The proof starts in reset, and the registers of the unit are checked only
  // from the step after it.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (started_r || !i_rst_n);
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  frame_status_t [PORTS-1:0]               frame_status;
  port_cfg_t     [PORTS-1:0]               port_cfg;
  logic          [SFC_W-1:0]               count_r          [PORTS];
  logic                                    list_write_ready;
  logic          [PORTS-1:0]               abandon;
  logic          [PORTS-1:0]               fallback_event;
  logic          [PORTS-1:0]               onu_read;
  logic          [PORTS-1:0][   ONU_W-1:0] onu_read_index;
  logic          [PORTS-1:0]               grant_valid;
  logic          [PORTS-1:0][STREAM_W-1:0] grant_data;
  logic          [PORTS-1:0]               grant_last;
  logic          [PORTS-1:0]               grant_fallback;
  list_entry_t   [PORTS-1:0]               supervisor_entry;
  list_view_t    [PORTS-1:0]               current;
  list_view_t    [PORTS-1:0]               previous;
  logic                                    busy;

  always_comb begin
    frame_status = '0;
    port_cfg     = '0;
    for (int port = 0; port < PORTS; port++) begin
      frame_status[port].frame_start = i_frame_start[port];
      frame_status[port].deadline    = i_deadline[port];
      frame_status[port].in_sync     = i_in_sync[port];
      frame_status[port].count       = count_r[port];
      port_cfg[port].eqd_max         = i_eqd_max[port];
    end
  end

  gdb_grant_output #(
      .PORTS       (PORTS),
      .LIST_ENTRIES(LIST_ENTRIES)
  ) u_grant_output (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_enable             (1'b1),
      .i_list_sleep         (1'b0),
      .i_frame_status       (frame_status),
      .i_port_cfg           (port_cfg),
      .i_solve_start        (i_solve_start),
      .i_solve_port         (i_solve_port),
      .i_list_write         (i_list_write),
      .o_list_write_ready   (list_write_ready),
      .i_list_write_port    (i_list_write_port),
      .i_list_write_index   (ENTRY_W'(i_list_write_index)),
      .i_list_write_entry   (i_list_write_entry),
      .i_list_done          (i_list_done),
      .i_list_done_port     (i_list_done_port),
      .i_list_done_count    (i_list_done_count),
      .o_abandon            (abandon),
      .o_fallback_event     (fallback_event),
      .o_onu_read           (onu_read),
      .o_onu_read_index     (onu_read_index),
      .i_onu_entry          (i_onu_entry),
      .i_onu_read_bad       ('0),
      .i_onu_live           (i_onu_live),
      .o_grant_valid        (grant_valid),
      .i_grant_ready        (i_grant_ready),
      .o_grant_data         (grant_data),
      .o_grant_last         (grant_last),
      .o_grant_fallback     (grant_fallback),
      .i_supervisor_read    (i_supervisor_read),
      .i_supervisor_previous(i_supervisor_previous),
      .i_supervisor_index   (i_supervisor_index),
      .o_supervisor_entry   (supervisor_entry),
      .o_current            (current),
      .o_previous           (previous),
      .o_busy               (busy),
      .i_scrub_slot         (1'b0),
      .i_scrub_start        (1'b0),
      .i_inject_valid       (1'b0),
      .i_inject_instance    ('0),
      .i_inject_word        ('0),
      .i_inject_lane        ('0),
      .i_inject_first       ('0),
      .i_inject_second      ('0),
      .i_inject_two         (1'b0),
      .o_inject_done        (),
      .o_ecc_corrected      (),
      .o_ecc_uncorrectable  (),
      .o_ecc_first_valid    (),
      .o_ecc_first_instance (),
      .o_ecc_first_word     (),
      .o_ecc_first_lane     (),
      .o_scrub_writes       ()
  );

  // ===========================================================================
  // Legal inputs shared by the ports
  // ===========================================================================

  logic                      write_pending_r;
  logic        [ PORT_W-1:0] write_port_r;
  logic        [INDEX_W-1:0] write_index_r;
  list_entry_t               write_entry_r;

  logic                      placing_r;
  logic        [ PORT_W-1:0] placing_port_r;
  logic        [COUNT_W-1:0] placed_r;

  // One solve is placed at a time. Its entries are written at indices 0, 1,
  // 2 and onward, and its completion gives their number.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pending_r <= 1'b0;
      placing_r       <= 1'b0;
      placed_r        <= '0;
    end else begin
      write_pending_r <= i_list_write && !list_write_ready;
      if (i_list_write && list_write_ready) begin
        placed_r <= placed_r + 1'b1;
      end
      if (i_list_done) begin
        placing_r <= 1'b0;
      end
      if (i_solve_start) begin
        placing_r      <= 1'b1;
        placing_port_r <= i_solve_port;
        placed_r       <= '0;
      end
    end
    write_port_r  <= i_list_write_port;
    write_index_r <= i_list_write_index;
    write_entry_r <= i_list_write_entry;
  end

  // The placer holds a write until it is taken, names only real ports and
  // writes entries with the fallback mark clear.
  always_comb begin
    assume (!i_solve_start || (32'(i_solve_port) < PORTS));
    assume (!i_solve_start || !u_grant_output.init_active);
    assume (!i_list_write || (32'(i_list_write_port) < PORTS));
    assume (!i_list_done || (32'(i_list_done_port) < PORTS));
    assume (!i_list_done || (32'(i_list_done_count) <= LIST_ENTRIES));
    assume (!i_list_write || !i_list_write_entry.grant.fallback);
    assume (!i_list_write || (placing_r && (i_list_write_port == placing_port_r)
                              && (COUNT_W'(i_list_write_index) == placed_r)
                              && (32'(placed_r) < LIST_ENTRIES)));
    assume (!i_list_done || (placing_r && !i_list_write && (i_list_done_port == placing_port_r)
                             && (i_list_done_count == placed_r)));
    if (write_pending_r) begin
      assume (i_list_write && (i_list_write_port == write_port_r)
              && (i_list_write_index == write_index_r) && (i_list_write_entry == write_entry_r));
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [AGE_W-1:0] deadline_age_r;
    logic [AGE_W-1:0] ready_low_r;
    logic             supervisor_read_r;
    logic             in_sync_r;

    // Frame count, advanced at every frame start
    always_ff @(posedge i_clk) begin
      if (i_frame_start[port]) begin
        count_r[port] <= count_r[port] + 1'b1;
      end
    end

    // Frame timer strobes come only in sync and at least DEADLINE_GAP cycles
    // apart. The framer takes a word at least once in every READY_GAP cycles,
    // and the supervisor never reads in two cycles in a row.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        deadline_age_r    <= '1;
        ready_low_r       <= '0;
        supervisor_read_r <= 1'b0;
        in_sync_r         <= 1'b0;
      end else begin
        in_sync_r         <= i_in_sync[port];
        supervisor_read_r <= i_supervisor_read[port];
        ready_low_r       <= i_grant_ready[port] ? '0 : ready_low_r + 1'b1;
        if (i_deadline[port]) begin
          deadline_age_r <= '0;
        end else if (deadline_age_r != '1) begin
          deadline_age_r <= deadline_age_r + 1'b1;
        end
      end
    end

    always_comb begin
      assume (!i_deadline[port] || i_in_sync[port]);
      assume (!i_frame_start[port] || i_in_sync[port]);
      assume (!(i_deadline[port] && i_frame_start[port]));
      assume (!i_deadline[port] || (32'(deadline_age_r) >= DEADLINE_GAP));
      assume (32'(ready_low_r) < READY_GAP - 1 || i_grant_ready[port]);
      assume (!(supervisor_read_r && i_supervisor_read[port]));
      assume (!CHECK_OFFER || !i_supervisor_read[port]);
      // Every port is disabled during the initialization sweep, because no
      // commit can enable one before it ends (specification, section 11.7)
      assume (!u_grant_output.init_active || !i_in_sync[port]);
    end

    // =========================================================================
    // Build and good list model
    // =========================================================================

    logic solve_start;
    logic done;
    logic sync_drop;
    logic build_begin;
    logic done_now;
    logic complete;
    logic build_open_r;
    logic complete_r;
    logic build_buffer_r;
    logic good_valid_r;
    logic good_buffer_r;
    logic free_buffer;
    logic [COUNT_W-1:0] build_count_r;
    logic [COUNT_W-1:0] good_count_r;
    logic [COUNT_W-1:0] published_count_r;
    logic fallback_publish;
    logic publish;

    assign solve_start      = i_solve_start && (i_solve_port == PORT_W'(port));
    assign done             = i_list_done && (i_list_done_port == PORT_W'(port));
    assign sync_drop        = in_sync_r && !i_in_sync[port];
    assign build_begin      = solve_start && !i_deadline[port] && i_in_sync[port];
    assign done_now         = done && build_open_r;
    assign complete         = complete_r || done_now;
    assign free_buffer      = good_valid_r ? !good_buffer_r : 1'b0;
    assign fallback_publish = i_deadline[port] && !complete && good_valid_r;
    assign publish          = i_deadline[port] && (complete || good_valid_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        build_open_r   <= 1'b0;
        complete_r     <= 1'b0;
        build_buffer_r <= 1'b0;
        good_valid_r   <= 1'b0;
        good_buffer_r  <= 1'b0;
        build_count_r  <= '0;
        good_count_r   <= '0;
      end else begin
        if (done_now) begin
          build_open_r <= 1'b0;
          complete_r <= 1'b1;
          build_count_r <= i_list_done_count;
        end
        if (i_deadline[port] && complete) begin
          good_valid_r  <= 1'b1;
          good_buffer_r <= build_buffer_r;
          good_count_r  <= complete_r ? build_count_r : i_list_done_count;
        end
        if (i_deadline[port] || sync_drop) begin
          build_open_r <= 1'b0;
          complete_r   <= 1'b0;
        end
        if (build_begin) begin
          build_open_r   <= 1'b1;
          complete_r     <= 1'b0;
          build_buffer_r <= free_buffer;
        end
      end
    end

    // =========================================================================
    // Stream of the latest published list
    // =========================================================================

    logic             port_busy;
    logic [      1:0] buffer_write;
    logic             take;
    logic             tracking_r;
    logic [AGE_W-1:0] age_r;
    logic [AGE_W-1:0] active_age_r;
    logic             stalled;
    logic             expect_fallback_r;
    logic             words_r;
    logic             last_seen_r;

    assign port_busy = u_grant_output.g_port[port].u_port.o_busy;
    assign buffer_write[0] = u_grant_output.g_port[port].u_port.ram_access[0]
        && u_grant_output.g_port[port].u_port.ram_write[0];
    assign buffer_write[1] = u_grant_output.g_port[port].u_port.ram_access[1]
        && u_grant_output.g_port[port].u_port.ram_write[1];
    assign take = grant_valid[port] && i_grant_ready[port];
    assign stalled = (grant_valid[port] && !i_grant_ready[port]) || i_supervisor_read[port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tracking_r   <= 1'b0;
        age_r        <= '0;
        active_age_r <= '0;
        words_r      <= 1'b0;
        last_seen_r  <= 1'b0;
      end else begin
        if (tracking_r) begin
          age_r <= age_r + 1'b1;
          if (!stalled) begin
            active_age_r <= active_age_r + 1'b1;
          end
          if (!port_busy) begin
            tracking_r <= 1'b0;
          end
        end
        if (take) begin
          words_r     <= 1'b1;
          last_seen_r <= grant_last[port];
        end
        if (publish) begin
          tracking_r <= !port_busy;
          age_r <= '0;
          active_age_r <= '0;
          expect_fallback_r <= !complete;
          published_count_r <= complete ? (complete_r ? build_count_r : i_list_done_count) :
              good_count_r;
          words_r <= 1'b0;
          last_seen_r <= 1'b0;
        end
      end
    end

    // Misses in a row since the last good list
    logic [1:0] misses_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        misses_r <= '0;
      end else if (i_deadline[port]) begin
        if (complete) begin
          misses_r <= '0;
        end else if (misses_r != '1) begin
          misses_r <= misses_r + 1'b1;
        end
      end
    end

    // =========================================================================
    // Helper invariants of the stream proof
    // =========================================================================

    // The stream task proves these together with its obligations. The first
    // group restates the model as unit state, the rest bound the stream.

    // Leading entries of each buffer written since its build began, all with
    // the fallback mark clear
    logic [COUNT_W-1:0] filled_r[2];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        filled_r[0] <= '0;
        filled_r[1] <= '0;
      end else begin
        for (int buffer = 0; buffer < 2; buffer++) begin
          if (buffer_write[buffer]) begin
            filled_r[buffer] <= filled_r[buffer] + 1'b1;
          end
        end
        if (build_begin) begin
          filled_r[free_buffer] <= '0;
        end
      end
    end

    localparam int unsigned OUT_DEPTH = 8;
    localparam int unsigned OUT_INDEX_W = $clog2(OUT_DEPTH);
    localparam int unsigned OUT_LAST_BIT = $bits(grant_t) + 1;
    localparam int unsigned OUT_MARK_BIT = $bits(grant_t);

    logic                         stream_active;
    logic                         pending_valid;
    list_view_t                   stream_view;
    list_view_t                   pending_view;
    logic       [    COUNT_W-1:0] read_index;
    logic                         stage1_valid;
    logic                         stage2_valid;
    logic                         hold_valid;
    logic       [OUT_INDEX_W-1:0] out_read;
    logic       [OUT_INDEX_W-1:0] out_write;
    logic       [  OUT_INDEX_W:0] out_count;

    assign stream_active = u_grant_output.g_port[port].u_port.stream_active_r;
    assign pending_valid = u_grant_output.g_port[port].u_port.pending_valid_r;
    assign stream_view   = u_grant_output.g_port[port].u_port.stream_r;
    assign pending_view  = u_grant_output.g_port[port].u_port.pending_r;
    assign read_index    = u_grant_output.g_port[port].u_port.read_index_r;
    assign stage1_valid  = u_grant_output.g_port[port].u_port.stage1_valid_r;
    assign stage2_valid  = u_grant_output.g_port[port].u_port.stage2_valid_r;
    assign hold_valid    = u_grant_output.g_port[port].u_port.hold_valid_r;
    assign out_read      = u_grant_output.g_port[port].u_port.u_out_fifo.read_index_r;
    assign out_write     = u_grant_output.g_port[port].u_port.u_out_fifo.write_index_r;
    assign out_count     = u_grant_output.g_port[port].u_port.u_out_fifo.count_r;

    // Non-stalled cycles the tracked list still needs
    int unsigned reads_left;
    int unsigned words_left;
    int unsigned lead;
    int unsigned ticks_left;

    always_comb begin
      reads_left = 32'(published_count_r) - 32'(read_index);
      words_left = reads_left + 32'(stage1_valid) + 32'(stage2_valid) + 32'(hold_valid)
          + 32'(out_count);
      if (pending_valid) begin
        lead       = 32'(published_count_r) + 5;
        words_left = 32'(published_count_r);
      end else if (!stream_active) begin
        lead       = 0;
        words_left = 32'(out_count);
      end else if (reads_left != 0) begin
        lead = reads_left + 4;
      end else if (stage1_valid) begin
        lead = 4;
      end else if (stage2_valid) begin
        lead = 3;
      end else begin
        lead = 2;
      end
      ticks_left = ((lead > words_left) ? lead : words_left) + 1;
    end

    always_comb begin
      if (CHECK_STREAM && started_r && i_rst_n && ((PROOF_PORT < 0) || (PROOF_PORT == port))) begin
        // Model and unit agree
        assert (build_open_r == u_grant_output.g_port[port].u_port.build_open_r);
        assert (complete_r == u_grant_output.g_port[port].u_port.build_complete_r);
        assert (build_buffer_r == u_grant_output.g_port[port].u_port.build_buffer_r);
        assert (build_count_r == u_grant_output.g_port[port].u_port.build_count_r);
        assert (good_valid_r == u_grant_output.g_port[port].u_port.good_valid_r);
        assert (good_buffer_r == u_grant_output.g_port[port].u_port.good_buffer_r);
        assert (good_count_r == u_grant_output.g_port[port].u_port.good_count_r);
        assert (in_sync_r == u_grant_output.g_port[port].u_port.in_sync_r);

        // Buffers: the open build, the good list and their written entries
        if ((build_open_r || complete_r) && good_valid_r) begin
          assert (build_buffer_r != good_buffer_r);
        end
        if (build_open_r && placing_r && (placing_port_r == PORT_W'(port))) begin
          assert (placed_r == filled_r[build_buffer_r]);
        end
        if (complete_r) begin
          assert (build_count_r <= filled_r[build_buffer_r]);
        end
        if (good_valid_r) begin
          assert (good_count_r <= filled_r[good_buffer_r]);
        end
        assert (32'(filled_r[0]) <= LIST_ENTRIES);
        assert (32'(filled_r[1]) <= LIST_ENTRIES);
        for (int index = 0; index < LIST_ENTRIES; index++) begin
          list_entry_t entry[2];
          entry[0] = u_grant_output.g_port[port].u_port.g_buffer[0].u_list.g_flops.memory[index];
          entry[1] = u_grant_output.g_port[port].u_port.g_buffer[1].u_list.g_flops.memory[index];
          for (int buffer = 0; buffer < 2; buffer++) begin
            if (index < 32'(filled_r[buffer])) begin
              assert (!entry[buffer].grant.fallback);
            end
          end
        end

        // Output FIFO bookkeeping
        assert (32'(out_count) <= OUT_DEPTH);
        assert (OUT_INDEX_W'(out_write - out_read) == OUT_INDEX_W'(out_count));
        assert (u_grant_output.g_port[port].u_port.u_out_fifo.pop_valid_r == (out_count != '0));
        assert (u_grant_output.g_port[port].u_port.u_out_fifo.push_ready_r
                == (32'(out_count) != OUT_DEPTH));

        // A busy port streams the tracked list, published at the last deadline
        if (port_busy) begin
          assert (tracking_r);
        end
        if (tracking_r) begin
          assert (deadline_age_r == age_r);
          assert (active_age_r <= age_r);
          assert (good_valid_r);
          assert (published_count_r == good_count_r);
          assert (!(pending_valid && stream_active));
        end
        if (tracking_r && pending_valid) begin
          assert (age_r == '0);
          assert (active_age_r == '0);
          assert (!stage1_valid && !stage2_valid && !hold_valid && (out_count == '0));
          assert (!words_r && !last_seen_r);
          assert (pending_view.fallback == expect_fallback_r);
          assert (pending_view.buffer == good_buffer_r);
          assert (pending_view.count == (ENTRY_W + 1)'(published_count_r));
        end
        if (tracking_r && stream_active) begin
          assert (stream_view.fallback == expect_fallback_r);
          assert (stream_view.buffer == good_buffer_r);
          assert (stream_view.count == (ENTRY_W + 1)'(published_count_r));
          assert (read_index <= published_count_r);
          assert (!last_seen_r);
          if (stage1_valid) begin
            assert (read_index != '0);
          end
          if (stage2_valid) begin
            assert (read_index >= COUNT_W'(stage1_valid) + 1'b1);
          end
        end
        if (tracking_r && !stream_active && !pending_valid) begin
          assert (!stage1_valid && !stage2_valid && !hold_valid);
        end
        if (!stream_active) begin
          assert (!stage1_valid && !stage2_valid && !hold_valid);
        end

        // Fallback mark through the pipeline
        if (tracking_r && stage1_valid && !expect_fallback_r) begin
          assert (!u_grant_output.g_port[port].u_port.ram_rdata[stream_view.buffer].grant.fallback);
        end
        if (tracking_r && stage2_valid && !expect_fallback_r) begin
          assert (!u_grant_output.g_port[port].u_port.stage2_entry_r.grant.fallback);
        end
        if (tracking_r && hold_valid) begin
          assert (u_grant_output.g_port[port].u_port.hold_r.fallback == expect_fallback_r);
        end

        // Words in the FIFO: the list's mark, and last only on the newest
        // word once the stream has ended
        for (int slot = 0; slot < OUT_DEPTH; slot++) begin
          logic [   OUT_INDEX_W-1:0] offset;
          logic                      live;
          logic [$bits(grant_t)+1:0] word;
          offset = OUT_INDEX_W'(OUT_INDEX_W'(slot) - out_read);
          live   = (32'(offset) < 32'(out_count));
          word   = u_grant_output.g_port[port].u_port.u_out_fifo.storage[slot];
          if (tracking_r && live) begin
            assert (word[OUT_MARK_BIT] == expect_fallback_r);
            if (word[OUT_LAST_BIT]) begin
              assert (!stream_active && !pending_valid);
              assert (32'(offset) + 1 == 32'(out_count));
            end
          end
        end
        if (tracking_r && last_seen_r) begin
          assert (!stream_active && !pending_valid && (out_count == '0));
        end
        if (tracking_r && !stream_active && !pending_valid && (out_count != '0)) begin
          assert (u_grant_output.g_port[port].u_port.u_out_fifo.storage[
                  OUT_INDEX_W'(out_write - 1'b1)][OUT_LAST_BIT]);
        end
        if (tracking_r && !stream_active && !pending_valid && (out_count == '0)) begin
          assert (!words_r || last_seen_r);
        end
        if (tracking_r && stream_active && hold_valid) begin
          assert (!last_seen_r);
        end

        // Cycles left for the tracked list, counted as in active_age_r: the
        // final word is popped once the reads and the pipeline behind it are
        // through and once every word ahead of it has left the FIFO.
        if (tracking_r) begin
          assert (32'(active_age_r) + ticks_left <= 32'(published_count_r) + STREAM_SLACK);
        end
      end
    end

    // =========================================================================
    // Proof obligations
    // =========================================================================

    always_comb begin
      if (started_r && i_rst_n && ((PROOF_PORT < 0) || (PROOF_PORT == port))) begin
        if (CHECK_BUILD) begin
          // Abandon and fallback event in the deadline cycle of an incomplete
          // build, and in no other cycle
          assert (abandon[port] == ((i_deadline[port] && !complete)
                                    || (sync_drop && build_open_r && !done_now)));
          assert (fallback_event[port] == (i_deadline[port] && !complete));

          // Writes reach only the open build's buffer, never the last good list
          for (int buffer = 0; buffer < 2; buffer++) begin
            if (buffer_write[buffer]) begin
              assert (build_open_r && (build_buffer_r == 1'(buffer)));
              assert (!(good_valid_r && (good_buffer_r == 1'(buffer))));
            end
          end
        end

        if (CHECK_STREAM) begin
          // A published list is streamed to its end within STREAM_BOUND cycles,
          // and within LIST_ENTRIES + STREAM_SLACK cycles in which neither the
          // framer nor the supervisor holds it up. Its words carry the fallback
          // mark of the list, and the final word has last set.
          if (tracking_r) begin
            assert (32'(age_r) < STREAM_BOUND);
            assert (32'(active_age_r) < LIST_ENTRIES + STREAM_SLACK);
          end
          if (take) begin
            assert (tracking_r);
            assert (!last_seen_r);
            assert (grant_fallback[port] == expect_fallback_r);
          end
          if (tracking_r && !port_busy) begin
            assert (!words_r || last_seen_r);
          end
        end

        // With the framer always ready and no supervisor reads, a list of e
        // entries published to an idle port is offered in full within
        // e + OFFER_SLACK cycles after its deadline.
        if (CHECK_OFFER && tracking_r) begin
          assert (32'(age_r) < 32'(published_count_r) + OFFER_SLACK);
        end

        // Reachability of the cases above
        cover (fallback_publish && (misses_r == 2'd2));
        cover (take && grant_last[port] && expect_fallback_r && (misses_r == 2'd2));
        cover (take && grant_last[port] && expect_fallback_r && (published_count_r >= 3'd3));
      end
    end
  end

endmodule
