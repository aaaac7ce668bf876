// =============================================================================
// gdb_grant_output_port_sva.sv : abandon, good list and stream checks
// =============================================================================

module gdb_grant_output_port_sva
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned LIST_ENTRIES = GRANTS_PER_LIST,
    parameter  int unsigned STREAM_SLACK = 12,
    parameter  int unsigned OFFER_SLACK  = 8,
    localparam int unsigned COUNT_W      = $clog2(LIST_ENTRIES + 1),
    localparam int unsigned OUT_DEPTH    = 8,
    localparam int unsigned OUT_COUNT_W  = $clog2(OUT_DEPTH + 1)
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input frame_status_t                   i_frame_status,
    input logic                            i_solve_start,
    input logic                            i_list_done,
    input logic          [    COUNT_W-1:0] i_list_done_count,
    input logic                            o_abandon,
    input logic                            o_fallback_event,
    input logic                            o_grant_valid,
    input logic                            i_grant_ready,
    input logic                            o_grant_last,
    input logic                            o_grant_fallback,
    input logic                            i_supervisor_read,
    input logic                            o_busy,
    input logic                            stream_stop,
    input logic          [            1:0] ram_access,
    input logic          [            1:0] ram_write,
    // Unit state under the helper invariants of the stream proof
    input logic                            unit_in_sync_r,
    input logic                            unit_build_open_r,
    input logic                            unit_build_complete_r,
    input logic                            unit_build_buffer_r,
    input logic          [    COUNT_W-1:0] unit_build_count_r,
    input logic                            unit_good_valid_r,
    input logic                            unit_good_buffer_r,
    input logic          [    COUNT_W-1:0] unit_good_count_r,
    input logic                            pending_valid_r,
    input list_view_t                      pending_r,
    input logic                            stream_active_r,
    input list_view_t                      stream_r,
    input logic          [    COUNT_W-1:0] read_index_r,
    input logic                            stage1_valid_r,
    input logic                            stage2_valid_r,
    input list_entry_t                     stage2_entry_r,
    input logic                            hold_valid_r,
    input grant_t                          hold_r,
    input list_entry_t                     ram_rdata_0,
    input list_entry_t                     ram_rdata_1,
    input logic          [OUT_COUNT_W-1:0] out_count
);

  localparam int unsigned AGE_W = 16;

  // ===========================================================================
  // Build and good list model
  // ===========================================================================

  logic in_sync_r;
  logic build_open_r;
  logic complete_r;
  logic build_buffer_r;
  logic good_valid_r;
  logic good_buffer_r;
  logic [COUNT_W-1:0] build_count_r;
  logic [COUNT_W-1:0] good_count_r;
  logic [COUNT_W-1:0] complete_count;
  logic deadline;
  logic sync_drop;
  logic build_begin;
  logic done_now;
  logic complete;
  logic publish;

  assign deadline       = i_frame_status.deadline;
  assign sync_drop      = in_sync_r && !i_frame_status.in_sync;
  assign build_begin    = i_solve_start && !deadline && i_frame_status.in_sync;
  assign done_now       = i_list_done && build_open_r;
  assign complete       = complete_r || done_now;
  assign publish        = deadline && (complete || good_valid_r);
  assign complete_count = complete_r ? build_count_r : i_list_done_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_sync_r      <= 1'b0;
      build_open_r   <= 1'b0;
      complete_r     <= 1'b0;
      build_buffer_r <= 1'b0;
      good_valid_r   <= 1'b0;
      good_buffer_r  <= 1'b0;
      build_count_r  <= '0;
      good_count_r   <= '0;
    end else begin
      in_sync_r <= i_frame_status.in_sync;
      if (done_now) begin
        build_open_r <= 1'b0;
        complete_r <= 1'b1;
        build_count_r <= i_list_done_count;
      end
      if (deadline && complete) begin
        good_valid_r  <= 1'b1;
        good_buffer_r <= build_buffer_r;
        good_count_r  <= complete_count;
      end
      if (deadline || sync_drop) begin
        build_open_r <= 1'b0;
        complete_r   <= 1'b0;
      end
      if (build_begin) begin
        build_open_r   <= 1'b1;
        complete_r     <= 1'b0;
        build_buffer_r <= good_valid_r ? !good_buffer_r : 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stream of a list published to an idle port
  // ===========================================================================

  // Cycles in which the framer holds a word or the supervisor takes the
  // buffer do not count toward the stream bound. A stream cut by a build on
  // its own buffer is no longer followed.
  logic               stalled;
  logic               take;
  logic               tracking_r;
  logic               quiet_r;
  logic [  AGE_W-1:0] age_r;
  logic [  AGE_W-1:0] active_age_r;
  logic [COUNT_W-1:0] published_count_r;
  logic               fallback_r;
  logic               words_r;
  logic               last_seen_r;

  assign stalled = (o_grant_valid && !i_grant_ready) || i_supervisor_read;
  assign take    = o_grant_valid && i_grant_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r   <= 1'b0;
      quiet_r      <= 1'b0;
      age_r        <= '0;
      active_age_r <= '0;
      fallback_r   <= 1'b0;
      words_r      <= 1'b0;
      last_seen_r  <= 1'b0;
    end else begin
      if (tracking_r) begin
        age_r <= age_r + 1'b1;
        if (!i_grant_ready || i_supervisor_read) begin
          quiet_r <= 1'b0;
        end
        if (!stalled) begin
          active_age_r <= active_age_r + 1'b1;
        end
        if (!o_busy || stream_stop) begin
          tracking_r <= 1'b0;
        end
        if (take) begin
          words_r     <= 1'b1;
          last_seen_r <= o_grant_last;
        end
      end
      if (publish) begin
        tracking_r        <= !o_busy;
        quiet_r           <= 1'b1;
        age_r             <= '0;
        active_age_r      <= '0;
        published_count_r <= complete ? complete_count : good_count_r;
        fallback_r        <= !complete;
        words_r           <= 1'b0;
        last_seen_r       <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_abandon_at_deadline :
  assert property (@(posedge i_clk) i_rst_n |-> o_abandon == ((deadline && !complete)
                   || (sync_drop && build_open_r && !done_now)))
  else $error("gdb_grant_output_port_sva: abandon outside an incomplete build's deadline");

  a_fallback_event :
  assert property (@(posedge i_clk) i_rst_n |-> o_fallback_event == (deadline && !complete))
  else $error("gdb_grant_output_port_sva: fallback event does not match the missed deadline");

  a_write_open_build :
  assert property (@(posedge i_clk) i_rst_n && ram_access[0] && ram_write[0]
                   |-> build_open_r && !build_buffer_r)
  else $error("gdb_grant_output_port_sva: buffer 0 written outside its open build");

  a_write_open_build_1 :
  assert property (@(posedge i_clk) i_rst_n && ram_access[1] && ram_write[1]
                   |-> build_open_r && build_buffer_r)
  else $error("gdb_grant_output_port_sva: buffer 1 written outside its open build");

  a_good_list_kept :
  assert property (@(posedge i_clk) i_rst_n && good_valid_r
                   |-> !(ram_access[good_buffer_r] && ram_write[good_buffer_r]))
  else $error("gdb_grant_output_port_sva: last good list overwritten");

  a_stream_bound :
  assert property (@(posedge i_clk) i_rst_n && tracking_r
                   |-> 32'(active_age_r) < LIST_ENTRIES + STREAM_SLACK)
  else $error("gdb_grant_output_port_sva: published list not streamed within bound");

  // The framer always ready and no supervisor read since the deadline
  a_offer_bound :
  assert property (@(posedge i_clk) i_rst_n && tracking_r && quiet_r
                   |-> 32'(age_r) < 32'(published_count_r) + OFFER_SLACK)
  else
    $error(
        "gdb_grant_output_port_sva: list of %0d entries not offered within the bound",
        published_count_r
    );

  a_stream_mark :
  assert property (@(posedge i_clk) i_rst_n && tracking_r && take |-> o_grant_fallback == fallback_r)
  else $error("gdb_grant_output_port_sva: stream word with the wrong fallback mark");

  a_stream_single_last :
  assert property (@(posedge i_clk) i_rst_n && tracking_r && take |-> !last_seen_r)
  else $error("gdb_grant_output_port_sva: word after the final word of a list");

  a_stream_ends_last :
  assert property (@(posedge i_clk) i_rst_n && tracking_r && !o_busy |-> !words_r || last_seen_r)
  else $error("gdb_grant_output_port_sva: stream ended without its final word");

  // ===========================================================================
  // Helper invariants of the stream proof
  // ===========================================================================

  list_entry_t stage1_entry;

  assign stage1_entry = stream_r.buffer ? ram_rdata_1 : ram_rdata_0;

  a_model_matches :
  assert property (@(posedge i_clk) i_rst_n |-> (unit_in_sync_r == in_sync_r)
                   && (unit_build_open_r == build_open_r) && (unit_build_complete_r == complete_r)
                   && (unit_build_buffer_r == build_buffer_r) && (unit_build_count_r == build_count_r)
                   && (unit_good_valid_r == good_valid_r) && (unit_good_buffer_r == good_buffer_r)
                   && (unit_good_count_r == good_count_r))
  else $error("gdb_grant_output_port_sva: build or good list state differs from the model");

  a_build_apart :
  assert property (@(posedge i_clk) i_rst_n && (build_open_r || complete_r) && good_valid_r
                   |-> build_buffer_r != good_buffer_r)
  else $error("gdb_grant_output_port_sva: build buffer is the good list's buffer");

  a_stages_in_stream :
  assert property (@(posedge i_clk) i_rst_n && !stream_active_r
                   |-> !stage1_valid_r && !stage2_valid_r && !hold_valid_r)
  else $error("gdb_grant_output_port_sva: stream pipeline holds an entry with no stream");

  a_tracked_list :
  assert property (@(posedge i_clk) i_rst_n && tracking_r
                   |-> good_valid_r && (published_count_r == good_count_r)
                   && (active_age_r <= age_r) && !(pending_valid_r && stream_active_r))
  else $error("gdb_grant_output_port_sva: tracked list is not the good list");

  a_tracked_pending :
  assert property (@(posedge i_clk) i_rst_n && tracking_r && pending_valid_r
                   |-> !stage1_valid_r && !stage2_valid_r && !hold_valid_r && (out_count == '0)
                   && !words_r && !last_seen_r && (pending_r.fallback == fallback_r)
                   && (pending_r.buffer == good_buffer_r)
                   && (pending_r.count == (ENTRY_W + 1)'(published_count_r)))
  else $error("gdb_grant_output_port_sva: waiting stream differs from the published list");

  a_tracked_stream :
  assert property (@(posedge i_clk) i_rst_n && tracking_r && stream_active_r
                   |-> (stream_r.fallback == fallback_r) && (stream_r.buffer == good_buffer_r)
                   && (stream_r.count == (ENTRY_W + 1)'(published_count_r))
                   && (read_index_r <= published_count_r) && !last_seen_r
                   && (!stage1_valid_r || (read_index_r != '0))
                   && (!stage2_valid_r || (read_index_r >= COUNT_W'(stage1_valid_r) + 1'b1)))
  else $error("gdb_grant_output_port_sva: stream differs from the published list");

  a_tracked_marks :
  assert property (@(posedge i_clk) i_rst_n && tracking_r
                   |-> (!stage1_valid_r || fallback_r || !stage1_entry.grant.fallback)
                   && (!stage2_valid_r || fallback_r || !stage2_entry_r.grant.fallback)
                   && (!hold_valid_r || (hold_r.fallback == fallback_r))
                   && (!o_grant_valid || (o_grant_fallback == fallback_r)))
  else $error("gdb_grant_output_port_sva: entry in the stream pipeline with the wrong mark");

  a_tracked_last :
  assert property (@(posedge i_clk) i_rst_n && tracking_r
                   |-> (!o_grant_valid || !o_grant_last
                        || (!stream_active_r && !pending_valid_r && (out_count == 1)))
                   && (!last_seen_r || (!stream_active_r && !pending_valid_r && (out_count == '0))))
  else $error("gdb_grant_output_port_sva: final word before the stream ended");

  // Non-stalled cycles left for the tracked list: the final word leaves once
  // the reads and the pipeline behind it are through and once every word
  // ahead of it has left the FIFO.
  int unsigned reads_left;
  int unsigned words_left;
  int unsigned lead;
  int unsigned ticks_left;

  always_comb begin
    reads_left = 32'(published_count_r) - 32'(read_index_r);
    words_left = reads_left + 32'(stage1_valid_r) + 32'(stage2_valid_r) + 32'(hold_valid_r)
        + 32'(out_count);
    if (pending_valid_r) begin
      lead       = 32'(published_count_r) + 5;
      words_left = 32'(published_count_r);
    end else if (!stream_active_r) begin
      lead       = 0;
      words_left = 32'(out_count);
    end else if (reads_left != 0) begin
      lead = reads_left + 4;
    end else if (stage1_valid_r) begin
      lead = 4;
    end else if (stage2_valid_r) begin
      lead = 3;
    end else begin
      lead = 2;
    end
    ticks_left = ((lead > words_left) ? lead : words_left) + 1;
  end

  a_tracked_ticks_left :
  assert property (@(posedge i_clk) i_rst_n && tracking_r
                   |-> 32'(active_age_r) + ticks_left <= 32'(published_count_r) + STREAM_SLACK)
  else $error("gdb_grant_output_port_sva: tracked list needs more cycles than its bound");

  c_fallback_streamed :
  cover property (@(posedge i_clk) i_rst_n && tracking_r && fallback_r && take && o_grant_last);

endmodule

bind gdb_grant_output_port gdb_grant_output_port_sva #(
    .LIST_ENTRIES(LIST_ENTRIES)
) u_grant_output_port_sva (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_frame_status       (i_frame_status),
    .i_solve_start        (i_solve_start),
    .i_list_done          (i_list_done),
    .i_list_done_count    (i_list_done_count),
    .o_abandon            (o_abandon),
    .o_fallback_event     (o_fallback_event),
    .o_grant_valid        (o_grant_valid),
    .i_grant_ready        (i_grant_ready),
    .o_grant_last         (o_grant_last),
    .o_grant_fallback     (o_grant_fallback),
    .i_supervisor_read    (i_supervisor_read),
    .o_busy               (o_busy),
    .stream_stop          (stream_stop),
    .ram_access           (ram_access),
    .ram_write            (ram_write),
    .unit_in_sync_r       (in_sync_r),
    .unit_build_open_r    (build_open_r),
    .unit_build_complete_r(build_complete_r),
    .unit_build_buffer_r  (build_buffer_r),
    .unit_build_count_r   (build_count_r),
    .unit_good_valid_r    (good_valid_r),
    .unit_good_buffer_r   (good_buffer_r),
    .unit_good_count_r    (good_count_r),
    .pending_valid_r      (pending_valid_r),
    .pending_r            (pending_r),
    .stream_active_r      (stream_active_r),
    .stream_r             (stream_r),
    .read_index_r         (read_index_r),
    .stage1_valid_r       (stage1_valid_r),
    .stage2_valid_r       (stage2_valid_r),
    .stage2_entry_r       (stage2_entry_r),
    .hold_valid_r         (hold_valid_r),
    .hold_r               (hold_r),
    .ram_rdata_0          (ram_rdata[0]),
    .ram_rdata_1          (ram_rdata[1]),
    .out_count            (out_count)
);
