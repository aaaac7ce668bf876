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

  localparam int unsigned AGE_W = 8;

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
      .o_busy               (busy)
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
    // Proof obligations
    // =========================================================================

    always_comb begin
      if (started_r && i_rst_n) begin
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
