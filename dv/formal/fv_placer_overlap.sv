// =============================================================================
// fv_placer_overlap.sv : placer bursts disjoint, ordered and inside frame
// =============================================================================

module fv_placer_overlap
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned PORTS        = 2,
    parameter  int unsigned FRAME        = 64,
    parameter  int unsigned WINDOWS      = 2,
    parameter  int unsigned PROFILES     = 2,
    parameter  int unsigned LIST_ENTRIES = 8,
    parameter  int unsigned ONUS         = 4,
    parameter  bit          CAPACITY     = 1'b0,
    parameter  bit          CHECK_LIST   = 1'b1,
    parameter  bit          CHECK_ORDER  = 1'b1,
    parameter  int unsigned VALUE_W      = 6,
    parameter  int unsigned RECORD_W     = 4,
    parameter  int unsigned OVERHEAD_0   = 2,
    parameter  int unsigned OVERHEAD_1   = 3,
    parameter  int unsigned MGMT_WORDS   = 2,
    parameter  int unsigned MIN_GRANT    = 2,
    localparam int unsigned COUNT_W      = $clog2(LIST_ENTRIES + 1)
) (
    input logic                                                     i_clk,
    input logic                                                     i_rst_n,
    input logic                                                     i_enable,
    input logic                                                     i_solve_start,
    input logic          [  PORT_W-1:0]                             i_solve_port,
    input logic                                                     i_record_valid,
    input grant_record_t                                            i_record_fields,
    input logic          [RECORD_W-1:0]                             i_record_words,
    input logic          [   PORTS-1:0]                             i_abandon,
    input logic          [   PORTS-1:0][  SFC_W-1:0]                i_count,
    input logic          [   PORTS-1:0]                             i_serial_open,
    input logic          [   PORTS-1:0]                             i_ranging_open,
    input logic          [   PORTS-1:0][  ONU_W-1:0]                i_ranging_onu,
    input onu_entry_t                                               i_onu_entry,
    input onu_live_t                                                i_onu_live,
    input logic          [  WORD_W-1:0]                             i_hint_words,
    input logic                                                     i_list_write_ready,
    // New configuration, taken only while the placer is idle. Values are
    // narrow, so that the frame of FRAME words bounds every sum.
    input logic          [   PORTS-1:0][VALUE_W-1:0]                i_serial_start,
    input logic          [   PORTS-1:0][VALUE_W-1:0]                i_serial_size,
    input logic          [   PORTS-1:0][VALUE_W-1:0]                i_ranging_start,
    input logic          [   PORTS-1:0][VALUE_W-1:0]                i_ranging_size,
    input window_entry_t [   PORTS-1:0][WINDOWS-1:0]                i_window_fields,
    input logic          [   PORTS-1:0][WINDOWS-1:0][  VALUE_W-1:0] i_window_start,
    input logic          [   PORTS-1:0][WINDOWS-1:0][  VALUE_W-1:0] i_window_size,
    input logic          [   PORTS-1:0][   ONUS-1:0][PROFILE_W-1:0] i_onu_profiles
);

  localparam int unsigned PORT_SEL_W = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned WINDOW_SEL_W = (WINDOWS > 1) ? $clog2(WINDOWS) : 1;
  localparam int unsigned ONU_SEL_W = (ONUS > 1) ? $clog2(ONUS) : 1;
  localparam int unsigned PROFILE_SEL_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;
  localparam int unsigned SUM_W = 18;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                                                       o_record_ready;
  logic                                                       window_read;
  logic           [  PORT_W-1:0]                              window_read_port;
  logic           [WINDOW_W-1:0]                              window_read_index;
  window_entry_t                                              window_entry;
  logic                                                       onu_read;
  logic           [  PORT_W-1:0]                              onu_read_port;
  logic           [   ONU_W-1:0]                              onu_read_index;
  onu_entry_t                                                 onu_entry;
  logic                                                       hint_read;
  logic           [  PORT_W-1:0]                              hint_read_port;
  logic           [ ALLOC_W-1:0]                              hint_read_alloc;
  logic                                                       list_write;
  logic           [  PORT_W-1:0]                              list_write_port;
  logic           [ ENTRY_W-1:0]                              list_write_index;
  list_entry_t                                                list_write_entry;
  logic                                                       list_done;
  logic           [  PORT_W-1:0]                              list_done_port;
  logic           [ COUNT_W-1:0]                              list_done_count;
  logic           [   PORTS-1:0]                              fault;
  logic                                                       busy;

  port_cfg_t      [   PORTS-1:0]                              cfg_r;
  port_cfg_t      [   PORTS-1:0]                              unit_cfg;
  window_entry_t  [   PORTS-1:0][ WINDOWS-1:0]                windows_r;
  logic           [   PORTS-1:0][    ONUS-1:0][PROFILE_W-1:0] onu_profiles_r;

  port_cfg_t      [   PORTS-1:0]                              port_cfg;
  profile_entry_t [   PORTS-1:0][PROFILES-1:0]                profiles;
  window_entry_t  [   PORTS-1:0][ WINDOWS-1:0]                windows;
  frame_status_t  [   PORTS-1:0]                              frame_status;
  grant_record_t                                              record;

  gdb_placer #(
      .PORTS       (PORTS),
      .FRAME       (FRAME),
      .WINDOWS     (WINDOWS),
      .PROFILES    (PROFILES),
      .LIST_ENTRIES(LIST_ENTRIES)
  ) u_placer (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_solve_start      (i_solve_start),
      .i_solve_port       (i_solve_port),
      .i_record_valid     (i_record_valid),
      .o_record_ready     (o_record_ready),
      .i_record           (record),
      .i_abandon          (i_abandon),
      .i_frame_status     (frame_status),
      .i_port_cfg         (unit_cfg),
      .i_profiles         (profiles),
      .i_serial_open      (i_serial_open),
      .i_ranging_open     (i_ranging_open),
      .i_ranging_onu      (i_ranging_onu),
      .o_window_read      (window_read),
      .o_window_read_port (window_read_port),
      .o_window_read_index(window_read_index),
      .i_window_entry     (window_entry),
      .o_onu_read         (onu_read),
      .o_onu_read_port    (onu_read_port),
      .o_onu_read_index   (onu_read_index),
      .i_onu_entry        (onu_entry),
      .i_onu_live         (i_onu_live),
      .o_hint_read        (hint_read),
      .o_hint_read_port   (hint_read_port),
      .o_hint_read_alloc  (hint_read_alloc),
      .i_hint_words       (i_hint_words),
      .o_list_write       (list_write),
      .i_list_write_ready (i_list_write_ready),
      .o_list_write_port  (list_write_port),
      .o_list_write_index (list_write_index),
      .o_list_write_entry (list_write_entry),
      .o_list_done        (list_done),
      .o_list_done_port   (list_done_port),
      .o_list_done_count  (list_done_count),
      .o_fault            (fault),
      .o_busy             (busy)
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
  // Configuration and table model
  // ===========================================================================

  // The active bank changes only between solves, as the live-state hold and
  // the bank swap guarantee.
  logic                               config_frozen;
  logic [PORT_SEL_W+WINDOW_SEL_W-1:0] window_address_r;
  logic [   PORT_SEL_W+ONU_SEL_W-1:0] onu_address_r;

  assign config_frozen = busy || i_solve_start;

  always_comb begin
    port_cfg     = '0;
    profiles     = '0;
    windows      = i_window_fields;
    frame_status = '0;
    for (int port = 0; port < PORTS; port++) begin
      port_cfg[port].min_grant     = WORD_W'(MIN_GRANT);
      port_cfg[port].mgmt_words    = 8'(MGMT_WORDS);
      port_cfg[port].serial_start  = WORD_W'(i_serial_start[port]);
      port_cfg[port].serial_size   = WORD_W'(i_serial_size[port]);
      port_cfg[port].ranging_start = WORD_W'(i_ranging_start[port]);
      port_cfg[port].ranging_size  = WORD_W'(i_ranging_size[port]);
      frame_status[port].count     = i_count[port];
      frame_status[port].in_sync   = 1'b1;
      for (int profile = 0; profile < PROFILES; profile++) begin
        profiles[port][profile].guard = 8'((profile == 0) ? OVERHEAD_0 : OVERHEAD_1);
      end
      for (int window = 0; window < WINDOWS; window++) begin
        windows[port][window].start = WORD_W'(i_window_start[port][window]);
        windows[port][window].size  = WORD_W'(i_window_size[port][window]);
        windows[port][window].onu   = ONU_W'(ONU_SEL_W'(i_window_fields[port][window].onu));
      end
    end
    record       = i_record_fields;
    record.words = WORD_W'(i_record_words);
    record.onu   = ONU_W'(ONU_SEL_W'(i_record_fields.onu));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !config_frozen) begin
      cfg_r          <= port_cfg;
      windows_r      <= windows;
      onu_profiles_r <= i_onu_profiles;
    end
    if (window_read) begin
      window_address_r <= {PORT_SEL_W'(window_read_port), WINDOW_SEL_W'(window_read_index)};
    end
    if (onu_read) begin
      onu_address_r <= {PORT_SEL_W'(onu_read_port), ONU_SEL_W'(onu_read_index)};
    end
  end

  // Profiles, management words and minimum grant are constants of the proof
  always_comb begin
    unit_cfg = cfg_r;
    for (int port = 0; port < PORTS; port++) begin
      unit_cfg[port].min_grant  = WORD_W'(MIN_GRANT);
      unit_cfg[port].mgmt_words = 8'(MGMT_WORDS);
    end
  end

  assign window_entry = windows_r[window_address_r[PORT_SEL_W+WINDOW_SEL_W-1:WINDOW_SEL_W]]
      [window_address_r[WINDOW_SEL_W-1:0]];

  always_comb begin
    onu_entry = i_onu_entry;
    onu_entry.profile = onu_profiles_r[onu_address_r[PORT_SEL_W+ONU_SEL_W-1:ONU_SEL_W]]
        [onu_address_r[ONU_SEL_W-1:0]];
  end

  function automatic logic [SUM_W-1:0] overhead_of(int unsigned port,
                                                   logic [PROFILE_W-1:0] profile);
    return SUM_W'(profile_overhead(profiles[port][PROFILE_SEL_W'(profile)]));
  endfunction

  function automatic logic [SUM_W-1:0] onu_overhead(int unsigned port, logic [ONU_W-1:0] onu);
    return overhead_of(port, onu_profiles_r[port][ONU_SEL_W'(onu)]);
  endfunction

  // ===========================================================================
  // Configuration legality
  // ===========================================================================

  logic [PORTS-1:0] serial_legal;
  logic [PORTS-1:0] ranging_legal;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [SUM_W-1:0] serial_end;
      logic [SUM_W-1:0] ranging_end;
      serial_end  = SUM_W'(cfg_r[port].serial_start) + SUM_W'(cfg_r[port].serial_size);
      ranging_end = SUM_W'(cfg_r[port].ranging_start) + SUM_W'(cfg_r[port].ranging_size);

      // Minimum grant, ONU profiles
      for (int onu = 0; onu < ONUS; onu++) begin
        assume (32'(onu_profiles_r[port][onu]) < PROFILES);
      end

      // Windows: phase, ONU, size, frame, order and overlap
      for (int window = 0; window < WINDOWS; window++) begin
        if (windows_r[port][window].enable) begin
          assume (32'(windows_r[port][window].onu) < ONUS);
          assume (32'(windows_r[port][window].phase) < (32'd1 << windows_r[port][window].period_log2));
          assume (SUM_W'(windows_r[port][window].size) >= onu_overhead(
              port, windows_r[port][window].onu
          ));
          assume (SUM_W'(windows_r[port][window].start) + SUM_W'(windows_r[port][window].size)
                  <= SUM_W'(FRAME));
          for (int earlier = 0; earlier < window; earlier++) begin
            if (windows_r[port][earlier].enable) begin
              assume (SUM_W'(windows_r[port][window].start)
                      >= SUM_W'(windows_r[port][earlier].start)
                      + SUM_W'(windows_r[port][earlier].size));
            end
          end
        end
      end

      // Discovery windows placed in gaps by the commit
      serial_legal[port] = (cfg_r[port].serial_size != '0) && (serial_end <= SUM_W'(FRAME));
      ranging_legal[port] = (cfg_r[port].ranging_size != '0) && (ranging_end <= SUM_W'(FRAME))
          && ((ranging_end <= SUM_W'(cfg_r[port].serial_start))
              || (SUM_W'(cfg_r[port].ranging_start) >= serial_end));
      for (int window = 0; window < WINDOWS; window++) begin
        logic [SUM_W-1:0] window_start;
        logic [SUM_W-1:0] window_end;
        window_start = SUM_W'(windows_r[port][window].start);
        window_end   = window_start + SUM_W'(windows_r[port][window].size);
        if (windows_r[port][window].enable) begin
          if (!((serial_end <= window_start) || (SUM_W'(cfg_r[port].serial_start) >= window_end))) begin
            serial_legal[port] = 1'b0;
          end
          if (!((ranging_end <= window_start) || (SUM_W'(cfg_r[port].ranging_start) >= window_end))) begin
            ranging_legal[port] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Solve model
  // ===========================================================================

  logic                           solve_begin;
  logic          [PORT_SEL_W-1:0] port_r;
  logic          [     SFC_W-1:0] frame_r;
  logic                           serial_open_r;
  logic                           ranging_open_r;
  logic          [     ONU_W-1:0] ranging_onu_r;
  logic                           session_r;
  logic                           stopped;
  logic                           record_take;
  logic                           record_pending_r;
  grant_record_t                  record_previous_r;
  logic                           leftover_r;
  logic                           group_open_r;
  logic          [     ONU_W-1:0] group_onu_r;
  logic          [     SUM_W-1:0] cost_r;
  logic          [     SUM_W-1:0] record_words_r;
  logic          [           7:0] records_r;
  logic                           empty_solve_r;

  assign solve_begin = i_enable && i_solve_start && !i_abandon[PORT_SEL_W'(i_solve_port)];
  assign stopped     = session_r && i_abandon[port_r];
  assign record_take = i_record_valid && o_record_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      session_r        <= 1'b0;
      record_pending_r <= 1'b0;
      leftover_r       <= 1'b0;
      group_open_r     <= 1'b0;
    end else begin
      record_pending_r <= i_record_valid && !o_record_ready;
      if (record_take && session_r) begin
        group_open_r   <= !record.onu_last;
        group_onu_r    <= record.onu;
        cost_r         <= cost_r + record_cost(record);
        record_words_r <= record_words_r + SUM_W'(record.words);
        records_r      <= records_r + 1'b1;
        if (record.last) begin
          session_r <= 1'b0;
        end
      end
      if (record_take && !session_r) begin
        leftover_r <= 1'b0;
      end
      if (stopped) begin
        session_r  <= 1'b0;
        leftover_r <= i_record_valid && !o_record_ready;
      end
      if (solve_begin) begin
        session_r      <= 1'b1;
        leftover_r     <= 1'b0;
        group_open_r   <= 1'b0;
        cost_r         <= '0;
        record_words_r <= '0;
        records_r      <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    record_previous_r <= record;
    if (solve_begin) begin
      port_r         <= PORT_SEL_W'(i_solve_port);
      frame_r        <= i_count[PORT_SEL_W'(i_solve_port)] + 1'b1;
      serial_open_r  <= i_serial_open[PORT_SEL_W'(i_solve_port)];
      ranging_open_r <= i_ranging_open[PORT_SEL_W'(i_solve_port)];
      ranging_onu_r  <= i_ranging_onu[PORT_SEL_W'(i_solve_port)];
    end
    if (solve_begin) begin
      empty_solve_r <= 1'b0;
    end else if (record_take && session_r && (record.words == '0)) begin
      empty_solve_r <= 1'b1;
    end
  end

  // Words a record takes from the free capacity, with the ONU charge on the
  // first record of a group
  function automatic logic [SUM_W-1:0] record_cost(grant_record_t record);
    logic [SUM_W-1:0] cost;
    cost = SUM_W'(record.words);
    if (record.onu_first) begin
      cost = cost + onu_overhead(port_r, record.onu) + (record.mgmt ? SUM_W'(MGMT_WORDS) : '0);
    end
    return cost;
  endfunction

  // ===========================================================================
  // Free capacity and entry budget of the scheduled frame
  // ===========================================================================

  logic [  SUM_W-1:0] reserved_words;
  logic [  SUM_W-1:0] discovery_words;
  logic [        7:0] windows_enabled;
  logic [        7:0] split_points;
  logic [        7:0] open_count;
  logic [  SUM_W-1:0] split_unit;
  logic [  SUM_W-1:0] largest_overhead;
  logic [  SUM_W-1:0] taken_words;
  logic [        7:0] entry_budget;
  logic [WINDOWS-1:0] window_blocking;

  always_comb begin
    logic [SUM_W-1:0] previous_end;
    logic             any_reserved;
    reserved_words   = '0;
    windows_enabled  = '0;
    split_points     = '0;
    largest_overhead = '0;
    previous_end     = '0;
    any_reserved     = 1'b0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (overhead_of(port_r, PROFILE_W'(profile)) > largest_overhead) begin
        largest_overhead = overhead_of(port_r, PROFILE_W'(profile));
      end
    end
    for (int window = 0; window < WINDOWS; window++) begin
      window_blocking[window] = windows_r[port_r][window].enable &&
          window_reserved(frame_r[PHASE_W-1:0], windows_r[port_r][window].period_log2,
                          windows_r[port_r][window].phase);
      if (windows_r[port_r][window].enable) begin
        windows_enabled = windows_enabled + 1'b1;
      end
      if (window_blocking[window]) begin
        reserved_words = reserved_words + SUM_W'(windows_r[port_r][window].size);
        if (!any_reserved || (SUM_W'(windows_r[port_r][window].start) != previous_end)) begin
          split_points = split_points + 1'b1;
        end
        any_reserved = 1'b1;
        previous_end = SUM_W'(windows_r[port_r][window].start)
            + SUM_W'(windows_r[port_r][window].size);
      end
    end
    open_count = 8'(serial_open_r) + 8'(ranging_open_r);
    discovery_words = (serial_open_r ? SUM_W'(cfg_r[port_r].serial_size) : '0)
        + (ranging_open_r ? SUM_W'(cfg_r[port_r].ranging_size) : '0);
    split_points = split_points + open_count;
    split_unit = largest_overhead + SUM_W'(MGMT_WORDS) + SUM_W'(MIN_GRANT) - 1'b1;
    taken_words = reserved_words + discovery_words;
    for (int point = 0; point < WINDOWS + 2; point++) begin
      if (8'(point) < split_points) begin
        taken_words = taken_words + split_unit;
      end
    end
    entry_budget = windows_enabled + open_count + split_points;
  end

  // ===========================================================================
  // Legal solver behaviour
  // ===========================================================================

  always_comb begin
    assume (i_rst_n || !i_solve_start);
    assume (!i_solve_start || (32'(i_solve_port) < PORTS));
    assume (!i_solve_start || !busy || list_done);
    assume (!(busy || session_r || i_solve_start) || i_enable);
    for (int port = 0; port < PORTS; port++) begin
      assume (32'(i_ranging_onu[port]) < ONUS);
      assume (!i_serial_open[port] || serial_legal[port]);
      assume (!i_ranging_open[port] || ranging_legal[port]);
    end

    // Records belong to the open solve, or are a held leftover of an
    // abandoned one that the placer still takes
    if (i_record_valid) begin
      assume (session_r || leftover_r);
      assume (!(i_solve_start && leftover_r));
    end
    if (i_record_valid && session_r) begin
      assume (32'(record.onu) < ONUS);
      if (record.words == '0) begin
        assume ((records_r == '0) && record.last && !record.onu_first && !record.onu_last);
      end else begin
        assume (!empty_solve_r);
        assume (record.onu_first == !group_open_r);
        assume (record.onu_first || (record.onu == group_onu_r));
        assume (!record.last || record.onu_last);
        assume (!CAPACITY || (cost_r + record_cost(record) + taken_words <= SUM_W'(FRAME)));
        assume (records_r + 1'b1 + entry_budget <= 8'(LIST_ENTRIES));
      end
    end
  end

  // Valid and data held until taken, except after an abandon
  always_ff @(posedge i_clk) begin
    if (i_rst_n && record_pending_r && session_r) begin
      assume (i_record_valid && (record == record_previous_r));
    end
  end

  // ===========================================================================
  // List written so far
  // ===========================================================================

  logic                 write_take;
  logic                 occupies;
  logic   [  SUM_W-1:0] occupied_start;
  logic   [  SUM_W-1:0] occupied_end;
  logic   [  SUM_W-1:0] header_words;
  logic   [  SUM_W-1:0] last_end_r;
  logic   [        7:0] writes_r;
  logic   [WINDOWS-1:0] windows_seen_r;
  logic                 serial_seen_r;
  logic                 ranging_seen_r;
  logic   [  SUM_W-1:0] dynamic_words_r;
  grant_t               grant;

  assign write_take = list_write && i_list_write_ready;
  assign grant      = list_write_entry.grant;

  // Receive span an entry occupies: the burst header and payload of a
  // dynamic entry, the whole window of a reserved window, and the discovery
  // window itself. A window that is not reserved occupies nothing.
  typedef struct packed {
    logic             occupies;
    logic [SUM_W-1:0] header;
    logic [SUM_W-1:0] first;
    logic [SUM_W-1:0] last;
  } span_t;

  function automatic span_t span_of(list_entry_t entry);
    span_t         span;
    window_entry_t table_entry;
    table_entry   = windows_r[port_r][WINDOW_SEL_W'(entry.window)];
    span.occupies = 1'b1;
    span.header   = '0;
    span.first    = SUM_W'(entry.rx_position);
    span.last     = SUM_W'(entry.rx_position) + SUM_W'(entry.grant.size);
    case (entry.grant.kind)
      GRANT_DYNAMIC: begin
        if (entry.grant.first_of_burst) begin
          span.header = overhead_of(port_r, entry.grant.profile) +
              (entry.grant.mgmt ? SUM_W'(MGMT_WORDS) : '0);
        end
        span.first = SUM_W'(entry.rx_position) - span.header;
      end
      GRANT_WINDOW: begin
        span.occupies = window_blocking[WINDOW_SEL_W'(entry.window)];
        span.first    = SUM_W'(table_entry.start);
        span.last     = SUM_W'(table_entry.start) + SUM_W'(table_entry.size);
      end
      GRANT_SERIAL: begin
        span.first = SUM_W'(cfg_r[port_r].serial_start);
        span.last  = SUM_W'(cfg_r[port_r].serial_start) + SUM_W'(cfg_r[port_r].serial_size);
      end
      default: begin
        span.first = SUM_W'(cfg_r[port_r].ranging_start);
        span.last  = SUM_W'(cfg_r[port_r].ranging_start) + SUM_W'(cfg_r[port_r].ranging_size);
      end
    endcase
    return span;
  endfunction

  span_t written;

  assign written        = span_of(list_write_entry);
  assign occupies       = written.occupies;
  assign header_words   = written.header;
  assign occupied_start = written.first;
  assign occupied_end   = written.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      last_end_r      <= '0;
      writes_r        <= '0;
      windows_seen_r  <= '0;
      serial_seen_r   <= 1'b0;
      ranging_seen_r  <= 1'b0;
      dynamic_words_r <= '0;
    end else if (write_take) begin
      writes_r <= writes_r + 1'b1;
      if (occupies) begin
        last_end_r <= occupied_end;
      end
      case (grant.kind)
        GRANT_DYNAMIC: dynamic_words_r <= dynamic_words_r + SUM_W'(grant.size);
        GRANT_WINDOW:  windows_seen_r[WINDOW_SEL_W'(list_write_entry.window)] <= 1'b1;
        GRANT_SERIAL:  serial_seen_r <= 1'b1;
        default:       ranging_seen_r <= 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Proof obligations
  // ===========================================================================

  logic [WINDOWS-1:0] windows_expected;
  logic               abandoned_r;
  logic [        1:0] full_lists_r;

  // Lists of LIST_ENTRIES entries completed so far
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_lists_r <= '0;
    end else if (list_done && (writes_r == 8'(LIST_ENTRIES)) && (full_lists_r != '1)) begin
      full_lists_r <= full_lists_r + 1'b1;
    end
  end

  // An abandon of the running solve, before its list completes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abandoned_r <= 1'b0;
    end else begin
      abandoned_r <= i_enable && busy && !list_done && !solve_begin && i_abandon[port_r];
    end
  end

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      windows_expected[window] = windows_r[port_r][window].enable;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      if (CHECK_LIST) begin
        // Reads stay inside the tables of the solve's port
        if (window_read) begin
          assert (32'(window_read_index) < WINDOWS);
          assert (window_read_port == PORT_W'(port_r));
        end

        // The placer stops at once on an abandon and completes nothing
        if (abandoned_r) begin
          assert (!list_write && !list_done);
        end

        // Each written entry is the next index of the solve's port
        if (list_write) begin
          assert (list_write_port == PORT_W'(port_r));
          assert (8'(list_write_index) == writes_r);
        end
      end

      if (CHECK_ORDER) begin
        // Non-overlap: every occupied span starts at or after the end of the
        // one written before it and ends inside the frame.
        if (write_take && occupies) begin
          assert (SUM_W'(list_write_entry.rx_position) >= header_words);
          assert (SUM_W'(list_write_entry.rx_position) >= last_end_r + header_words);
          if (grant.kind != GRANT_DYNAMIC) begin
            assert (occupied_start >= last_end_r);
          end
          assert (occupied_end <= SUM_W'(FRAME));
        end
      end

      if (CHECK_LIST) begin
        // Each window and open discovery window once
        if (write_take && (grant.kind == GRANT_WINDOW)) begin
          assert (32'(list_write_entry.window) < WINDOWS);
          assert (windows_expected[WINDOW_SEL_W'(list_write_entry.window)]);
          assert (!windows_seen_r[WINDOW_SEL_W'(list_write_entry.window)]);
        end
        if (write_take && (grant.kind == GRANT_SERIAL)) begin
          assert (serial_open_r && !serial_seen_r);
        end
        if (write_take && (grant.kind == GRANT_RANGING)) begin
          assert (ranging_open_r && !ranging_seen_r);
        end

        // A complete list holds every reserved item once
        if (list_done) begin
          assert (list_done_port == PORT_W'(port_r));
          assert (8'(list_done_count) == writes_r);
          assert (windows_seen_r == windows_expected);
          assert (serial_seen_r == serial_open_r);
          assert (ranging_seen_r == ranging_open_r);
        end
      end

      // Reachability: a complete list, and a burst written after another
      cover (list_done && (writes_r >= 8'd3));
      cover (list_done && (writes_r == 8'(LIST_ENTRIES)));
      cover (list_done && (writes_r == 8'(LIST_ENTRIES)) && (full_lists_r == 2'd1));
      cover (write_take && occupies && (last_end_r != '0) && (grant.kind == GRANT_DYNAMIC));

      // Under the free capacity of the solve nothing is cut off at the
      // frame end.
      if (CAPACITY) begin
        if (list_done) begin
          assert (dynamic_words_r >= record_words_r);
        end
        assert (fault == '0);
      end
    end
  end

endmodule
