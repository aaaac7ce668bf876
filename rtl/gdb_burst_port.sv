// =============================================================================
// gdb_burst_port.sv : burst matching and counters of one port
// =============================================================================

module gdb_burst_port
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned ONUS        = ONUS_PER_PORT,
    parameter  int unsigned PROFILES    = PROFILES_PER_PORT,
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned INSTANCE    = 92,
    localparam int unsigned ONU_INDEX_W = (ONUS > 1) ? $clog2(ONUS) : 1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_enable,
    input logic                   i_sleep,
    input logic                   i_init,
    input logic                   i_init_write,
    input logic [ONU_INDEX_W-1:0] i_init_index,

    // In sync, or still checking the events taken before the port left sync
    input logic i_checking,
    // Those events are checked, and their frames are forgotten in this cycle
    input logic i_forget,

    // Frame timing, settings and the discovery windows being scheduled
    // Only the strobes, the sync flag and the count are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input frame_status_t                 i_frame_status,
    input port_cfg_t                     i_port_cfg,
    input profile_entry_t [PROFILES-1:0] i_profiles,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_serial_open,
    input logic                          i_ranging_open,

    // Governing lists of the current and the previous frame
    // The buffer and bank fields belong to the grant output.
    /* verilator lint_off UNUSEDSIGNAL */
    input list_view_t i_current,
    input list_view_t i_previous,
    /* verilator lint_on UNUSEDSIGNAL */

    // Head of the supervisor event FIFO
    // The allocation and value_b of an event are not used here.
    input  logic         i_event_valid,
    output logic         o_event_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  burst_event_t i_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_event_ahead,

    // List buffer reads, entry in the next cycle
    output logic                      o_list_read,
    output logic                      o_list_read_previous,
    output logic        [ENTRY_W-1:0] o_list_read_index,
    // The window fields of an entry are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  list_entry_t               i_list_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Host read of one counter word, held until done
    input  logic                   i_host_valid,
    input  logic [ONU_INDEX_W-1:0] i_host_onu,
    input  logic                   i_host_word,
    output logic                   o_host_done,
    output logic [ APB_DATA_W-1:0] o_host_data,
    output logic                   o_host_error,

    // Scrub slot and injection
    input  logic        i_slot_start,
    input  logic        i_inject_valid,
    input  logic [ 6:0] i_inject_instance,
    input  logic [11:0] i_inject_word,
    input  logic [ 1:0] i_inject_lane,
    input  logic [ 6:0] i_inject_first,
    input  logic [ 6:0] i_inject_second,
    input  logic        i_inject_two,
    output logic        o_inject_done,

    // Counter word lanes counted in this cycle
    output logic                   o_count_corrected,
    output logic                   o_count_uncorrectable,
    output logic [ONU_INDEX_W-1:0] o_count_word,
    output logic                   o_scrub_written,

    // Outcomes
    output logic o_lost,
    output logic o_late,
    output logic o_rogue,
    output logic o_error,
    output logic o_active
);

  localparam int unsigned POSITION_W = WORD_W + 2;
  localparam int unsigned HEADER_W = 10;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned COUNTERS_W = 3 * COUNT_W;
  localparam int unsigned LANE_W = COUNTERS_W;
  localparam int unsigned CODE_W = code_width(1'b1, COUNTERS_W, LANE_W);
  localparam int unsigned QUEUE_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned PROFILE_SEL_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [1:0] {
    FIELD_LOST  = 2'd0,
    FIELD_LATE  = 2'd1,
    FIELD_ROGUE = 2'd2,
    FIELD_HOST  = 2'd3
  } field_e;

  // Expected burst, with the tolerance already applied
  typedef struct packed {
    logic signed [POSITION_W-1:0] low;
    logic signed [POSITION_W-1:0] high;
    logic [ONU_W-1:0]             onu;
  } burst_t;

  // Settings of a list, from the bank that built it
  typedef struct packed {
    logic [PROFILES-1:0][HEADER_W-1:0] header;
    logic [7:0]                        mgmt_words;
    logic [7:0]                        tolerance;
  } settings_t;

  // Open discovery windows of a governed frame
  typedef struct packed {
    logic              serial;
    logic [WORD_W-1:0] serial_start;
    logic [WORD_W:0]   serial_end;
    logic              ranging;
    logic [WORD_W-1:0] ranging_start;
    logic [WORD_W:0]   ranging_end;
  } windows_t;

  // ===========================================================================
  // Frame bookkeeping
  // ===========================================================================

  // These flops follow the strobes whatever the unit enable, like the list
  // views of the grant output, so no frame start or cutoff is missed.
  windows_t              windows_next_r;
  windows_t              windows_current_r;
  windows_t              windows_previous_r;
  logic                  current_live_r;
  logic                  previous_live_r;
  logic                  previous_closed_r;
  logic                  armed_r;
  logic                  close_r;
  logic      [TAG_W-1:0] tag_r;

  logic                  checking;
  logic                  forget;
  logic                  frame_start;
  logic                  current_governed;
  logic                  previous_governed;
  logic                  previous_open;
  logic                  checked_open;
  logic      [ENTRY_W:0] checked_count;
  windows_t              checked_windows;
  logic                  armed;
  logic      [TAG_W-1:0] tag_current;
  logic      [TAG_W-1:0] tag_previous;
  logic                  close_start;
  logic                  close_done;
  windows_t              windows_published;
  settings_t             settings_next_r;
  settings_t             settings_current_r;
  settings_t             settings_previous_r;
  settings_t             settings_published;
  settings_t             checked_settings;

  assign checking          = i_checking;
  assign forget            = i_forget;
  assign frame_start       = i_frame_status.frame_start;
  assign current_governed  = current_live_r && i_current.valid;
  assign previous_governed = previous_live_r && i_previous.valid;
  assign previous_open     = previous_governed && !previous_closed_r;
  assign checked_open      = previous_open || current_governed;
  assign checked_count     = previous_open ? i_previous.count : i_current.count;
  assign armed             = checking && !forget && (armed_r || current_governed);
  assign tag_current       = tag_r;
  assign tag_previous      = tag_current - 1'b1;

  // The frame flops move one cycle after the strobes, and the event at the
  // FIFO head left the stream a cycle before at the earliest. The tags lag
  // the count by the same cycle, so an event taken from the stream in the
  // last cycle of a frame is checked in that frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= i_frame_status.count[TAG_W-1:0];
    end
  end

  // A fallback list carries no discovery window.
  always_comb begin
    if (previous_open) begin
      checked_windows = i_previous.fallback ? '0 : windows_previous_r;
    end else begin
      checked_windows = i_current.fallback ? '0 : windows_current_r;
    end
  end

  // A commit may swap the bank at any frame start, so every list keeps the
  // profiles, management words and tolerance of its deadline.
  always_comb begin
    checked_settings = previous_open ? settings_previous_r : settings_current_r;
    settings_published.mgmt_words = i_port_cfg.mgmt_words;
    settings_published.tolerance = i_port_cfg.burst_tolerance;
    for (int profile = 0; profile < PROFILES; profile++) begin
      settings_published.header[profile] = HEADER_W'(i_profiles[profile].preamble)
                                           + HEADER_W'(i_profiles[profile].delimiter);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settings_next_r     <= '0;
      settings_current_r  <= '0;
      settings_previous_r <= '0;
    end else begin
      if (i_frame_status.deadline) begin
        settings_next_r <= settings_published;
      end
      if (frame_start) begin
        settings_previous_r <= settings_current_r;
        settings_current_r  <= settings_next_r;
      end
    end
  end

  always_comb begin
    windows_published = '0;
    windows_published.serial = i_serial_open;
    windows_published.serial_start = i_port_cfg.serial_start;
    windows_published.serial_end = {1'b0, i_port_cfg.serial_start} + {1'b0, i_port_cfg.serial_size};
    windows_published.ranging = i_ranging_open;
    windows_published.ranging_start = i_port_cfg.ranging_start;
    windows_published.ranging_end   = {1'b0, i_port_cfg.ranging_start}
                                      + {1'b0, i_port_cfg.ranging_size};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      windows_next_r     <= '0;
      windows_current_r  <= '0;
      windows_previous_r <= '0;
      current_live_r     <= 1'b0;
      previous_live_r    <= 1'b0;
      previous_closed_r  <= 1'b0;
      armed_r            <= 1'b0;
      close_r            <= 1'b0;
    end else if (!checking) begin
      windows_next_r     <= '0;
      windows_current_r  <= '0;
      windows_previous_r <= '0;
      current_live_r     <= 1'b0;
      previous_live_r    <= 1'b0;
      previous_closed_r  <= 1'b0;
      armed_r            <= 1'b0;
      close_r            <= 1'b0;
    end else begin
      if (current_governed) begin
        armed_r <= 1'b1;
      end
      if (i_frame_status.deadline) begin
        windows_next_r <= windows_published;
      end
      if (frame_start) begin
        windows_previous_r <= windows_current_r;
        windows_current_r  <= windows_next_r;
        windows_next_r     <= '0;
        previous_live_r    <= current_live_r;
        current_live_r     <= 1'b1;
        previous_closed_r  <= 1'b0;
        close_r            <= 1'b0;
      end else if (close_done) begin
        previous_closed_r <= 1'b1;
        close_r           <= 1'b0;
      end else if ((i_frame_status.cutoff && previous_open) || close_start) begin
        close_r <= 1'b1;
      end

      // After an acquisition during the drain, only the frame of the
      // acquisition and its deadline are kept.
      if (forget) begin
        windows_previous_r <= '0;
        previous_live_r    <= 1'b0;
        previous_closed_r  <= 1'b0;
        armed_r            <= 1'b0;
        close_r            <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // List walk
  // ===========================================================================

  // The walk reads the checked frame's list in index order and keeps the
  // first entry of every supervised burst. It restarts whenever the checked
  // frame changes.
  logic                     walk_flush;
  logic   [      ENTRY_W:0] read_index_r;
  logic                     read_issue;
  logic                     stage_a_valid_r;
  logic                     stage_b_valid_r;
  logic   [     WORD_W-1:0] stage_b_rx_r;
  logic   [      ONU_W-1:0] stage_b_onu_r;
  logic   [     HEADER_W:0] stage_b_early_r;
  logic   [     HEADER_W:0] stage_b_late_r;
  logic                     walk_done;
  logic                     keep;
  logic   [   HEADER_W-1:0] header;
  burst_t                   burst_in;
  logic   [QUEUE_CNT_W-1:0] queue_count_r;
  logic                     queue_room;

  assign walk_flush = !checking || forget || close_done || (frame_start && previous_open)
                      || !checked_open;

  assign queue_room = (32'(queue_count_r) + 32'(stage_a_valid_r) + 32'(stage_b_valid_r))
                      < QUEUE_DEPTH;
  assign read_issue = i_enable && !walk_flush && (read_index_r < checked_count) && queue_room;
  assign walk_done = (read_index_r == checked_count) && !stage_a_valid_r && !stage_b_valid_r;

  assign o_list_read = read_issue;
  assign o_list_read_previous = previous_open;
  assign o_list_read_index = read_index_r[ENTRY_W-1:0];

  // Stage A: list entry from the buffer
  assign keep = !i_list_entry.placeholder && i_list_entry.grant.first_of_burst
                && ((i_list_entry.grant.kind == GRANT_DYNAMIC)
                    || (i_list_entry.grant.kind == GRANT_WINDOW));
  assign header = checked_settings.header[PROFILE_SEL_W'(i_list_entry.grant.profile)]
                  + (i_list_entry.grant.mgmt ? HEADER_W'(checked_settings.mgmt_words) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_index_r    <= '0;
      stage_a_valid_r <= 1'b0;
      stage_b_valid_r <= 1'b0;
    end else if (walk_flush) begin
      read_index_r    <= '0;
      stage_a_valid_r <= 1'b0;
      stage_b_valid_r <= 1'b0;
    end else if (i_enable) begin
      stage_a_valid_r <= read_issue;
      stage_b_valid_r <= stage_a_valid_r && keep;
      if (read_issue) begin
        read_index_r <= read_index_r + 1'b1;
      end
    end
  end

  // The tolerance is folded into the header, so the queue stage needs one
  // subtraction per bound.
  always_ff @(posedge i_clk) begin
    if (stage_a_valid_r) begin
      stage_b_rx_r    <= i_list_entry.rx_position;
      stage_b_onu_r   <= i_list_entry.grant.onu;
      stage_b_early_r <= {1'b0, header} + (HEADER_W + 1)'(checked_settings.tolerance);
      stage_b_late_r  <= {1'b0, header} - (HEADER_W + 1)'(checked_settings.tolerance);
    end
  end

  // Stage B: bounds of the expected start
  assign burst_in.low  = $signed({2'b00, stage_b_rx_r}) - $signed(POSITION_W'(stage_b_early_r));
  assign burst_in.high = $signed({2'b00, stage_b_rx_r}) - POSITION_W'($signed(stage_b_late_r));
  assign burst_in.onu  = stage_b_onu_r;

  // ===========================================================================
  // Burst queue
  // ===========================================================================

  burst_t               queue_r       [QUEUE_DEPTH];
  logic   [QUEUE_W-1:0] queue_head_r;
  logic   [QUEUE_W-1:0] queue_tail_r;
  logic   [QUEUE_W-1:0] queue_second;
  logic                 queue_push;
  logic                 queue_pop;
  burst_t               current_burst;
  // Only the earliest start of the next burst matters.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t               next_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 current_valid;
  logic                 next_valid;
  logic                 current_last;

  function automatic logic [QUEUE_W-1:0] queue_step(logic [QUEUE_W-1:0] index);
    return (32'(index) == QUEUE_DEPTH - 1) ? '0 : index + 1'b1;
  endfunction

  assign queue_push    = i_enable && !walk_flush && stage_b_valid_r;
  assign queue_second  = queue_step(queue_head_r);
  assign current_burst = queue_r[queue_head_r];
  assign next_burst    = queue_r[queue_second];
  assign current_valid = queue_count_r != '0;
  assign next_valid    = queue_count_r > QUEUE_CNT_W'(1);
  assign current_last  = walk_done && (queue_count_r == QUEUE_CNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else if (walk_flush) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_r <= queue_step(queue_tail_r);
      end
      if (queue_pop) begin
        queue_head_r <= queue_second;
      end
      queue_count_r <= queue_count_r + QUEUE_CNT_W'(queue_push) - QUEUE_CNT_W'(queue_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_r[queue_tail_r] <= burst_in;
    end
  end

  // ===========================================================================
  // Matching
  // ===========================================================================

  logic                         step;
  logic                         event_start;
  logic                         event_end;
  logic                         event_loss;
  logic                         event_idle;
  logic signed [POSITION_W-1:0] position;
  logic        [    WORD_W-1:0] event_position;
  logic                         in_window;
  logic                         onu_match;
  logic                         skip_candidate;
  logic                         could_be;
  logic                         need_burst;
  logic                         on_time;
  logic                         late;
  logic                         open_valid_r;
  logic        [     ONU_W-1:0] open_onu_r;
  logic                         open_set;
  logic                         open_clear;
  logic                         handle;

  logic                         event_take;
  logic                         op_valid;
  field_e                       op_field;
  logic        [     ONU_W-1:0] op_onu;
  logic                         lost_pulse;
  logic                         late_pulse;
  logic                         rogue_pulse;
  logic                         error_pulse;

  assign step = i_enable && !i_init;
  assign event_start = i_event.kind == EVENT_START;
  assign event_end = i_event.kind == EVENT_END;
  assign event_loss = i_event.kind == EVENT_LOSS;
  assign event_idle = i_event.kind == EVENT_IDLE_ENERGY;
  assign event_position = i_event.value_a;
  assign position = $signed({2'b00, event_position});

  assign in_window = (checked_windows.serial && (event_position >= checked_windows.serial_start)
                      && ({1'b0, event_position} < checked_windows.serial_end))
      || (checked_windows.ranging && (event_position >= checked_windows.ranging_start)
          && ({1'b0, event_position} < checked_windows.ranging_end));

  assign onu_match = current_valid && (current_burst.onu == i_event.onu);
  assign skip_candidate = current_valid && (current_burst.high < position);
  assign could_be = onu_match && (current_last || (next_valid && (position < next_burst.low)));
  assign need_burst     = (!current_valid && !walk_done)
                          || (skip_candidate && onu_match && !current_last && !next_valid);
  assign on_time = onu_match && (current_burst.low <= position) && (position <= current_burst.high);
  assign late = onu_match && (position > current_burst.high);

  // A cutoff close takes over from an event still being matched, and the
  // event is then taken in the next frame.
  always_comb begin
    event_take  = 1'b0;
    queue_pop   = 1'b0;
    op_valid    = 1'b0;
    op_field    = FIELD_LOST;
    op_onu      = current_burst.onu;
    lost_pulse  = 1'b0;
    late_pulse  = 1'b0;
    rogue_pulse = 1'b0;
    error_pulse = 1'b0;
    open_set    = 1'b0;
    open_clear  = 1'b0;
    close_start = 1'b0;
    close_done  = 1'b0;
    handle      = 1'b0;

    if (step && checking && !forget && close_r) begin
      if (current_valid) begin
        queue_pop  = 1'b1;
        op_valid   = 1'b1;
        lost_pulse = 1'b1;
      end else if (walk_done) begin
        close_done = 1'b1;
      end
    end else if (step && i_event_valid) begin
      if (!armed) begin
        event_take = 1'b1;
      end else if (i_event_ahead) begin
        event_take  = 1'b1;
        error_pulse = 1'b1;
      end else if (i_event.rx_tag == tag_current) begin
        if (previous_open) begin
          close_start = 1'b1;
        end else if (!current_governed) begin
          event_take = 1'b1;
        end else begin
          handle = 1'b1;
        end
      end else if (i_event.rx_tag == tag_previous) begin
        if (previous_open) begin
          handle = 1'b1;
        end else if (!previous_governed) begin
          event_take = 1'b1;
        end else begin
          event_take  = 1'b1;
          error_pulse = 1'b1;
        end
      end else begin
        event_take  = 1'b1;
        error_pulse = 1'b1;
      end
    end

    if (handle) begin
      if (in_window) begin
        event_take = 1'b1;
      end else if (event_start || event_loss) begin
        if (need_burst) begin
          event_take = 1'b0;
        end else if (skip_candidate && !could_be) begin
          queue_pop  = 1'b1;
          op_valid   = 1'b1;
          lost_pulse = 1'b1;
        end else if (event_start) begin
          event_take = 1'b1;
          open_set   = 1'b1;
          if (on_time) begin
            queue_pop = 1'b1;
          end else if (late) begin
            queue_pop  = 1'b1;
            op_valid   = 1'b1;
            op_field   = FIELD_LATE;
            late_pulse = 1'b1;
          end else begin
            op_valid    = 1'b1;
            op_field    = FIELD_ROGUE;
            op_onu      = i_event.onu;
            rogue_pulse = 1'b1;
          end
        end else begin
          event_take = 1'b1;
          if (on_time) begin
            queue_pop  = 1'b1;
            op_valid   = 1'b1;
            lost_pulse = 1'b1;
          end else begin
            error_pulse = 1'b1;
          end
        end
      end else if (event_end) begin
        event_take = 1'b1;
        if (open_valid_r && (open_onu_r == i_event.onu)) begin
          open_clear = 1'b1;
        end else begin
          op_valid    = 1'b1;
          op_field    = FIELD_ROGUE;
          op_onu      = i_event.onu;
          rogue_pulse = 1'b1;
        end
      end else begin
        event_take  = 1'b1;
        rogue_pulse = event_idle;
      end
    end
  end

  assign o_event_ready = event_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
    end else if (!checking || forget) begin
      open_valid_r <= 1'b0;
    end else if (open_set) begin
      open_valid_r <= 1'b1;
    end else if (open_clear) begin
      open_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open_set) begin
      open_onu_r <= i_event.onu;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lost  <= 1'b0;
      o_late  <= 1'b0;
      o_rogue <= 1'b0;
      o_error <= 1'b0;
    end else begin
      o_lost  <= lost_pulse;
      o_late  <= late_pulse;
      o_rogue <= rogue_pulse;
      o_error <= error_pulse;
    end
  end

  // ===========================================================================
  // Per-ONU counters
  // ===========================================================================

  // Read-modify-write at one update per cycle. An update that reads in the
  // cycle in which the one before it writes the same ONU gets the old RAM
  // word, so the written word is forwarded instead.
  logic                     host_issue;
  logic                     host_busy_r;
  logic                     update_issue;
  logic   [ONU_INDEX_W-1:0] update_onu;
  logic                     stage1_valid_r;
  field_e                   stage1_field_r;
  logic   [ONU_INDEX_W-1:0] stage1_onu_r;
  logic                     stage1_word_r;
  logic   [ COUNTERS_W-1:0] ram_read_data;
  logic   [ COUNTERS_W-1:0] old_counters;
  logic   [ COUNTERS_W-1:0] new_counters;
  logic                     forward_valid_r;
  logic   [ONU_INDEX_W-1:0] forward_onu_r;
  logic   [ COUNTERS_W-1:0] forward_data_r;
  logic                     ram_write;
  logic   [ONU_INDEX_W-1:0] ram_write_onu;
  logic   [ COUNTERS_W-1:0] ram_write_data;
  logic                     host_done_r;
  logic   [ APB_DATA_W-1:0] host_data_r;
  logic                     host_error_r;
  logic                     ram_corrected;
  logic                     ram_uncorrectable;
  logic                     forwarded;
  logic                     read_bad;

  assign host_issue   = i_enable && !i_init && i_host_valid && !host_busy_r && !op_valid;
  assign update_issue = op_valid || host_issue;
  assign update_onu   = op_valid ? ONU_INDEX_W'(op_onu) : i_host_onu;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r  <= 1'b0;
      forward_valid_r <= 1'b0;
      host_busy_r     <= 1'b0;
      host_done_r     <= 1'b0;
    end else begin
      stage1_valid_r  <= update_issue;
      forward_valid_r <= stage1_valid_r;
      host_done_r     <= stage1_valid_r && (stage1_field_r == FIELD_HOST) && i_host_valid;
      if (host_issue) begin
        host_busy_r <= 1'b1;
      end else if (host_done_r || !i_host_valid) begin
        host_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_issue) begin
      stage1_field_r <= op_valid ? op_field : FIELD_HOST;
      stage1_onu_r   <= update_onu;
      stage1_word_r  <= i_host_word;
    end
    if (stage1_valid_r) begin
      forward_onu_r  <= stage1_onu_r;
      forward_data_r <= new_counters;
    end
  end

  function automatic logic [COUNT_W-1:0] saturating_step(logic [COUNT_W-1:0] count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  // A bad word reads as zero, so its counters restart at zero.
  assign forwarded = forward_valid_r && (forward_onu_r == stage1_onu_r);
  assign read_bad = !forwarded && ram_uncorrectable;
  assign old_counters = forwarded ? forward_data_r : (read_bad ? '0 : ram_read_data);

  always_comb begin
    new_counters = old_counters;
    case (stage1_field_r)
      FIELD_LOST: new_counters[0+:COUNT_W] = saturating_step(old_counters[0+:COUNT_W]);
      FIELD_LATE: new_counters[COUNT_W+:COUNT_W] = saturating_step(old_counters[COUNT_W+:COUNT_W]);
      FIELD_ROGUE: begin
        new_counters[2*COUNT_W+:COUNT_W] = saturating_step(old_counters[2*COUNT_W+:COUNT_W]);
      end
      default: begin
        if (stage1_word_r) begin
          new_counters[2*COUNT_W+:COUNT_W] = '0;
        end else begin
          new_counters[0+:2*COUNT_W] = '0;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r && (stage1_field_r == FIELD_HOST)) begin
      host_data_r  <= stage1_word_r ? {16'h0000, old_counters[2*COUNT_W+:COUNT_W]}
                                    : old_counters[0+:2*COUNT_W];
      host_error_r <= read_bad;
    end
  end

  assign o_host_done    = host_done_r;
  assign o_host_data    = host_data_r;
  assign o_host_error   = host_error_r;

  assign ram_write      = i_init ? i_init_write : stage1_valid_r;
  assign ram_write_onu  = i_init ? i_init_index : stage1_onu_r;
  assign ram_write_data = i_init ? '0 : new_counters;

  // Scrub accesses take the cycles that the counters leave free
  logic                   scrub_read;
  logic [ONU_INDEX_W-1:0] scrub_read_addr;
  logic                   scrub_write;
  logic [ONU_INDEX_W-1:0] scrub_write_addr;
  logic [ COUNTERS_W-1:0] scrub_write_data;
  logic                   scrub_write_raw;
  logic [     CODE_W-1:0] scrub_write_code;
  logic                   scrub_counted;
  logic [ONU_INDEX_W-1:0] scrub_counted_addr;
  logic [     CODE_W-1:0] ram_read_code;

  gdb_ram_scrub #(
      .DEPTH      (ONUS),
      .WIDTH      (COUNTERS_W),
      .LANE_W     (LANE_W),
      .INSTANCE   (INSTANCE),
      .LATENCY    (1),
      .SINGLE_PORT(1'b0)
  ) u_scrub (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_slot_start        (i_slot_start),
      .i_sleep             (i_sleep),
      .i_read              (update_issue),
      .i_read_addr         (update_onu),
      .i_write             (ram_write),
      .i_write_addr        (ram_write_onu),
      .i_inject_valid      (i_inject_valid),
      .i_inject_instance   (i_inject_instance),
      .i_inject_word       (i_inject_word),
      .i_inject_lane       (i_inject_lane),
      .i_inject_first      (i_inject_first),
      .i_inject_second     (i_inject_second),
      .i_inject_two        (i_inject_two),
      .i_read_data         (ram_read_data),
      .i_read_corrected    (ram_corrected),
      .i_read_uncorrectable(ram_uncorrectable),
      .i_read_code         (ram_read_code),
      .o_read              (scrub_read),
      .o_read_addr         (scrub_read_addr),
      .o_write             (scrub_write),
      .o_write_addr        (scrub_write_addr),
      .o_write_data        (scrub_write_data),
      .o_write_raw         (scrub_write_raw),
      .o_write_code        (scrub_write_code),
      .o_counted           (scrub_counted),
      .o_counted_addr      (scrub_counted_addr),
      .o_scrub_write       (o_scrub_written),
      .o_inject_done       (o_inject_done)
  );

  gdb_ram_1r1w #(
      .DEPTH (ONUS),
      .WIDTH (COUNTERS_W),
      .SECDED(1'b1),
      .LANE_W(LANE_W)
  ) u_counters (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep             (i_sleep),
      .i_read              (update_issue || scrub_read),
      .i_read_addr         (update_issue ? update_onu : scrub_read_addr),
      .o_read_data         (ram_read_data),
      .o_read_corrected    (ram_corrected),
      .o_read_uncorrectable(ram_uncorrectable),
      .o_read_code         (ram_read_code),
      .i_write             (ram_write || scrub_write),
      .i_write_addr        (ram_write ? ram_write_onu : scrub_write_addr),
      .i_write_data        (ram_write ? ram_write_data : scrub_write_data),
      .i_write_raw         (!ram_write && scrub_write_raw),
      .i_write_code        (scrub_write_code)
  );

  // Update and host reads count unless the forwarded word replaces them
  logic update_counted;

  assign update_counted = stage1_valid_r && !forwarded;
  assign o_count_corrected = (update_counted || scrub_counted) && ram_corrected;
  assign o_count_uncorrectable = (update_counted || scrub_counted) && ram_uncorrectable;
  assign o_count_word = update_counted ? stage1_onu_r : scrub_counted_addr;

  // ===========================================================================
  // Activity
  // ===========================================================================

  assign o_active = i_init || i_event_valid || close_r || i_host_valid || host_busy_r
                    || host_done_r || stage1_valid_r || stage_a_valid_r || stage_b_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count_r) <= QUEUE_DEPTH)
  else $error("gdb_burst_port: burst queue past its depth");

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> (32'(queue_count_r) < QUEUE_DEPTH) || queue_pop)
  else $error("gdb_burst_port: push into a full burst queue");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> current_valid)
  else $error("gdb_burst_port: pop from an empty burst queue");

  a_read_in_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_list_read |-> (read_index_r < checked_count))
  else $error("gdb_burst_port: list read past the list");

  a_walk_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stage_a_valid_r || stage1_valid_r) |-> i_enable)
  else $error("gdb_burst_port: pipeline advanced while the unit was disabled");

  a_ram_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (update_issue || ram_write) |-> !i_sleep)
  else $error("gdb_burst_port: counter RAM accessed while asleep");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {lost_pulse, late_pulse, error_pulse}
  ))
  else $error("gdb_burst_port: two outcomes in one cycle");

  a_previous_closed_at_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_start && checking |-> !previous_open)
  else $error("gdb_burst_port: frame start with the previous frame still open");

  a_host_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_done_r |-> i_host_valid)
  else $error("gdb_burst_port: host answer without a request");
`endif

endmodule
