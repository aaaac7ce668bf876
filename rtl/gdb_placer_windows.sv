// =============================================================================
// gdb_placer_windows.sv : window walk and window entry evaluation
// =============================================================================

module gdb_placer_windows
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned FRAME          = FRAME_WORDS,
    parameter  int unsigned WINDOWS        = WINDOWS_PER_PORT,
    parameter  int unsigned PROFILES       = PROFILES_PER_PORT,
    localparam int unsigned SIZE_W         = $clog2(FRAME + 1),
    localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOWS + 1),
    localparam int unsigned PROFILE_SEL_W  = (PROFILES > 1) ? $clog2(PROFILES) : 1
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_enable,
    input  logic                                     i_start,
    input  logic                                     i_stop,
    input  logic          [   SFC_W-1:0]             i_count,
    input  logic          [   EQD_W-1:0]             i_eqd_max,
    input  logic          [  SIZE_W-1:0]             i_serial_start,
    input  logic          [  SIZE_W-1:0]             i_serial_size,
    input  logic          [  SIZE_W-1:0]             i_ranging_start,
    input  logic          [  SIZE_W-1:0]             i_ranging_size,
    input  logic                                     i_serial_open,
    input  logic                                     i_ranging_open,
    input  logic          [   ONU_W-1:0]             i_ranging_onu,
    input  logic          [PROFILES-1:0][SIZE_W-1:0] i_overhead,
    output logic                                     o_window_read,
    output logic          [WINDOW_W-1:0]             o_window_read_index,
    input  window_entry_t                            i_window_entry,
    input  logic                                     i_window_bad,
    output logic                                     o_onu_read_request,
    input  logic                                     i_onu_read_grant,
    output logic          [   ONU_W-1:0]             o_onu_read_index,
    input  onu_entry_t                               i_onu_entry,
    input  logic                                     i_onu_bad,
    input  onu_live_t                                i_onu_live,
    output logic                                     o_hint_read,
    output logic          [ ALLOC_W-1:0]             o_hint_read_alloc,
    input  logic          [  WORD_W-1:0]             i_hint_words,
    output logic                                     o_item_valid,
    input  logic                                     i_item_ready,
    output list_entry_t                              o_item,
    output logic          [  SIZE_W-1:0]             o_item_span_start,
    output logic          [    SIZE_W:0]             o_item_span_end,
    output logic                                     o_item_blocking,
    output logic                                     o_item_entry,
    output logic                                     o_bad_window,
    output logic                                     o_done
);

  // A window, placeholder or discovery entry on its way to the list. The span
  // is the receive interval it reserves when blocking is set. A gap around a
  // bad window word reserves its span without an entry.
  typedef struct packed {
    list_entry_t       entry;
    logic [SIZE_W-1:0] span_start;
    logic [SIZE_W:0]   span_end;
    logic              blocking;
    logic              has_entry;
  } item_t;

  localparam int unsigned WINDOW_FIFO_DEPTH = 4;
  localparam int unsigned ITEM_FIFO_DEPTH = 8;
  localparam int unsigned WINDOW_FIFO_W = 2 + WINDOW_W + $bits(window_entry_t);
  localparam int unsigned ITEM_FIFO_W = 1 + $bits(item_t);
  localparam int unsigned WINDOW_COUNT_FW = $clog2(WINDOW_FIFO_DEPTH + 1);
  localparam int unsigned ITEM_COUNT_FW = $clog2(ITEM_FIFO_DEPTH + 1);

  localparam logic [WINDOW_COUNT_W-1:0] LAST_WINDOW = WINDOW_COUNT_W'(WINDOWS);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  // A start clears the window and item FIFOs, and a window read returning
  // in that cycle is dropped, so nothing of an abandoned walk is left. Stale
  // entries of a walk stopped since its start are dropped at the heads. The
  // epoch tag stays as a second check there.
  logic                                epoch_r;
  logic                                running_r;
  logic          [ WINDOW_COUNT_W-1:0] window_next_r;
  logic                                window_wait_r;
  logic          [       WINDOW_W-1:0] window_wait_index_r;
  logic                                window_wait_epoch_r;

  // Open discovery windows, first in start order at slot 0
  logic                                discovery_valid_r   [2];
  logic                                discovery_serial_r  [2];

  // ===========================================================================
  // Window table reads
  // ===========================================================================

  logic                                walk_clear;
  logic                                window_push;
  logic                                window_push_ready;
  logic          [  WINDOW_FIFO_W-1:0] window_push_data;
  logic                                window_pop_valid;
  logic                                window_pop_ready;
  logic          [  WINDOW_FIFO_W-1:0] window_pop_data;
  logic          [WINDOW_COUNT_FW-1:0] window_count;
  logic                                window_head_epoch;
  logic                                window_head_bad;
  logic          [       WINDOW_W-1:0] window_head_index;
  window_entry_t                       window_head;
  logic                                window_head_valid;
  logic                                window_head_stale;
  logic                                windows_exhausted;
  logic                                window_issue;

  assign window_issue = i_enable && running_r && (window_next_r != LAST_WINDOW)
      && ((32'(window_count) + 32'(window_wait_r)) < WINDOW_FIFO_DEPTH);

  assign o_window_read = window_issue;
  assign o_window_read_index = WINDOW_W'(window_next_r);

  assign walk_clear = i_enable && i_start;
  // A bad word goes on as a marker of a gap, whatever its enable bit holds
  assign window_push = i_enable && window_wait_r && (i_window_entry.enable || i_window_bad)
      && !i_start;
  assign window_push_data = {
    window_wait_epoch_r, i_window_bad, window_wait_index_r, i_window_entry
  };

  gdb_fifo #(
      .WIDTH(WINDOW_FIFO_W),
      .DEPTH(WINDOW_FIFO_DEPTH)
  ) u_window_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (walk_clear),
      .i_push_valid(window_push),
      .o_push_ready(window_push_ready),
      .i_push_data (window_push_data),
      .o_pop_valid (window_pop_valid),
      .i_pop_ready (window_pop_ready),
      .o_pop_data  (window_pop_data),
      .o_count     (window_count)
  );

  assign {window_head_epoch, window_head_bad, window_head_index, window_head} = window_pop_data;

  assign window_head_valid = window_pop_valid && running_r && (window_head_epoch == epoch_r);
  assign window_head_stale = window_pop_valid && !window_head_valid;
  assign windows_exhausted = (window_next_r == LAST_WINDOW) && !window_wait_r
      && (window_count == '0);

  // ===========================================================================
  // Merge by start
  // ===========================================================================

  logic [       SIZE_W-1:0] discovery_start;
  logic                     discovery_first;
  logic                     pick_discovery;
  logic                     pick_window;
  logic                     pick_needs_onu;
  logic                     credit_ok;
  logic                     take;
  logic                     stage1_valid_r;
  logic                     stage2_valid_r;
  logic                     stage3_valid_r;
  logic [ITEM_COUNT_FW-1:0] item_count;

  // ===========================================================================
  // Gaps of bad window words
  // ===========================================================================

  // A gap opens at the end of the last readable window and runs to the start
  // of the next one, or to the frame end. The open discovery windows in it
  // keep their entries, and the pieces between them are reserved items.
  logic                     marker_head;
  logic                     readable_head;
  logic                     marker_pop;
  logic                     gap_open_r;
  logic [         SIZE_W:0] gap_cursor_r;
  logic [         SIZE_W:0] last_end_r;
  logic                     bad_seen_r;
  logic [         SIZE_W:0] gap_target;
  logic                     gap_target_known;
  logic                     gap_piece;
  logic                     gap_close;
  logic                     gap_push;
  logic [         SIZE_W:0] discovery_end;
  logic                     stages_empty;

  assign marker_head = window_head_valid && window_head_bad;
  assign readable_head = window_head_valid && !window_head_bad;
  assign marker_pop = i_enable && marker_head;

  assign discovery_start = discovery_serial_r[0] ? i_serial_start : i_ranging_start;
  assign discovery_end = discovery_serial_r[0] ? ({1'b0, i_serial_start} + {1'b0, i_serial_size})
      : ({1'b0, i_ranging_start} + {1'b0, i_ranging_size});
  assign discovery_first = discovery_valid_r[0] && !marker_head
      && (windows_exhausted
          || (readable_head && (WORD_W'(discovery_start) < window_head.start)));

  always_comb begin
    gap_target = (SIZE_W + 1)'(FRAME);
    if (discovery_first) begin
      gap_target = {1'b0, discovery_start};
    end else if (readable_head) begin
      gap_target = (SIZE_W + 1)'(window_head.start);
    end
  end

  assign gap_target_known = discovery_first || readable_head
      || (windows_exhausted && !discovery_valid_r[0]);
  assign gap_piece = gap_open_r && gap_target_known && (gap_cursor_r < gap_target);
  assign gap_close = gap_open_r && gap_target_known && !gap_piece && !discovery_first;
  assign stages_empty = !stage1_valid_r && !stage2_valid_r && !stage3_valid_r;
  assign gap_push = i_enable && running_r && gap_piece && stages_empty
      && (32'(item_count) < ITEM_FIFO_DEPTH) && !i_start && !i_stop;

  assign pick_discovery = running_r && discovery_first && !gap_piece;
  assign pick_window = running_r && readable_head && !discovery_first && !gap_piece;

  assign pick_needs_onu = pick_window || (pick_discovery && !discovery_serial_r[0]);

  assign credit_ok = (32'(item_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r)
                      + 32'(stage3_valid_r)) < ITEM_FIFO_DEPTH;

  assign o_onu_read_request = i_enable && credit_ok && pick_needs_onu;
  assign o_onu_read_index = pick_window ? window_head.onu : i_ranging_onu;

  assign take = i_enable && credit_ok
      && ((pick_discovery && discovery_serial_r[0]) || (pick_needs_onu && i_onu_read_grant));

  assign o_hint_read = take && pick_window;
  assign o_hint_read_alloc = window_head.alloc;

  assign window_pop_ready = i_enable && (window_head_stale || marker_head || (take && pick_window));

  // ===========================================================================
  // Stage 1: table reads in flight
  // ===========================================================================

  item_kind_e                   stage1_kind_r;
  logic          [WINDOW_W-1:0] stage1_index_r;
  window_entry_t                stage1_window_r;
  logic                         stage1_epoch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else if (i_enable) begin
      stage1_valid_r <= take && !i_start && !i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && take) begin
      stage1_kind_r   <= pick_window ? ITEM_WINDOW :
          (discovery_serial_r[0] ? ITEM_SERIAL : ITEM_RANGING);
      stage1_index_r <= window_head_index;
      stage1_window_r <= window_head;
      stage1_epoch_r <= epoch_r;
    end
  end

  // ===========================================================================
  // Stage 2: read data captured
  // ===========================================================================

  item_kind_e                   stage2_kind_r;
  logic          [WINDOW_W-1:0] stage2_index_r;
  // The enable and reserved bits ride along unread, to keep the entry whole.
  /* verilator lint_off UNUSEDSIGNAL */
  window_entry_t                stage2_window_r;
  /* verilator lint_on UNUSEDSIGNAL */
  onu_entry_t                   stage2_onu_r;
  logic                         stage2_onu_bad_r;
  onu_live_t                    stage2_live_r;
  logic          [  WORD_W-1:0] stage2_hint_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r   <= 1'b0;
      stage2_onu_bad_r <= 1'b0;
    end else if (i_enable) begin
      stage2_valid_r <= stage1_valid_r && (stage1_epoch_r == epoch_r) && running_r
          && !i_start && !i_stop;
      if (stage1_valid_r) begin
        stage2_onu_bad_r <= i_onu_bad;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && stage1_valid_r) begin
      stage2_kind_r   <= stage1_kind_r;
      stage2_index_r  <= stage1_index_r;
      stage2_window_r <= stage1_window_r;
      stage2_onu_r    <= i_onu_entry;
      stage2_live_r   <= i_onu_live;
      stage2_hint_r   <= i_hint_words;
    end
  end

  // ===========================================================================
  // Stage 3: overhead, eligibility and phase
  // ===========================================================================

  logic       [   SIZE_W-1:0] overhead;
  logic       [   SIZE_W-1:0] window_room;

  item_kind_e                 stage3_kind_r;
  logic       [ WINDOW_W-1:0] stage3_index_r;
  logic       [  ALLOC_W-1:0] stage3_alloc_r;
  logic       [    ONU_W-1:0] stage3_onu_r;
  logic       [PROFILE_W-1:0] stage3_profile_r;
  logic       [ PERIOD_W-1:0] stage3_period_r;
  logic       [  PHASE_W-1:0] stage3_phase_r;
  logic                       stage3_latency_r;
  logic                       stage3_granted_r;
  logic                       stage3_onu_bad_r;
  logic                       stage3_reserved_r;
  logic       [   SIZE_W-1:0] stage3_room_r;
  logic       [   WORD_W-1:0] stage3_hint_r;
  logic       [   SIZE_W-1:0] stage3_rx_r;
  logic       [    EQD_W-1:0] stage3_offset_r;
  logic       [   SIZE_W-1:0] stage3_span_start_r;
  logic       [     SIZE_W:0] stage3_span_end_r;

  // A bad ONU entry gives a placeholder of size 0 with profile 0
  logic       [PROFILE_W-1:0] stage2_profile;

  assign stage2_profile = stage2_onu_bad_r ? '0 : stage2_onu_r.profile;
  assign overhead = i_overhead[PROFILE_SEL_W'(stage2_profile)];
  assign window_room = (stage2_window_r.size > WORD_W'(overhead)) ?
      SIZE_W'(stage2_window_r.size) - overhead : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_valid_r   <= 1'b0;
      stage3_onu_bad_r <= 1'b0;
    end else if (i_enable) begin
      stage3_valid_r <= stage2_valid_r && running_r && !i_start && !i_stop;
      if (stage2_valid_r) begin
        stage3_onu_bad_r <= stage2_onu_bad_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && stage2_valid_r) begin
      stage3_kind_r     <= stage2_kind_r;
      stage3_index_r    <= stage2_index_r;
      stage3_alloc_r    <= '0;
      stage3_onu_r      <= '0;
      stage3_profile_r  <= '0;
      stage3_period_r   <= '0;
      stage3_phase_r    <= '0;
      stage3_latency_r  <= 1'b0;
      stage3_granted_r  <= 1'b1;
      stage3_reserved_r <= 1'b1;
      stage3_room_r     <= '0;
      stage3_hint_r     <= stage2_hint_r;
      stage3_offset_r   <= i_eqd_max;
      case (stage2_kind_r)
        ITEM_WINDOW: begin
          stage3_alloc_r <= stage2_window_r.alloc;
          stage3_onu_r <= stage2_window_r.onu;
          stage3_profile_r <= stage2_profile;
          stage3_period_r <= stage2_window_r.period_log2;
          stage3_phase_r <= stage2_window_r.phase;
          stage3_latency_r <= (stage2_window_r.kind == WINDOW_LC);
          stage3_reserved_r <= window_reserved(
              i_count[PHASE_W-1:0], stage2_window_r.period_log2, stage2_window_r.phase
          );
          stage3_granted_r <= window_reserved(
              i_count[PHASE_W-1:0], stage2_window_r.period_log2, stage2_window_r.phase
          ) && onu_eligible(
              stage2_onu_r, stage2_live_r, i_count
          ) && !stage2_onu_bad_r;
          stage3_room_r <= stage2_onu_bad_r ? '0 : window_room;
          stage3_rx_r <= SIZE_W'(stage2_window_r.start) + overhead;
          stage3_offset_r <= i_eqd_max - stage2_live_r.eqd;
          stage3_span_start_r <= SIZE_W'(stage2_window_r.start);
          stage3_span_end_r <= {1'b0, SIZE_W'(stage2_window_r.start)}
              + {1'b0, SIZE_W'(stage2_window_r.size)};
        end
        ITEM_SERIAL: begin
          stage3_room_r       <= i_serial_size;
          stage3_rx_r         <= i_serial_start;
          stage3_span_start_r <= i_serial_start;
          stage3_span_end_r   <= {1'b0, i_serial_start} + {1'b0, i_serial_size};
        end
        default: begin
          stage3_onu_r        <= i_ranging_onu;
          stage3_profile_r    <= stage2_profile;
          stage3_room_r       <= i_ranging_size;
          stage3_rx_r         <= i_ranging_start;
          stage3_span_start_r <= i_ranging_start;
          stage3_span_end_r   <= {1'b0, i_ranging_start} + {1'b0, i_ranging_size};
        end
      endcase
    end
  end

  // ===========================================================================
  // Entry assembly
  // ===========================================================================

  logic         [     SIZE_W-1:0] item_size;
  item_t                          item;
  logic                           item_push;
  logic                           item_push_ready;
  logic                           item_pop_valid;
  logic                           item_pop_ready;
  logic         [ITEM_FIFO_W-1:0] item_pop_data;
  logic                           item_head_epoch;
  item_t                          item_head;
  logic                           item_head_stale;

  assign item_size = (stage3_latency_r && (stage3_hint_r < WORD_W'(stage3_room_r))) ?
      SIZE_W'(stage3_hint_r) : stage3_room_r;

  always_comb begin
    item                            = '0;
    item.entry.grant.frame_tag      = i_count[TAG_W-1:0];
    item.entry.grant.first_of_burst = 1'b1;
    item.entry.grant.last_of_burst  = 1'b1;
    item.entry.grant.profile        = stage3_profile_r;
    item.entry.grant.size           = WORD_W'(item_size);
    item.entry.grant.start          = transmit_start(WORD_W'(stage3_rx_r), stage3_offset_r);
    item.entry.grant.onu            = stage3_onu_r;
    item.entry.grant.alloc          = stage3_alloc_r;
    item.entry.rx_position          = WORD_W'(stage3_rx_r);
    item.span_start                 = stage3_span_start_r;
    item.span_end                   = stage3_span_end_r;
    item.blocking                   = stage3_reserved_r;
    item.has_entry                  = 1'b1;
    case (stage3_kind_r)
      ITEM_WINDOW: begin
        item.entry.grant.kind  = GRANT_WINDOW;
        item.entry.placeholder = !(stage3_granted_r && (item_size != '0));
        item.entry.window      = stage3_index_r;
        item.entry.period_log2 = stage3_period_r;
        item.entry.phase       = stage3_phase_r;
      end
      ITEM_SERIAL: begin
        item.entry.grant.kind = GRANT_SERIAL;
      end
      default: begin
        item.entry.grant.kind  = GRANT_RANGING;
        item.entry.placeholder = stage3_onu_bad_r;
      end
    endcase
  end

  item_t gap_item;

  always_comb begin
    gap_item            = '0;
    gap_item.span_start = SIZE_W'(gap_cursor_r);
    gap_item.span_end   = gap_target;
    gap_item.blocking   = 1'b1;
  end

  assign item_push = i_enable && stage3_valid_r && running_r && !i_start && !i_stop;

  gdb_fifo #(
      .WIDTH(ITEM_FIFO_W),
      .DEPTH(ITEM_FIFO_DEPTH)
  ) u_item_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (walk_clear),
      .i_push_valid(item_push || gap_push),
      .o_push_ready(item_push_ready),
      .i_push_data ({epoch_r, gap_push ? gap_item : item}),
      .o_pop_valid (item_pop_valid),
      .i_pop_ready (item_pop_ready),
      .o_pop_data  (item_pop_data),
      .o_count     (item_count)
  );

  assign {item_head_epoch, item_head} = item_pop_data;
  assign item_head_stale = item_pop_valid && !(running_r && (item_head_epoch == epoch_r));

  assign o_item_valid = item_pop_valid && !item_head_stale;
  assign o_item            = item_head.entry;
  assign o_item_span_start = item_head.span_start;
  assign o_item_span_end   = item_head.span_end;
  assign o_item_blocking   = item_head.blocking;
  assign o_item_entry      = item_head.has_entry;
  assign o_bad_window      = bad_seen_r;
  assign item_pop_ready = i_enable && (item_head_stale || i_item_ready);

  assign o_done = running_r && windows_exhausted && !discovery_valid_r[0] && !gap_open_r
      && !stage1_valid_r && !stage2_valid_r && !stage3_valid_r && (item_count == '0);

  // ===========================================================================
  // Walk control
  // ===========================================================================

  logic serial_first;

  assign serial_first = !i_ranging_open || (i_serial_start < i_ranging_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_open_r <= 1'b0;
      bad_seen_r <= 1'b0;
    end else if (i_enable) begin
      if (i_start) begin
        gap_open_r <= 1'b0;
        bad_seen_r <= 1'b0;
      end else if (i_stop) begin
        gap_open_r <= 1'b0;
      end else if (marker_pop) begin
        gap_open_r <= 1'b1;
        bad_seen_r <= 1'b1;
      end else if (gap_close) begin
        gap_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (i_start) begin
        last_end_r <= '0;
      end else if (take && pick_window) begin
        last_end_r <= (SIZE_W + 1)'(window_head.start) + (SIZE_W + 1)'(window_head.size);
      end
      if (marker_pop && !gap_open_r) begin
        gap_cursor_r <= last_end_r;
      end else if (gap_push) begin
        gap_cursor_r <= gap_target;
      end else if (take && pick_discovery) begin
        gap_cursor_r <= discovery_end;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r               <= 1'b0;
      running_r             <= 1'b0;
      window_next_r         <= '0;
      window_wait_r         <= 1'b0;
      window_wait_index_r   <= '0;
      window_wait_epoch_r   <= 1'b0;
      discovery_valid_r[0]  <= 1'b0;
      discovery_valid_r[1]  <= 1'b0;
      discovery_serial_r[0] <= 1'b0;
      discovery_serial_r[1] <= 1'b0;
    end else if (i_enable) begin
      window_wait_r       <= window_issue && !i_start && !i_stop;
      window_wait_index_r <= WINDOW_W'(window_next_r);
      window_wait_epoch_r <= epoch_r;

      if (i_start) begin
        epoch_r               <= !epoch_r;
        running_r             <= 1'b1;
        window_next_r         <= '0;
        discovery_valid_r[0]  <= i_serial_open || i_ranging_open;
        discovery_valid_r[1]  <= i_serial_open && i_ranging_open;
        discovery_serial_r[0] <= i_serial_open && serial_first;
        discovery_serial_r[1] <= i_serial_open && !serial_first;
      end else if (i_stop) begin
        running_r            <= 1'b0;
        discovery_valid_r[0] <= 1'b0;
        discovery_valid_r[1] <= 1'b0;
      end else begin
        if (window_issue) begin
          window_next_r <= window_next_r + 1'b1;
        end
        if (take && pick_discovery) begin
          discovery_valid_r[0]  <= discovery_valid_r[1];
          discovery_serial_r[0] <= discovery_serial_r[1];
          discovery_valid_r[1]  <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_window_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_push |-> window_push_ready)
  else $error("gdb_placer_windows: window read returned into a full FIFO");

  a_item_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_push |-> item_push_ready)
  else $error("gdb_placer_windows: item pushed into a full FIFO");

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pick_window && pick_discovery))
  else $error("gdb_placer_windows: window and discovery picked together");

  a_gap_push_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_push |-> !item_push)
  else $error("gdb_placer_windows: gap and item pushed together");

  a_gap_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   gap_push |-> (gap_cursor_r < gap_target) && (gap_target <= (SIZE_W + 1)'(FRAME)))
  else $error("gdb_placer_windows: gap item from %0d to %0d", gap_cursor_r, gap_target);
`endif

endmodule
