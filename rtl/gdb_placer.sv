// =============================================================================
// gdb_placer.sv : timeline placer, ONU bursts between reserved windows
// =============================================================================

module gdb_placer
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned PORTS        = NUM_PORTS,
    parameter  int unsigned FRAME        = FRAME_WORDS,
    parameter  int unsigned WINDOWS      = WINDOWS_PER_PORT,
    parameter  int unsigned PROFILES     = PROFILES_PER_PORT,
    parameter  int unsigned LIST_ENTRIES = GRANTS_PER_LIST,
    localparam int unsigned PORT_SEL_W   = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned COUNT_W      = $clog2(LIST_ENTRIES + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_enable,
    // Solver
    input  logic                                        i_solve_start,
    input  logic           [  PORT_W-1:0]               i_solve_port,
    input  logic                                        i_record_valid,
    output logic                                        o_record_ready,
    input  grant_record_t                               i_record,
    input  logic           [   PORTS-1:0]               i_abandon,
    // Frame timers and settings
    input  frame_status_t  [   PORTS-1:0]               i_frame_status,
    input  port_cfg_t      [   PORTS-1:0]               i_port_cfg,
    input  profile_entry_t [   PORTS-1:0][PROFILES-1:0] i_profiles,
    input  logic           [   PORTS-1:0]               i_serial_open,
    input  logic           [   PORTS-1:0]               i_ranging_open,
    input  logic           [   PORTS-1:0][   ONU_W-1:0] i_ranging_onu,
    // Register unit reads, data in the next cycle
    output logic                                        o_window_read,
    output logic           [  PORT_W-1:0]               o_window_read_port,
    output logic           [WINDOW_W-1:0]               o_window_read_index,
    input  window_entry_t                               i_window_entry,
    input  logic                                        i_window_read_bad,
    output logic                                        o_onu_read,
    output logic           [  PORT_W-1:0]               o_onu_read_port,
    output logic           [   ONU_W-1:0]               o_onu_read_index,
    input  onu_entry_t                                  i_onu_entry,
    input  logic                                        i_onu_read_bad,
    input  onu_live_t                                   i_onu_live,
    // Latched hints, data in the next cycle
    output logic                                        o_hint_read,
    output logic           [  PORT_W-1:0]               o_hint_read_port,
    output logic           [ ALLOC_W-1:0]               o_hint_read_alloc,
    input  logic           [  WORD_W-1:0]               i_hint_words,
    // List writes to the grant output
    output logic                                        o_list_write,
    input  logic                                        i_list_write_ready,
    output logic           [  PORT_W-1:0]               o_list_write_port,
    output logic           [ ENTRY_W-1:0]               o_list_write_index,
    output list_entry_t                                 o_list_write_entry,
    output logic                                        o_list_done,
    output logic           [  PORT_W-1:0]               o_list_done_port,
    output logic           [ COUNT_W-1:0]               o_list_done_count,
    // Status
    output logic           [   PORTS-1:0]               o_fault,
    output logic                                        o_busy
);

  // Sizes hold up to the frame, and a position also holds a burst end past it
  localparam int unsigned SIZE_W = $clog2(FRAME + 1);
  localparam int unsigned POSITION_W = SIZE_W + 2;

  // A grant record with its size narrowed to the frame
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [ONU_W-1:0]   onu;
    logic [SIZE_W-1:0]  words;
    logic               report;
    logic               mgmt;
    logic               onu_first;
    logic               onu_last;
    logic               last;
  } record_t;

  // A grant record with the values of its ONU looked up
  typedef struct packed {
    record_t              record;
    logic [SIZE_W-1:0]    overhead;
    logic [SIZE_W-1:0]    header;    // overhead plus management words
    logic [EQD_W-1:0]     offset;    // eqd_max - eqd
    logic [PROFILE_W-1:0] profile;
    logic                 bad;       // ONU entry unreadable, records not placed
  } staged_record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned IN_FIFO_DEPTH = 2;
  localparam int unsigned STAGED_FIFO_DEPTH = 4;
  localparam int unsigned IN_FIFO_W = RECORD_W;
  localparam int unsigned IN_COUNT_W = $clog2(IN_FIFO_DEPTH + 1);
  localparam int unsigned STAGED_COUNT_W = $clog2(STAGED_FIFO_DEPTH + 1);
  localparam int unsigned PROFILE_SEL_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;

  localparam logic [POSITION_W-1:0] FRAME_END = POSITION_W'(FRAME);
  localparam logic [COUNT_W-1:0] FULL_LIST = COUNT_W'(LIST_ENTRIES);

  localparam int unsigned STAGED_FIFO_W = $bits(staged_record_t);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_PLACE,
    STATE_JUMP,
    STATE_FLUSH,
    STATE_CLOSE
  } state_e;

  state_e                               state_r;
  logic                                 running;
  logic                                 stop;

  // ===========================================================================
  // Solve context
  // ===========================================================================

  logic      [  PORT_W-1:0]             port_r;
  logic      [   SFC_W-1:0]             count_r;
  logic      [   EQD_W-1:0]             eqd_max_r;
  logic      [  SIZE_W-1:0]             min_grant_r;
  logic      [  SIZE_W-1:0]             mgmt_words_r;
  logic      [  SIZE_W-1:0]             serial_start_r;
  logic      [  SIZE_W-1:0]             serial_size_r;
  logic      [  SIZE_W-1:0]             ranging_start_r;
  logic      [  SIZE_W-1:0]             ranging_size_r;
  logic                                 serial_open_r;
  logic                                 ranging_open_r;
  logic      [   ONU_W-1:0]             ranging_onu_r;
  logic      [PROFILES-1:0][SIZE_W-1:0] overhead_r;
  logic                                 walk_start_r;
  logic                                 solve_request;
  logic                                 solve_begin;

  // Only the placement settings are taken from the port's configuration.
  /* verilator lint_off UNUSEDSIGNAL */
  port_cfg_t                            start_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign start_cfg     = i_port_cfg[PORT_SEL_W'(i_solve_port)];
  assign solve_request = i_solve_start && !i_abandon[PORT_SEL_W'(i_solve_port)];
  assign solve_begin   = i_enable && solve_request;
  assign stop          = i_enable && (state_r != STATE_IDLE) && i_abandon[PORT_SEL_W'(port_r)];
  assign running       = (state_r != STATE_IDLE);

  // Not reset: read only while a solve runs, and loaded at its start
  always_ff @(posedge i_clk) begin
    if (solve_begin) begin
      port_r          <= i_solve_port;
      count_r         <= i_frame_status[PORT_SEL_W'(i_solve_port)].count + 1'b1;
      eqd_max_r       <= start_cfg.eqd_max;
      min_grant_r     <= SIZE_W'(start_cfg.min_grant);
      mgmt_words_r    <= SIZE_W'(start_cfg.mgmt_words);
      serial_start_r  <= SIZE_W'(start_cfg.serial_start);
      serial_size_r   <= SIZE_W'(start_cfg.serial_size);
      ranging_start_r <= SIZE_W'(start_cfg.ranging_start);
      ranging_size_r  <= SIZE_W'(start_cfg.ranging_size);
      serial_open_r   <= i_serial_open[PORT_SEL_W'(i_solve_port)];
      ranging_open_r  <= i_ranging_open[PORT_SEL_W'(i_solve_port)];
      ranging_onu_r   <= i_ranging_onu[PORT_SEL_W'(i_solve_port)];
      for (int profile = 0; profile < PROFILES; profile++) begin
        overhead_r[profile] <= SIZE_W'(
            profile_overhead(i_profiles[PORT_SEL_W'(i_solve_port)][profile])
        );
      end
    end
  end

  // ===========================================================================
  // Window walk
  // ===========================================================================

  logic                     window_onu_request;
  logic                     window_onu_grant;
  logic         [ONU_W-1:0] window_onu_index;
  logic                     item_valid;
  logic                     item_ready;
  list_entry_t              item;
  logic        [SIZE_W-1:0] item_span_start;
  logic        [  SIZE_W:0] item_span_end;
  logic                     item_blocking;
  logic                     item_entry;
  logic                     bad_window;
  logic                     items_done;

  gdb_placer_windows #(
      .FRAME   (FRAME),
      .WINDOWS (WINDOWS),
      .PROFILES(PROFILES)
  ) u_windows (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_start            (walk_start_r && !stop),
      .i_stop             (stop),
      .i_count            (count_r),
      .i_eqd_max          (eqd_max_r),
      .i_serial_start     (serial_start_r),
      .i_serial_size      (serial_size_r),
      .i_ranging_start    (ranging_start_r),
      .i_ranging_size     (ranging_size_r),
      .i_serial_open      (serial_open_r),
      .i_ranging_open     (ranging_open_r),
      .i_ranging_onu      (ranging_onu_r),
      .i_overhead         (overhead_r),
      .o_window_read      (o_window_read),
      .o_window_read_index(o_window_read_index),
      .i_window_entry     (i_window_entry),
      .i_window_bad       (i_window_read_bad),
      .o_onu_read_request (window_onu_request),
      .i_onu_read_grant   (window_onu_grant),
      .o_onu_read_index   (window_onu_index),
      .i_onu_entry        (i_onu_entry),
      .i_onu_bad          (i_onu_read_bad),
      .i_onu_live         (i_onu_live),
      .o_hint_read        (o_hint_read),
      .o_hint_read_alloc  (o_hint_read_alloc),
      .i_hint_words       (i_hint_words),
      .o_item_valid       (item_valid),
      .i_item_ready       (item_ready),
      .o_item             (item),
      .o_item_span_start  (item_span_start),
      .o_item_span_end    (item_span_end),
      .o_item_blocking    (item_blocking),
      .o_item_entry       (item_entry),
      .o_bad_window       (bad_window),
      .o_done             (items_done)
  );

  assign o_window_read_port = port_r;
  assign o_hint_read_port   = port_r;

  // ===========================================================================
  // Record intake
  // ===========================================================================

  // A solve start clears the intake and staged FIFOs, so no record of an
  // abandoned solve outlives it, and a head is dropped as stale only while
  // the placer takes no records.
  logic                           in_push;
  logic                           in_push_ready;
  logic                           in_pop_valid;
  logic                           in_pop_ready;
  // The intake FIFO level is not needed, because its ready is registered.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [IN_COUNT_W-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */
  record_t                        in_record;
  record_t                        in_head;
  logic                           in_head_stale;
  logic                           intake;

  always_comb begin
    in_record.alloc     = i_record.alloc;
    in_record.onu       = i_record.onu;
    in_record.words     = SIZE_W'(i_record.words);
    in_record.report    = i_record.report;
    in_record.mgmt      = i_record.mgmt;
    in_record.onu_first = i_record.onu_first;
    in_record.onu_last  = i_record.onu_last;
    in_record.last      = i_record.last;
  end

  assign in_push        = i_record_valid && o_record_ready;
  assign o_record_ready = in_push_ready && i_enable;

  gdb_fifo #(
      .WIDTH(IN_FIFO_W),
      .DEPTH(IN_FIFO_DEPTH)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (solve_begin),
      .i_push_valid(in_push),
      .o_push_ready(in_push_ready),
      .i_push_data (in_record),
      .o_pop_valid (in_pop_valid),
      .i_pop_ready (in_pop_ready),
      .o_pop_data  (in_head),
      .o_count     (in_count)
  );

  assign in_head_stale = in_pop_valid && !(state_r == STATE_PLACE || state_r == STATE_JUMP);

  // ===========================================================================
  // ONU lookup: two fixed stages into the staged FIFO
  // ===========================================================================

  logic                               lookup1_valid_r;
  record_t                            lookup1_record_r;
  logic                               lookup2_valid_r;
  record_t                            lookup2_record_r;
  logic          [     PROFILE_W-1:0] lookup2_profile_r;
  logic                               lookup2_bad_r;
  logic          [         EQD_W-1:0] lookup2_eqd_r;
  logic          [STAGED_COUNT_W-1:0] staged_count;
  logic                               lookup_credit;

  assign lookup_credit = (32'(staged_count) + 32'(lookup1_valid_r) + 32'(lookup2_valid_r))
      < STAGED_FIFO_DEPTH;
  // The intake takes the start request before the enable, which the intake
  // holds already, so it stays off the fan-out of the solve start.
  assign intake = i_enable && in_pop_valid && !in_head_stale && lookup_credit && !stop
      && !solve_request;
  assign in_pop_ready = i_enable && (in_head_stale || intake);

  // Records have the read port first, so the window walk never holds them.
  logic record_lookup;

  assign record_lookup    = intake && in_head.onu_first;
  assign o_onu_read       = record_lookup || window_onu_request;
  assign window_onu_grant = !record_lookup;
  assign o_onu_read_port  = port_r;
  assign o_onu_read_index = record_lookup ? in_head.onu : window_onu_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup1_valid_r <= 1'b0;
      lookup2_valid_r <= 1'b0;
    end else if (i_enable) begin
      lookup1_valid_r <= intake;
      lookup2_valid_r <= lookup1_valid_r && !stop && !solve_begin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && intake) begin
      lookup1_record_r <= in_head;
    end
    if (i_enable && lookup1_valid_r) begin
      lookup2_record_r  <= lookup1_record_r;
      lookup2_profile_r <= i_onu_entry.profile;
      lookup2_eqd_r     <= i_onu_live.eqd;
    end
  end

  // Group values carry from the first record of an ONU to the rest
  logic           [   SIZE_W-1:0] group_overhead_r;
  logic           [    EQD_W-1:0] group_offset_r;
  logic           [PROFILE_W-1:0] group_profile_r;
  logic                           group_bad_r;
  staged_record_t                 staged;
  logic                           staged_push;
  logic                           staged_push_ready;

  always_comb begin
    staged.record = lookup2_record_r;
    if (lookup2_record_r.onu_first) begin
      staged.overhead = overhead_r[PROFILE_SEL_W'(lookup2_profile_r)];
      staged.offset   = eqd_max_r - lookup2_eqd_r;
      staged.profile  = lookup2_profile_r;
      staged.bad      = lookup2_bad_r;
    end else begin
      staged.overhead = group_overhead_r;
      staged.offset   = group_offset_r;
      staged.profile  = group_profile_r;
      staged.bad      = group_bad_r;
    end
    staged.header = staged.overhead
        + ((lookup2_record_r.onu_first && lookup2_record_r.mgmt) ? mgmt_words_r : '0);
  end

  assign staged_push = i_enable && lookup2_valid_r && !stop && !solve_begin;

  always_ff @(posedge i_clk) begin
    if (staged_push && lookup2_record_r.onu_first) begin
      group_overhead_r <= staged.overhead;
      group_offset_r   <= staged.offset;
      group_profile_r  <= staged.profile;
    end
  end

  logic                               staged_pop_valid;
  logic                               staged_pop_ready;
  staged_record_t                     staged_head;
  logic                               staged_head_stale;

  gdb_fifo #(
      .WIDTH(STAGED_FIFO_W),
      .DEPTH(STAGED_FIFO_DEPTH)
  ) u_staged_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (solve_begin),
      .i_push_valid(staged_push),
      .o_push_ready(staged_push_ready),
      .i_push_data (staged),
      .o_pop_valid (staged_pop_valid),
      .i_pop_ready (staged_pop_ready),
      .o_pop_data  (staged_head),
      .o_count     (staged_count)
  );

  assign staged_head_stale = staged_pop_valid && !running;

  // ===========================================================================
  // Current record
  // ===========================================================================

  logic                  current_valid_r;
  logic [   ALLOC_W-1:0] current_alloc_r;
  logic [     ONU_W-1:0] current_onu_r;
  logic                  current_report_r;
  logic                  current_first_r;
  logic                  current_last_r;
  logic [    SIZE_W-1:0] current_size_r;
  logic                  current_mgmt_r;
  logic [    SIZE_W-1:0] current_overhead_r;
  logic [    SIZE_W-1:0] current_header_r;
  logic [     EQD_W-1:0] current_offset_r;
  logic [ PROFILE_W-1:0] current_profile_r;
  logic                  current_bad_r;
  logic [POSITION_W-1:0] need_mgmt_r;
  logic [POSITION_W-1:0] need_fresh_r;
  logic [POSITION_W-1:0] least_mgmt_r;
  logic [POSITION_W-1:0] least_fresh_r;
  logic                  current_done;
  logic                  current_load;

  assign current_load = i_enable && staged_pop_valid && !staged_head_stale
      && (!current_valid_r || current_done) && (state_r == STATE_PLACE) && !stop;
  assign staged_pop_ready = i_enable && (staged_head_stale || current_load);

  // The bad flags of the ONU lookup follow a record to its placement
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup2_bad_r <= 1'b0;
      group_bad_r   <= 1'b0;
      current_bad_r <= 1'b0;
    end else if (i_enable) begin
      if (lookup1_valid_r) begin
        lookup2_bad_r <= i_onu_read_bad;
      end
      if (staged_push && lookup2_record_r.onu_first) begin
        group_bad_r <= lookup2_bad_r;
      end
      if (current_load) begin
        current_bad_r <= staged_head.bad;
      end
    end
  end

  // ===========================================================================
  // Placement step
  // ===========================================================================

  logic                  continues;
  logic [    SIZE_W-1:0] header;
  logic [POSITION_W-1:0] cursor_r;
  logic                  open_r;
  logic [POSITION_W-1:0] rx_position;
  logic [POSITION_W-1:0] burst_end;
  logic [POSITION_W-1:0] limit;
  logic                  fits;
  logic                  cut_fits;
  logic                  decide;
  logic [    SIZE_W-1:0] cut_words;
  logic [POSITION_W-1:0] rest_words;
  logic [    SIZE_W-1:0] carried_size;
  logic                  dropping_r;
  logic                  fault_seen_r;

  assign continues = open_r && !current_first_r;
  assign header = continues ? '0 : (current_mgmt_r ? current_header_r : current_overhead_r);

  assign limit = item_valid ? POSITION_W'(item_span_start) : FRAME_END;
  assign rx_position = cursor_r + POSITION_W'(header);
  assign decide = item_valid || items_done;

  // Burst ends and fit tests of the three burst lengths
  logic [POSITION_W-1:0] end_continue;
  logic [POSITION_W-1:0] end_mgmt;
  logic [POSITION_W-1:0] end_fresh;
  logic                  fits_continue;
  logic                  fits_mgmt;
  logic                  fits_fresh;
  logic                  cut_fits_continue;
  logic                  cut_fits_mgmt;
  logic                  cut_fits_fresh;

  assign end_continue      = cursor_r + POSITION_W'(current_size_r);
  assign end_mgmt          = cursor_r + need_mgmt_r;
  assign end_fresh         = cursor_r + need_fresh_r;
  assign fits_continue     = end_continue <= limit;
  assign fits_mgmt         = end_mgmt <= limit;
  assign fits_fresh        = end_fresh <= limit;
  assign cut_fits_continue = (cursor_r + POSITION_W'(min_grant_r)) <= limit;
  assign cut_fits_mgmt     = (cursor_r + least_mgmt_r) <= limit;
  assign cut_fits_fresh    = (cursor_r + least_fresh_r) <= limit;

  // The open flag selects after the compares, so it stays off the adders.
  // The selects are written as and-or terms, because synthesis shares the
  // adders of a multiplexer's inputs and would put the flag back in front.
  logic select_continue;
  logic select_mgmt;
  logic select_fresh;

  assign select_continue = continues;
  assign select_mgmt     = !continues && current_mgmt_r;
  assign select_fresh    = !continues && !current_mgmt_r;

  assign burst_end = ({POSITION_W{select_continue}} & end_continue)
      | ({POSITION_W{select_mgmt}} & end_mgmt) | ({POSITION_W{select_fresh}} & end_fresh);
  assign fits = (select_continue && fits_continue) || (select_mgmt && fits_mgmt)
      || (select_fresh && fits_fresh);
  assign cut_fits = (select_continue && cut_fits_continue) || (select_mgmt && cut_fits_mgmt)
      || (select_fresh && cut_fits_fresh);

  assign cut_words = SIZE_W'(limit - rx_position);
  assign rest_words = burst_end - limit;
  assign carried_size = (rest_words > POSITION_W'(min_grant_r)) ? SIZE_W'(rest_words) : min_grant_r;

  // ===========================================================================
  // Entry hold and write register
  // ===========================================================================

  // An entry waits in the hold register until the next entry shows whether
  // it ends its burst.
  logic                      hold_valid_r;
  list_entry_t               hold_r;
  logic        [ENTRY_W-1:0] hold_index_r;
  logic                      write_valid_r;
  list_entry_t               write_entry_r;
  logic        [ENTRY_W-1:0] write_index_r;
  logic        [COUNT_W-1:0] entries_r;
  logic                      write_free;
  logic                      emit_ready;
  logic                      emit;
  list_entry_t               emit_entry;
  logic                      overflow;

  assign write_free = !write_valid_r || i_list_write_ready;
  assign emit_ready = !hold_valid_r || write_free;
  assign overflow   = emit && (entries_r == FULL_LIST);

  list_entry_t dynamic_entry;

  always_comb begin
    dynamic_entry                      = '0;
    dynamic_entry.grant.frame_tag      = count_r[TAG_W-1:0];
    dynamic_entry.grant.kind           = GRANT_DYNAMIC;
    dynamic_entry.grant.first_of_burst = !continues;
    dynamic_entry.grant.mgmt           = current_mgmt_r;
    dynamic_entry.grant.report         = fits && current_report_r;
    dynamic_entry.grant.profile        = current_profile_r;
    dynamic_entry.grant.size           = WORD_W'(fits ? current_size_r : cut_words);
    dynamic_entry.grant.start          = transmit_start(WORD_W'(rx_position), current_offset_r);
    dynamic_entry.grant.onu            = current_onu_r;
    dynamic_entry.grant.alloc          = current_alloc_r;
    dynamic_entry.rx_position          = WORD_W'(rx_position);
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic   take_item;
  logic   item_go;
  logic   place_whole;
  logic   place_cut;
  logic   truncate;
  logic   fault_now;
  state_e state_nxt;

  // A gap item reserves its span and writes no entry
  assign item_go = emit_ready || !item_entry;

  always_comb begin
    state_nxt    = state_r;
    emit         = 1'b0;
    emit_entry   = item;
    take_item    = 1'b0;
    current_done = 1'b0;
    place_whole  = 1'b0;
    place_cut    = 1'b0;
    truncate     = 1'b0;

    case (state_r)
      STATE_PLACE: begin
        if (item_valid && !item_blocking) begin
          emit      = emit_ready;
          take_item = emit_ready;
        end else if (current_valid_r) begin
          if ((current_size_r == '0) || dropping_r || current_bad_r) begin
            current_done = 1'b1;
          end else if (decide) begin
            if (fits) begin
              emit         = emit_ready;
              emit_entry   = dynamic_entry;
              place_whole  = emit_ready;
              current_done = emit_ready;
            end else if (item_valid && cut_fits) begin
              emit       = emit_ready;
              emit_entry = dynamic_entry;
              place_cut  = emit_ready;
            end else if (item_valid) begin
              emit      = emit_ready && item_entry;
              take_item = item_go;
            end else begin
              truncate     = 1'b1;
              current_done = 1'b1;
            end
          end
        end
        if (current_done && current_last_r) begin
          state_nxt = STATE_FLUSH;
        end else if (place_cut) begin
          state_nxt = STATE_JUMP;
        end
      end
      STATE_JUMP: begin
        emit      = emit_ready && item_entry;
        take_item = item_go;
        if (item_go) begin
          state_nxt = STATE_PLACE;
        end
      end
      STATE_FLUSH: begin
        if (item_valid) begin
          emit      = emit_ready && item_entry;
          take_item = item_go;
        end else if (items_done) begin
          state_nxt = STATE_CLOSE;
        end
      end
      STATE_CLOSE: begin
        if (!hold_valid_r && !write_valid_r) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: begin
      end
    endcase

    if (!i_enable) begin
      emit         = 1'b0;
      take_item    = 1'b0;
      current_done = 1'b0;
      place_whole  = 1'b0;
      place_cut    = 1'b0;
      truncate     = 1'b0;
      state_nxt    = state_r;
    end
  end

  assign item_ready = take_item;
  assign fault_now  = truncate || overflow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= STATE_IDLE;
      walk_start_r    <= 1'b0;
      current_valid_r <= 1'b0;
      cursor_r        <= '0;
      open_r          <= 1'b0;
      dropping_r      <= 1'b0;
      fault_seen_r    <= 1'b0;
      hold_valid_r    <= 1'b0;
      write_valid_r   <= 1'b0;
      entries_r       <= '0;
    end else if (i_enable) begin
      walk_start_r <= solve_begin;
      if (solve_begin) begin
        state_r         <= STATE_PLACE;
        current_valid_r <= 1'b0;
        cursor_r        <= '0;
        open_r          <= 1'b0;
        dropping_r      <= 1'b0;
        fault_seen_r    <= 1'b0;
        hold_valid_r    <= 1'b0;
        write_valid_r   <= 1'b0;
        entries_r       <= '0;
      end else if (stop) begin
        state_r         <= STATE_IDLE;
        current_valid_r <= 1'b0;
        hold_valid_r    <= 1'b0;
        write_valid_r   <= 1'b0;
      end else begin
        state_r <= state_nxt;

        // Cursor and burst state
        if (place_whole) begin
          cursor_r <= burst_end;
          open_r   <= 1'b1;
        end
        if (take_item && item_blocking) begin
          cursor_r <= POSITION_W'(item_span_end);
          open_r   <= 1'b0;
        end
        if (place_cut) begin
          open_r <= 1'b0;
        end
        if (truncate) begin
          dropping_r <= 1'b1;
        end
        if (fault_now) begin
          fault_seen_r <= 1'b1;
        end

        // Current record
        if (current_load) begin
          current_valid_r <= 1'b1;
        end else if (current_done) begin
          current_valid_r <= 1'b0;
        end

        // Hold and write registers
        if (write_valid_r && i_list_write_ready) begin
          write_valid_r <= 1'b0;
        end
        if (emit && !overflow) begin
          hold_valid_r <= 1'b1;
          entries_r    <= entries_r + 1'b1;
          if (hold_valid_r) begin
            write_valid_r <= 1'b1;
          end
        end
        if ((state_r == STATE_CLOSE) && hold_valid_r && write_free) begin
          hold_valid_r  <= 1'b0;
          write_valid_r <= 1'b1;
        end
      end
    end
  end

  // Datapath registers
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      if (current_load) begin
        current_alloc_r <= staged_head.record.alloc;
        current_onu_r <= staged_head.record.onu;
        current_report_r <= staged_head.record.report;
        current_first_r <= staged_head.record.onu_first;
        current_last_r <= staged_head.record.last;
        current_size_r <= staged_head.record.words;
        current_mgmt_r <= staged_head.record.onu_first && staged_head.record.mgmt;
        current_overhead_r <= staged_head.overhead;
        current_header_r <= staged_head.header;
        current_offset_r <= staged_head.offset;
        current_profile_r <= staged_head.profile;
        need_mgmt_r <= POSITION_W'(staged_head.header) + POSITION_W'(staged_head.record.words);
        need_fresh_r <= POSITION_W'(staged_head.overhead) + POSITION_W'(staged_head.record.words);
        least_mgmt_r <= POSITION_W'(staged_head.header) + POSITION_W'(min_grant_r);
        least_fresh_r <= POSITION_W'(staged_head.overhead) + POSITION_W'(min_grant_r);
      end else begin
        if (place_cut) begin
          current_size_r <= carried_size;
          current_mgmt_r <= 1'b0;
        end
        if ((state_r == STATE_JUMP) && take_item) begin
          need_fresh_r <= POSITION_W'(current_overhead_r) + POSITION_W'(current_size_r);
        end
      end

      if (emit && !overflow) begin
        hold_r       <= emit_entry;
        hold_index_r <= ENTRY_W'(entries_r);
        if (hold_valid_r) begin
          write_entry_r                     <= hold_r;
          write_entry_r.grant.last_of_burst <= emit_entry.grant.first_of_burst;
          write_index_r                     <= hold_index_r;
        end
      end else if ((state_r == STATE_CLOSE) && hold_valid_r && write_free) begin
        write_entry_r                     <= hold_r;
        write_entry_r.grant.last_of_burst <= 1'b1;
        write_index_r                     <= hold_index_r;
      end
    end
  end

  assign o_list_write       = write_valid_r && i_enable;
  assign o_list_write_port  = port_r;
  assign o_list_write_index = write_index_r;
  assign o_list_write_entry = write_entry_r;

  // ===========================================================================
  // Completion and faults
  // ===========================================================================

  logic             done_r;
  logic [PORTS-1:0] fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r  <= 1'b0;
      fault_r <= '0;
    end else if (i_enable) begin
      done_r  <= (state_r == STATE_CLOSE) && (state_nxt == STATE_IDLE) && !stop && !solve_begin;
      fault_r <= '0;
      if (fault_now && !fault_seen_r && !stop && !solve_begin) begin
        fault_r[PORT_SEL_W'(port_r)] <= 1'b1;
      end
    end else begin
      done_r  <= 1'b0;
      fault_r <= '0;
    end
  end

  assign o_list_done       = done_r;
  assign o_list_done_port  = port_r;
  assign o_list_done_count = entries_r;
  assign o_fault           = fault_r;
  assign o_busy            = running || done_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_record_held :
  assert property (@(posedge i_clk) i_rst_n && i_record_valid && !o_record_ready && !i_abandon[port_r]
                   |=> !i_rst_n || (i_record_valid && $stable(
      i_record
  )))
  else $error("gdb_placer: record valid or data changed before it was taken");

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_list_write && !i_list_write_ready && !stop |=> write_valid_r
                   && $stable(
      write_entry_r
  ) && $stable(
      write_index_r
  ))
  else $error("gdb_placer: list write changed before it was taken");

  a_staged_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_push |-> staged_push_ready)
  else $error("gdb_placer: lookup pushed into a full FIFO");

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) solve_begin |-> !running)
  else $error("gdb_placer: solve start while a placement runs");

  a_enabled_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running |-> i_enable)
  else $error("gdb_placer: unit enable low while a placement runs");

  // A gap of a bad window word takes capacity that the solve counted
  a_no_truncation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !truncate || bad_window)
  else $error("gdb_placer: grant of %0d words past the frame end", current_size_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow)
  else $error("gdb_placer: list overflow");

  a_cursor_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cursor_r <= FRAME_END)
  else $error("gdb_placer: cursor %0d past the frame", cursor_r);

  a_blocking_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   running && item_valid && item_blocking |-> POSITION_W'(item_span_start)
                   >= cursor_r)
  else $error("gdb_placer: reserved item behind the cursor");

  a_jump_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == STATE_JUMP) |-> item_valid && item_blocking)
  else $error("gdb_placer: no reserved item to carry the rest past");

  // A build with a short frame narrows sizes and settings to the frame
  localparam int unsigned SIZE_LIMIT = 1 << SIZE_W;

  a_record_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_record_valid |-> 32'(i_record.words) < SIZE_LIMIT)
  else $error("gdb_placer: record of %0d words wider than the frame", i_record.words);

  logic settings_fit;

  always_comb begin
    settings_fit = (32'(start_cfg.min_grant) < SIZE_LIMIT)
        && (32'(start_cfg.mgmt_words) < SIZE_LIMIT);
    if (i_serial_open[PORT_SEL_W'(i_solve_port)]) begin
      settings_fit &= 32'(start_cfg.serial_start) + 32'(start_cfg.serial_size) <= FRAME;
    end
    if (i_ranging_open[PORT_SEL_W'(i_solve_port)]) begin
      settings_fit &= 32'(start_cfg.ranging_start) + 32'(start_cfg.ranging_size) <= FRAME;
    end
    for (int profile = 0; profile < PROFILES; profile++) begin
      settings_fit &= 32'(profile_overhead(i_profiles[PORT_SEL_W'(i_solve_port)][profile]))
          < SIZE_LIMIT;
    end
  end

  a_settings_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) solve_begin |-> settings_fit)
  else $error("gdb_placer: placement settings wider than the frame");

  // Invariants that make the burst order inductive. The spans of the held
  // and the write entries are kept here for the checks only.
  logic                  emit_occupies;
  logic [POSITION_W-1:0] emit_first;
  logic [POSITION_W-1:0] emit_last;
  logic                  hold_occupies_r;
  logic [POSITION_W-1:0] hold_first_r;
  logic [POSITION_W-1:0] hold_last_r;
  logic                  write_occupies_r;
  logic [POSITION_W-1:0] write_first_r;
  logic [POSITION_W-1:0] write_last_r;
  logic [POSITION_W-1:0] written_last_r;
  logic [POSITION_W-1:0] write_frontier;
  logic [POSITION_W-1:0] frontier;

  always_comb begin
    if (place_whole || place_cut) begin
      emit_occupies = 1'b1;
      emit_first    = cursor_r;
      emit_last     = fits ? burst_end : limit;
    end else begin
      emit_occupies = item_blocking;
      emit_first    = POSITION_W'(item_span_start);
      emit_last     = POSITION_W'(item_span_end);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_occupies_r  <= 1'b0;
      write_occupies_r <= 1'b0;
      written_last_r   <= '0;
    end else if (i_enable) begin
      if (solve_begin) begin
        hold_occupies_r  <= 1'b0;
        write_occupies_r <= 1'b0;
        written_last_r   <= '0;
      end else if (!stop) begin
        if (o_list_write && i_list_write_ready && write_occupies_r) begin
          written_last_r <= write_last_r;
        end
        if (emit && !overflow) begin
          hold_occupies_r <= emit_occupies;
          hold_first_r    <= emit_first;
          hold_last_r     <= emit_last;
          if (hold_valid_r) begin
            write_occupies_r <= hold_occupies_r;
            write_first_r    <= hold_first_r;
            write_last_r     <= hold_last_r;
          end
        end else if ((state_r == STATE_CLOSE) && hold_valid_r && write_free) begin
          write_occupies_r <= hold_occupies_r;
          write_first_r    <= hold_first_r;
          write_last_r     <= hold_last_r;
        end
      end
    end
  end

  assign write_frontier = (write_valid_r && write_occupies_r) ? write_last_r : written_last_r;
  assign frontier = (hold_valid_r && hold_occupies_r) ? hold_last_r : write_frontier;

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r inside {STATE_IDLE, STATE_PLACE, STATE_JUMP, STATE_FLUSH, STATE_CLOSE})
  else $error("gdb_placer: illegal state");

  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == STATE_IDLE) |-> !hold_valid_r && !write_valid_r && !current_valid_r)
  else $error("gdb_placer: entry or record held while idle");

  a_write_alone_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_valid_r && !hold_valid_r |-> (state_r == STATE_CLOSE))
  else $error("gdb_placer: write entry without a held entry before the close");

  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (entries_r <= FULL_LIST)
                   && (!hold_valid_r || (COUNT_W'(hold_index_r) == entries_r - 1'b1))
                   && (!write_valid_r || (COUNT_W'(write_index_r)
                                          == entries_r - 1'b1 - COUNT_W'(hold_valid_r))))
  else $error("gdb_placer: entry indexes %0d, %0d for a count of %0d", hold_index_r, write_index_r,
              entries_r);

  a_entries_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!write_valid_r || !write_occupies_r || (write_first_r >= written_last_r))
                   && (!hold_valid_r || !hold_occupies_r || (hold_first_r >= write_frontier)))
  else $error("gdb_placer: held or write entry overlaps the span before it");

  a_entries_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!write_valid_r || !write_occupies_r || (write_last_r <= FRAME_END))
                   && (!hold_valid_r || !hold_occupies_r || (hold_last_r <= FRAME_END)))
  else $error("gdb_placer: held or write entry ends past the frame");

  a_cursor_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r inside {STATE_PLACE, STATE_FLUSH, STATE_CLOSE}) |-> frontier <= cursor_r)
  else $error("gdb_placer: cursor %0d behind the last span, which ends at %0d", cursor_r, frontier);

  a_jump_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == STATE_JUMP) |-> frontier <= POSITION_W'(item_span_start))
  else $error("gdb_placer: cut piece past the reserved item");

  a_need_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   current_valid_r && (current_size_r != '0) && (state_r != STATE_JUMP)
                   |-> (need_fresh_r == POSITION_W'(current_overhead_r) + POSITION_W'(current_size_r))
                   && (least_fresh_r == POSITION_W'(current_overhead_r) + POSITION_W'(min_grant_r))
                   && (!current_mgmt_r || (current_first_r
                       && (need_mgmt_r == POSITION_W'(current_header_r) + POSITION_W'(current_size_r))
                       && (least_mgmt_r == POSITION_W'(current_header_r) + POSITION_W'(min_grant_r)))))
  else $error("gdb_placer: burst length out of step with the current record");

  // Group state against the record stream: a record that continues its ONU's
  // group finds the burst of the record before it open, and the group values
  // of a staged record are those of its profile.
  a_group_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   current_load && !staged_head.record.onu_first && (staged_head.record.words != '0)
                   && !dropping_r && !staged_head.bad |-> open_r || place_whole || truncate)
  else $error("gdb_placer: record continues a group whose burst is closed");

  a_group_values :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   staged_push && !lookup2_record_r.onu_first && (lookup2_record_r.words != '0)
                   |-> group_overhead_r == overhead_r[PROFILE_SEL_W'(group_profile_r)])
  else $error("gdb_placer: group overhead does not match its profile");

  a_cut_pieces :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_cut |-> cut_words >= min_grant_r)
  else $error("gdb_placer: cut piece below the minimum grant");
`endif

endmodule
