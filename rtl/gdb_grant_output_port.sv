// =============================================================================
// gdb_grant_output_port.sv : list buffers, publish and stream of one port
// =============================================================================

module gdb_grant_output_port
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned LIST_ENTRIES  = GRANTS_PER_LIST,
    parameter  int unsigned INSTANCE_BASE = 84,
    localparam int unsigned INDEX_W       = (LIST_ENTRIES > 1) ? $clog2(LIST_ENTRIES) : 1,
    localparam int unsigned COUNT_W       = $clog2(LIST_ENTRIES + 1),
    localparam int unsigned LANES         = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_list_sleep,
    // Initialization sweep, one word of both buffers per cycle
    input  logic                        i_init,
    input  logic          [INDEX_W-1:0] i_init_index,
    // The cutoff strobe and position are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_status_t               i_frame_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  EQD_W-1:0] i_eqd_max,
    // Builds
    input  logic                        i_solve_start,
    input  logic                        i_list_write,
    output logic                        o_list_write_ready,
    input  logic          [ENTRY_W-1:0] i_list_write_index,
    input  list_entry_t                 i_list_write_entry,
    input  logic                        i_list_done,
    input  logic          [COUNT_W-1:0] i_list_done_count,
    output logic                        o_abandon,
    output logic                        o_fallback_event,
    // ONU reads for the fallback, data in the next cycle
    output logic                        o_onu_read,
    output logic          [  ONU_W-1:0] o_onu_read_index,
    input  onu_entry_t                  i_onu_entry,
    input  logic                        i_onu_bad,
    input  onu_live_t                   i_onu_live,
    // Scrub slot and injection
    input  logic                        i_slot_start,
    input  logic                        i_inject_valid,
    input  logic          [        6:0] i_inject_instance,
    input  logic          [       11:0] i_inject_word,
    input  logic          [        1:0] i_inject_lane,
    input  logic          [        6:0] i_inject_first,
    input  logic          [        6:0] i_inject_second,
    input  logic                        i_inject_two,
    output logic                        o_inject_done,
    // Lanes counted in this cycle, per buffer
    output logic          [  LANES-1:0] o_count_corrected    [2],
    output logic          [  LANES-1:0] o_count_uncorrectable[2],
    output logic          [INDEX_W-1:0] o_count_word         [2],
    output logic          [        1:0] o_scrub_written,
    // Framer stream
    output logic                        o_grant_valid,
    input  logic                        i_grant_ready,
    output grant_t                      o_grant_data,
    output logic                        o_grant_last,
    output logic                        o_grant_fallback,
    // Burst supervisor
    input  logic                        i_supervisor_read,
    input  logic                        i_supervisor_previous,
    input  logic          [ENTRY_W-1:0] i_supervisor_index,
    output list_entry_t                 o_supervisor_entry,
    output list_view_t                  o_current,
    output list_view_t                  o_previous,
    output logic                        o_busy
);

  localparam int unsigned ENTRY_BITS = $bits(list_entry_t);
  localparam int unsigned LANE_W = 49;
  localparam int unsigned CODE_W = code_width(1'b1, ENTRY_BITS, LANE_W);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_W = $bits(grant_t) + 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MASK_ADDR_W = INDEX_W + 1;

  // ===========================================================================
  // Publish state
  // ===========================================================================

  logic                     good_valid_r;
  logic                     good_buffer_r;
  logic       [COUNT_W-1:0] good_count_r;
  logic                     build_open_r;
  logic                     build_complete_r;
  logic                     build_buffer_r;
  logic       [COUNT_W-1:0] build_count_r;
  logic                     in_sync_r;
  list_view_t               next_r;
  list_view_t               current_r;
  list_view_t               previous_r;

  // A stream waits here while the port's previous stream still runs
  logic                     pending_valid_r;
  list_view_t               pending_r;
  logic       [  SFC_W-1:0] pending_count_r;

  logic                     done_now;
  logic                     complete;
  logic       [COUNT_W-1:0] complete_count;
  logic                     sync_drop;
  logic                     deadline;
  logic                     build_begin;
  logic                     build_target;
  logic       [  SFC_W-1:0] next_frame;
  logic                     publish;
  list_view_t               publish_view;
  list_view_t               next_nxt;

  assign done_now         = i_list_done && build_open_r;
  assign complete         = build_complete_r || done_now;
  assign complete_count   = build_complete_r ? build_count_r : i_list_done_count;
  assign sync_drop        = in_sync_r && !i_frame_status.in_sync;
  assign deadline         = i_frame_status.deadline;
  assign next_frame       = i_frame_status.count + 1'b1;
  assign build_target     = good_valid_r ? !good_buffer_r : 1'b0;
  assign build_begin      = i_solve_start && !deadline && !sync_drop && i_frame_status.in_sync;

  assign o_abandon        = (deadline && !complete) || (sync_drop && build_open_r && !done_now);
  assign o_fallback_event = deadline && !complete;

  always_comb begin
    publish_view      = '0;
    publish_view.bank = next_frame[0];
    publish           = 1'b0;
    if (deadline && complete) begin
      publish             = 1'b1;
      publish_view.valid  = 1'b1;
      publish_view.buffer = build_buffer_r;
      publish_view.count  = (ENTRY_W + 1)'(complete_count);
    end else if (deadline && good_valid_r) begin
      publish               = 1'b1;
      publish_view.valid    = 1'b1;
      publish_view.buffer   = good_buffer_r;
      publish_view.count    = (ENTRY_W + 1)'(good_count_r);
      publish_view.fallback = 1'b1;
    end
  end

  always_comb begin
    next_nxt = next_r;
    if (deadline) begin
      next_nxt = publish_view;
    end
    if (sync_drop) begin
      next_nxt = '0;
    end
  end

  // ===========================================================================
  // Stream state
  // ===========================================================================

  logic                          stream_active_r;
  // The view's valid bit is implied by the active stream.
  /* verilator lint_off UNUSEDSIGNAL */
  list_view_t                    stream_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      SFC_W-1:0] stream_count_r;
  logic        [    COUNT_W-1:0] read_index_r;
  logic                          stage1_valid_r;
  logic        [    INDEX_W-1:0] stage1_index_r;
  logic                          stage2_valid_r;
  logic        [    INDEX_W-1:0] stage2_index_r;
  // The window index rides along unread.
  /* verilator lint_off UNUSEDSIGNAL */
  list_entry_t                   stage2_entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          hold_valid_r;
  grant_t                        hold_r;
  logic        [OUT_COUNT_W-1:0] out_count;
  logic                          stream_stop;
  logic                          stream_start;
  logic                          stream_read;
  logic                          stream_end;
  logic                          credit_ok;

  assign stream_stop  = build_begin && ((stream_active_r && (stream_r.buffer == build_target))
      || (pending_valid_r && (pending_r.buffer == build_target)));
  assign stream_start = i_enable && pending_valid_r && !stream_active_r && !stream_stop;

  // ===========================================================================
  // Buffer access: supervisor, then placer, then stream
  // ===========================================================================

  // The supervisor checks the valid bit and count on the view outputs.
  /* verilator lint_off UNUSEDSIGNAL */
  list_view_t                supervisor_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      supervisor_buffer;
  logic        [        1:0] ram_access;
  logic        [        1:0] ram_write;
  logic        [INDEX_W-1:0] ram_addr          [2];
  list_entry_t               ram_rdata         [2];
  logic                      write_take;
  logic                      write_blocked;
  logic                      stream_blocked;

  assign supervisor_view = i_supervisor_previous ? previous_r : current_r;
  assign supervisor_buffer = supervisor_view.buffer;

  assign write_blocked = i_supervisor_read && (supervisor_buffer == build_buffer_r);
  assign o_list_write_ready = !(build_open_r && (write_blocked || i_init));
  assign write_take = i_list_write && build_open_r && !write_blocked && !i_init;

  assign stream_blocked = (i_supervisor_read && (supervisor_buffer == stream_r.buffer))
      || (write_take && (build_buffer_r == stream_r.buffer));

  assign credit_ok = (32'(out_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r)
                      + 32'(hold_valid_r)) < OUT_DEPTH;
  assign stream_read = i_enable && !i_init && stream_active_r && !stream_stop
      && (read_index_r != stream_r.count[COUNT_W-1:0]) && credit_ok && !stream_blocked;

  logic [      1:0] inject_done;
  logic [LANES-1:0] ram_uncorrectable[2];

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic [ENTRY_BITS-1:0] rdata;
    logic [     LANES-1:0] corrected;
    logic [     LANES-1:0] uncorrectable;
    logic [    CODE_W-1:0] code;
    logic                  scrub_read;
    logic [   INDEX_W-1:0] scrub_read_addr;
    logic                  scrub_write;
    logic [   INDEX_W-1:0] scrub_write_addr;
    logic [ENTRY_BITS-1:0] scrub_write_data;
    logic [     LANES-1:0] scrub_write_raw;
    logic [    CODE_W-1:0] scrub_write_code;
    logic                  scrub_counted;
    logic [   INDEX_W-1:0] scrub_counted_addr;
    logic                  access;
    logic                  write;
    logic [   INDEX_W-1:0] addr;
    logic                  read_r;
    logic [   INDEX_W-1:0] read_addr_r;
    logic [ENTRY_BITS-1:0] write_data;

    always_comb begin
      ram_access[buffer] = 1'b0;
      ram_write[buffer]  = 1'b0;
      ram_addr[buffer]   = INDEX_W'(read_index_r);
      if (i_supervisor_read && (supervisor_buffer == 1'(buffer))) begin
        ram_access[buffer] = 1'b1;
        ram_addr[buffer]   = INDEX_W'(i_supervisor_index);
      end else if (write_take && (build_buffer_r == 1'(buffer))) begin
        ram_access[buffer] = 1'b1;
        ram_write[buffer]  = 1'b1;
        ram_addr[buffer]   = INDEX_W'(i_list_write_index);
      end else if (stream_read && (stream_r.buffer == 1'(buffer))) begin
        ram_access[buffer] = 1'b1;
      end
    end

    // The sweep comes first, and scrub accesses take the cycles that the
    // datapath leaves free.
    assign access = ram_access[buffer] || i_init || scrub_read || scrub_write;
    assign write  = ram_write[buffer] || i_init || scrub_write;
    always_comb begin
      write_data = ENTRY_BITS'(i_list_write_entry);
      if (i_init) begin
        write_data = '0;
      end else if (scrub_write) begin
        write_data = scrub_write_data;
      end
    end

    always_comb begin
      addr = ram_addr[buffer];
      if (i_init) begin
        addr = i_init_index;
      end else if (scrub_write) begin
        addr = scrub_write_addr;
      end else if (scrub_read) begin
        addr = scrub_read_addr;
      end
    end

    gdb_ram_scrub #(
        .DEPTH      (LIST_ENTRIES),
        .WIDTH      (ENTRY_BITS),
        .LANE_W     (LANE_W),
        .INSTANCE   (INSTANCE_BASE + buffer),
        .LATENCY    (1),
        .SINGLE_PORT(1'b1)
    ) u_scrub (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_slot_start        (i_slot_start),
        .i_sleep             (i_list_sleep),
        .i_read              (ram_access[buffer] && !ram_write[buffer]),
        .i_read_addr         (ram_addr[buffer]),
        .i_write             (ram_write[buffer] || i_init),
        .i_write_addr        (i_init ? i_init_index : ram_addr[buffer]),
        .i_inject_valid      (i_inject_valid),
        .i_inject_instance   (i_inject_instance),
        .i_inject_word       (i_inject_word),
        .i_inject_lane       (i_inject_lane),
        .i_inject_first      (i_inject_first),
        .i_inject_second     (i_inject_second),
        .i_inject_two        (i_inject_two),
        .i_read_data         (rdata),
        .i_read_corrected    (corrected),
        .i_read_uncorrectable(uncorrectable),
        .i_read_code         (code),
        .o_read              (scrub_read),
        .o_read_addr         (scrub_read_addr),
        .o_write             (scrub_write),
        .o_write_addr        (scrub_write_addr),
        .o_write_data        (scrub_write_data),
        .o_write_raw         (scrub_write_raw),
        .o_write_code        (scrub_write_code),
        .o_counted           (scrub_counted),
        .o_counted_addr      (scrub_counted_addr),
        .o_scrub_write       (o_scrub_written[buffer]),
        .o_inject_done       (inject_done[buffer])
    );

    gdb_ram_sp #(
        .DEPTH (LIST_ENTRIES),
        .WIDTH (ENTRY_BITS),
        .SECDED(1'b1),
        .LANE_W(LANE_W)
    ) u_list (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (i_list_sleep),
        .i_enable            (access),
        .i_write             (write),
        .i_addr              (addr),
        .i_wdata             (write_data),
        .i_write_raw         ((scrub_write && !i_init) ? scrub_write_raw : '0),
        .i_write_code        (scrub_write_code),
        .o_rdata             (rdata),
        .o_read_corrected    (corrected),
        .o_read_uncorrectable(uncorrectable),
        .o_read_code         (code)
    );

    // Every stream, supervisor and scrub read counts its lanes
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r <= 1'b0;
      end else begin
        read_r <= ram_access[buffer] && !ram_write[buffer] && !i_init && !i_list_sleep;
      end
    end

    always_ff @(posedge i_clk) begin
      read_addr_r <= ram_addr[buffer];
    end

    assign o_count_corrected[buffer]     = (read_r || scrub_counted) ? corrected : '0;
    assign o_count_uncorrectable[buffer] = (read_r || scrub_counted) ? uncorrectable : '0;
    assign o_count_word[buffer]          = read_r ? read_addr_r : scrub_counted_addr;

    assign ram_rdata[buffer]             = rdata;
    assign ram_uncorrectable[buffer]     = uncorrectable;
  end

  assign o_inject_done = |inject_done;

  // ===========================================================================
  // Stream pipeline
  // ===========================================================================

  list_entry_t             stage1_entry;
  logic                    stage1_bad;
  logic                    stage2_bad_r;
  logic                    drop_r;
  logic                    dropped;
  logic                    previous_streamed_r;
  logic                    burst_cut;
  logic                    stage2_granted;
  grant_t                  stage2_grant;
  logic                    stage2_stream;
  logic                    out_push;
  grant_t                  out_grant;
  logic                    out_last;
  logic                    out_pop_valid;
  logic        [OUT_W-1:0] out_pop_data;
  logic                    out_push_ready;

  assign stage1_entry = ram_rdata[stream_r.buffer];
  assign stage1_bad = |ram_uncorrectable[stream_r.buffer];
  assign o_onu_read       = i_enable && stage1_valid_r && stream_r.fallback && !stream_stop
      && !stage1_bad;
  assign o_onu_read_index = stage1_entry.grant.onu;

  always_comb begin
    stage2_granted = (stage2_entry_r.grant.kind == GRANT_WINDOW) && window_reserved(
        stream_count_r[PHASE_W-1:0], stage2_entry_r.period_log2, stage2_entry_r.phase) &&
        onu_eligible(i_onu_entry, i_onu_live, stream_count_r) &&
        (stage2_entry_r.grant.size != '0) && !stage2_bad_r && !i_onu_bad;
    stage2_grant = stage2_entry_r.grant;
    if (stream_r.fallback) begin
      stage2_grant.start = transmit_start(stage2_entry_r.rx_position, i_eqd_max - i_onu_live.eqd);
      stage2_grant.frame_tag = stream_count_r[TAG_W-1:0];
      stage2_grant.fallback = 1'b1;
    end
    stage2_stream = stage2_valid_r
        && (stream_r.fallback ? stage2_granted : (!stage2_entry_r.placeholder && !dropped));
  end

  // A bad entry drops the rest of its burst up to the next readable first
  // entry, and the entry streamed just before it ends its burst.
  assign dropped = stage2_bad_r || (drop_r && !stage2_entry_r.grant.first_of_burst);
  assign burst_cut = stage2_valid_r && !stream_r.fallback && stage2_bad_r && previous_streamed_r
      && hold_valid_r;

  assign stream_end = stream_active_r && !stream_stop
      && (read_index_r == stream_r.count[COUNT_W-1:0]) && !stage1_valid_r && !stage2_valid_r;

  always_comb begin
    out_push  = 1'b0;
    out_grant = hold_r;
    out_last  = 1'b0;
    if (i_enable && !stream_stop) begin
      if (stage2_stream && hold_valid_r) begin
        out_push = 1'b1;
      end else if (stream_end && hold_valid_r) begin
        out_push = 1'b1;
        out_last = 1'b1;
      end
    end
  end

  gdb_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .o_push_ready(out_push_ready),
      .i_push_data ({out_last, out_grant.fallback, out_grant}),
      .o_pop_valid (out_pop_valid),
      .i_pop_ready (i_grant_ready),
      .o_pop_data  (out_pop_data),
      .o_count     (out_count)
  );

  // The reset gate sits at the port only, so no word leaves in reset.
  assign o_grant_valid = out_pop_valid && i_rst_n;
  assign {o_grant_last, o_grant_fallback, o_grant_data} = out_pop_data;

  // Fallback view for the supervisor, one bank per frame parity
  logic                   mask_read_data;
  logic                   mask_write;
  logic [MASK_ADDR_W-1:0] mask_write_addr;
  logic [MASK_ADDR_W-1:0] mask_read_addr;

  assign mask_write      = i_enable && stage2_valid_r && stream_r.fallback && !stream_stop;
  assign mask_write_addr = {stream_r.bank, stage2_index_r};
  assign mask_read_addr  = {supervisor_view.bank, INDEX_W'(i_supervisor_index)};

  gdb_ram_1r1w #(
      .DEPTH(2 * LIST_ENTRIES),
      .WIDTH(1)
  ) u_view (
      .i_clk       (i_clk),
      .i_sleep     (i_list_sleep),
      .i_read      (i_supervisor_read),
      .i_read_addr (mask_read_addr),
      .o_read_data (mask_read_data),
      .i_write     (mask_write),
      .i_write_addr(mask_write_addr),
      .i_write_data(stage2_granted)
  );

  // ===========================================================================
  // Supervisor read data
  // ===========================================================================

  logic supervisor_buffer_r;
  logic supervisor_fallback_r;
  logic supervisor_bad;

  assign supervisor_bad = |ram_uncorrectable[supervisor_buffer_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      supervisor_buffer_r   <= 1'b0;
      supervisor_fallback_r <= 1'b0;
    end else if (i_supervisor_read) begin
      supervisor_buffer_r   <= supervisor_buffer;
      supervisor_fallback_r <= supervisor_view.fallback;
    end
  end

  always_comb begin
    o_supervisor_entry = ram_rdata[supervisor_buffer_r];
    if (supervisor_fallback_r) begin
      o_supervisor_entry.grant.fallback = 1'b1;
      o_supervisor_entry.placeholder    = !mask_read_data;
    end
    if (supervisor_bad) begin
      o_supervisor_entry.placeholder = 1'b1;
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================

  // The publish state follows the frame strobes whatever the unit enable, so
  // no deadline or frame start is missed. The stream pipeline below it moves
  // only while the unit is enabled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_valid_r     <= 1'b0;
      good_buffer_r    <= 1'b0;
      good_count_r     <= '0;
      build_open_r     <= 1'b0;
      build_complete_r <= 1'b0;
      build_buffer_r   <= 1'b0;
      build_count_r    <= '0;
      in_sync_r        <= 1'b0;
      next_r           <= '0;
      current_r        <= '0;
      previous_r       <= '0;
      pending_valid_r  <= 1'b0;
      pending_r        <= '0;
      pending_count_r  <= '0;
    end else begin
      in_sync_r <= i_frame_status.in_sync;
      next_r    <= next_nxt;

      // Build
      if (done_now) begin
        build_open_r     <= 1'b0;
        build_complete_r <= 1'b1;
        build_count_r    <= i_list_done_count;
      end
      if (deadline || sync_drop) begin
        build_open_r     <= 1'b0;
        build_complete_r <= 1'b0;
      end
      if (build_begin) begin
        build_open_r     <= 1'b1;
        build_complete_r <= 1'b0;
        build_buffer_r   <= build_target;
      end

      // Publish
      if (deadline && complete) begin
        good_valid_r  <= 1'b1;
        good_buffer_r <= build_buffer_r;
        good_count_r  <= complete_count;
      end

      // Frame start
      if (i_frame_status.frame_start) begin
        previous_r <= current_r;
        current_r  <= next_nxt;
        next_r     <= '0;
      end

      // Stream requests
      if (stream_start) begin
        pending_valid_r <= 1'b0;
      end
      if (stream_stop && pending_valid_r && (pending_r.buffer == build_target)) begin
        pending_valid_r <= 1'b0;
      end
      if (publish) begin
        pending_valid_r <= 1'b1;
        pending_r       <= publish_view;
        pending_count_r <= next_frame;
      end
    end
  end

  // ===========================================================================
  // Stream registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_active_r     <= 1'b0;
      stream_r            <= '0;
      stream_count_r      <= '0;
      read_index_r        <= '0;
      stage1_valid_r      <= 1'b0;
      stage2_valid_r      <= 1'b0;
      hold_valid_r        <= 1'b0;
      drop_r              <= 1'b0;
      previous_streamed_r <= 1'b0;
      stage2_bad_r        <= 1'b0;
    end else if (stream_stop) begin
      stream_active_r <= 1'b0;
      stage1_valid_r  <= 1'b0;
      stage2_valid_r  <= 1'b0;
      hold_valid_r    <= 1'b0;
    end else if (i_enable) begin
      stage1_valid_r <= stream_read;
      stage2_valid_r <= stage1_valid_r;
      if (stage1_valid_r) begin
        stage2_bad_r <= stage1_bad;
      end

      if (stream_read) begin
        read_index_r <= read_index_r + 1'b1;
      end

      if (stage2_stream) begin
        hold_valid_r <= 1'b1;
      end else if (stream_end) begin
        hold_valid_r <= 1'b0;
      end

      if (stage2_valid_r) begin
        previous_streamed_r <= stage2_stream;
        if (stage2_bad_r) begin
          drop_r <= !stream_r.fallback;
        end else if (stage2_entry_r.grant.first_of_burst) begin
          drop_r <= 1'b0;
        end
      end

      if (stream_end) begin
        stream_active_r <= 1'b0;
      end
      if (stream_start) begin
        stream_active_r     <= 1'b1;
        stream_r            <= pending_r;
        stream_count_r      <= pending_count_r;
        read_index_r        <= '0;
        hold_valid_r        <= 1'b0;
        drop_r              <= 1'b0;
        previous_streamed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (stream_read) begin
        stage1_index_r <= INDEX_W'(read_index_r);
      end
      if (stage1_valid_r) begin
        stage2_entry_r <= stage1_entry;
        stage2_index_r <= stage1_index_r;
      end
      if (stage2_stream) begin
        hold_r <= stage2_grant;
      end else if (burst_cut) begin
        hold_r.last_of_burst <= 1'b1;
      end
    end
  end

  assign o_current  = current_r;
  assign o_previous = previous_r;
  assign o_busy     = stream_active_r || pending_valid_r || out_pop_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enabled_while_streaming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stream_active_r || stage1_valid_r || stage2_valid_r |-> i_enable)
  else $error("gdb_grant_output_port: unit enable low while a stream is read");

  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready)
  else $error("gdb_grant_output_port: stream entry pushed into a full FIFO");

  a_grant_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grant_valid && !i_grant_ready |=> o_grant_valid
                   && $stable(
      o_grant_data
  ) && $stable(
      o_grant_last
  ) && $stable(
      o_grant_fallback
  ))
  else $error("gdb_grant_output_port: grant changed before the framer took it");

  a_write_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_take |-> (32'(i_list_write_index) < LIST_ENTRIES))
  else $error("gdb_grant_output_port: list write past the buffer");

  a_build_not_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_take |-> !(good_valid_r && (build_buffer_r == good_buffer_r)))
  else $error("gdb_grant_output_port: build writes the last good list");

  a_done_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_now |-> (32'(i_list_done_count) <= LIST_ENTRIES))
  else $error("gdb_grant_output_port: list count past the buffer");

  a_view_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   current_r.valid |-> (32'(current_r.count) <= LIST_ENTRIES))
  else $error("gdb_grant_output_port: governing list count past the buffer");
`endif

endmodule
