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
    parameter  bit          HELPERS      = 1'b0,
    parameter  bit          HAZARD       = 1'b0,
    parameter  bit          HELPERS_ASSUMED = 1'b0,
    parameter  bit          CHECK_BAD    = 1'b0,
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
    // Read-bad flags of any read in any cycle, with the data of a bad read
    // left free
    input logic                                                     i_window_read_bad,
    input window_entry_t                                            i_window_bad_entry,
    input logic                                                     i_onu_read_bad,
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
      .i_window_read_bad  (i_window_read_bad),
      .o_onu_read         (onu_read),
      .o_onu_read_port    (onu_read_port),
      .o_onu_read_index   (onu_read_index),
      .i_onu_entry        (onu_entry),
      .i_onu_read_bad     (i_onu_read_bad),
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

  assign window_entry = i_window_read_bad ? i_window_bad_entry :
      windows_r[window_address_r[PORT_SEL_W+WINDOW_SEL_W-1:WINDOW_SEL_W]]
      [window_address_r[WINDOW_SEL_W-1:0]];

  always_comb begin
    onu_entry = i_onu_entry;
    if (!i_onu_read_bad) begin
      onu_entry.profile = onu_profiles_r[onu_address_r[PORT_SEL_W+ONU_SEL_W-1:ONU_SEL_W]]
          [onu_address_r[ONU_SEL_W-1:0]];
    end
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
  // Window words read bad in the solve
  // ===========================================================================

  // A window read returns its data in the next enabled cycle, and its bad
  // flag is taken there from the port, not from what the walk does with it.
  // A read issued with an abandon of the solve's port counts for nothing. The
  // span of an enabled window stays that of its table entry, whatever the
  // read held.
  logic                read_wait_r;
  logic                read_returns_bad;
  logic [WINDOW_W-1:0] read_index;
  logic [ WINDOWS-1:0] read_bad_r;
  logic [ WINDOWS-1:0] bad_span;

  assign read_returns_bad = i_enable && read_wait_r && i_window_read_bad;
  assign read_index       = WINDOW_W'(window_address_r[WINDOW_SEL_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r <= 1'b0;
    end else if (i_enable) begin
      read_wait_r <= window_read && !i_abandon[port_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin || (i_enable && u_placer.u_windows.i_start)) begin
      read_bad_r <= '0;
    end else if (read_returns_bad) begin
      read_bad_r[WINDOW_SEL_W'(read_index)] <= 1'b1;
    end
  end

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      bad_span[window] = read_bad_r[window] && windows_r[port_r][window].enable;
    end
  end

  function automatic logic clear_of_bad(logic [SUM_W-1:0] first, logic [SUM_W-1:0] last);
    logic clear;
    clear = 1'b1;
    for (int window = 0; window < WINDOWS; window++) begin
      if (bad_span[window] && (last > SUM_W'(windows_r[port_r][window].start))
          && (first < SUM_W'(windows_r[port_r][window].start)
                      + SUM_W'(windows_r[port_r][window].size))) begin
        clear = 1'b0;
      end
    end
    return clear;
  endfunction

  // Gap of a window whose word read bad, from the end of the readable enabled
  // window before it to the start of the readable enabled window after it.
  // A window not read yet counts as readable, so a gap grows as later words
  // read bad.
  logic [WINDOWS-1:0][SUM_W-1:0] gap_low;
  logic [WINDOWS-1:0][SUM_W-1:0] gap_high;

  always_comb begin
    for (int window = 0; window < WINDOWS; window++) begin
      gap_low[window]  = '0;
      gap_high[window] = SUM_W'(FRAME);
      for (int other = 0; other < window; other++) begin
        if (windows_r[port_r][other].enable && !read_bad_r[other]) begin
          gap_low[window] = SUM_W'(windows_r[port_r][other].start)
              + SUM_W'(windows_r[port_r][other].size);
        end
      end
      for (int other = WINDOWS - 1; other > window; other--) begin
        if (windows_r[port_r][other].enable && !read_bad_r[other]) begin
          gap_high[window] = SUM_W'(windows_r[port_r][other].start);
        end
      end
    end
  end

  function automatic logic clear_of_gaps(logic [SUM_W-1:0] first, logic [SUM_W-1:0] last);
    logic clear;
    clear = 1'b1;
    for (int window = 0; window < WINDOWS; window++) begin
      if (read_bad_r[window] && (last > gap_low[window]) && (first < gap_high[window])) begin
        clear = 1'b0;
      end
    end
    return clear;
  endfunction

  function automatic logic free_of_gaps(logic [SUM_W-1:0] first, logic [SUM_W-1:0] last);
    return (first >= last) || clear_of_gaps(first, last);
  endfunction

  function automatic logic past_bad_span(logic [SUM_W-1:0] first);
    logic past;
    past = 1'b0;
    for (int window = 0; window < WINDOWS; window++) begin
      if (bad_span[window] && (first >= SUM_W'(windows_r[port_r][window].start)
                                        + SUM_W'(windows_r[port_r][window].size))) begin
        past = 1'b1;
      end
    end
    return past;
  endfunction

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
      windows_expected[window] = windows_r[port_r][window].enable && !read_bad_r[window];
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

      // No entry from a bad window word, and nothing over the span of an
      // enabled window whose word read bad, due in the frame or not
      if (CHECK_BAD) begin
        if (write_take && (grant.kind == GRANT_WINDOW)) begin
          assert (!read_bad_r[WINDOW_SEL_W'(list_write_entry.window)]);
        end
        if (write_take && occupies) begin
          assert (clear_of_bad(occupied_start, occupied_end));
        end
        // Bursts and windows also keep out of the whole gap around such a
        // word, where only the open discovery windows may lie
        if (write_take && occupies && (grant.kind inside {GRANT_DYNAMIC, GRANT_WINDOW})) begin
          assert (clear_of_gaps(occupied_start, occupied_end));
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

      // A complete list of a solve that read a bad enabled window, and a burst
      // placed past the span of such a window
      cover (list_done && (bad_span != '0) && (writes_r >= 8'd2));
      cover (write_take && (grant.kind == GRANT_DYNAMIC) && past_bad_span(occupied_start));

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

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // These make the obligations above inductive. Each names internal state of
  // the placer, and is checked at every step of every task.
  localparam int unsigned SIZE_W = $clog2(FRAME + 1);
  localparam int unsigned ITEM_DEPTH = 8;
  localparam int unsigned WINDOW_DEPTH = 4;
  localparam int unsigned STAGED_DEPTH = 4;
  localparam int unsigned IN_DEPTH = 2;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [ONU_W-1:0]   onu;
    logic [SIZE_W-1:0]  words;
    logic               report;
    logic               mgmt;
    logic               onu_first;
    logic               onu_last;
    logic               last;
  } fv_record_t;

  typedef struct packed {
    fv_record_t           record;
    logic [SIZE_W-1:0]    overhead;
    logic [SIZE_W-1:0]    header;
    logic [EQD_W-1:0]     offset;
    logic [PROFILE_W-1:0] profile;
    logic                 bad;
  } fv_staged_t;

  typedef struct packed {
    list_entry_t       entry;
    logic [SIZE_W-1:0] span_start;
    logic [SIZE_W:0]   span_end;
    logic              blocking;
    logic              has_entry;
  } fv_item_t;

  // One window or discovery item of the walk, in list terms
  typedef struct packed {
    logic                valid;
    logic [1:0]          kind;
    logic [WINDOW_W-1:0] window;
    logic [SUM_W-1:0]    first;
    logic [SUM_W-1:0]    last;
    logic                blocking;
    logic [SUM_W-1:0]    rx;
  } walk_item_t;

  localparam int unsigned CHAIN = ITEM_DEPTH + 3;

  typedef enum logic [2:0] {
    FV_IDLE  = 3'd0,
    FV_PLACE = 3'd1,
    FV_JUMP  = 3'd2,
    FV_FLUSH = 3'd3,
    FV_CLOSE = 3'd4
  } fv_state_e;

  logic [2:0] placer_state;
  logic       placer_active;
  logic       walk_running;
  logic       walk_epoch;

  assign placer_state  = 3'(u_placer.state_r);
  assign walk_running  = u_placer.u_windows.running_r;
  assign walk_epoch    = u_placer.u_windows.epoch_r;
  assign placer_active = (placer_state != FV_IDLE) && !u_placer.walk_start_r;

  // Expected span and blocking of a walk item of the solve's port
  function automatic walk_item_t table_item(logic valid, logic [1:0] kind,
                                            logic [WINDOW_W-1:0] window);
    walk_item_t item;
    item          = '0;
    item.valid    = valid;
    item.kind     = kind;
    item.window   = window;
    item.blocking = 1'b1;
    case (kind)
      GRANT_WINDOW: begin
        item.first    = SUM_W'(windows_r[port_r][WINDOW_SEL_W'(window)].start);
        item.last     = item.first + SUM_W'(windows_r[port_r][WINDOW_SEL_W'(window)].size);
        item.blocking = window_blocking[WINDOW_SEL_W'(window)];
      end
      GRANT_SERIAL: begin
        item.first = SUM_W'(cfg_r[port_r].serial_start);
        item.last  = item.first + SUM_W'(cfg_r[port_r].serial_size);
      end
      default: begin
        item.first = SUM_W'(cfg_r[port_r].ranging_start);
        item.last  = item.first + SUM_W'(cfg_r[port_r].ranging_size);
      end
    endcase
    item.rx = item.first;
    return item;
  endfunction

  function automatic logic item_legal(walk_item_t item);
    case (item.kind)
      GRANT_WINDOW:
      return (32'(item.window) < WINDOWS) && windows_r[port_r][WINDOW_SEL_W'(item.window)].enable;
      GRANT_SERIAL: return serial_open_r;
      GRANT_RANGING: return ranging_open_r;
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Walk chain, oldest first: item FIFO, then stages 3, 2 and 1
  // ---------------------------------------------------------------------------

  walk_item_t [CHAIN-1:0] chain;
  logic       [CHAIN-1:0] chain_entry;
  logic       [CHAIN-1:0] chain_gap;
  logic                   chain_valid;
  walk_item_t [CHAIN-1:0] chain_expected;
  fv_item_t   [ITEM_DEPTH-1:0] item_slots;

  always_comb begin
    for (int age = 0; age < ITEM_DEPTH; age++) begin
      logic [2:0] slot;
      logic [$bits(fv_item_t):0] raw;
      slot = 3'(u_placer.u_windows.u_item_fifo.read_index_r) + 3'(age);
      raw = u_placer.u_windows.u_item_fifo.storage[slot];
      item_slots[age] = fv_item_t'(raw[$bits(fv_item_t)-1:0]);
      chain[age].valid = (32'(age) < 32'(u_placer.u_windows.u_item_fifo.count_r))
          && walk_running && (raw[$bits(fv_item_t)] == walk_epoch);
      chain[age].kind = item_slots[age].entry.grant.kind;
      chain[age].window = item_slots[age].entry.window;
      chain[age].first = SUM_W'(item_slots[age].span_start);
      chain[age].last = SUM_W'(item_slots[age].span_end);
      chain[age].blocking = item_slots[age].blocking;
      chain[age].rx = SUM_W'(item_slots[age].entry.rx_position);
    end

    chain[ITEM_DEPTH].valid    = u_placer.u_windows.stage3_valid_r;
    chain[ITEM_DEPTH].kind     = 2'(u_placer.u_windows.stage3_kind_r) + 2'd1;
    chain[ITEM_DEPTH].window   = u_placer.u_windows.stage3_index_r;
    chain[ITEM_DEPTH].first    = SUM_W'(u_placer.u_windows.stage3_span_start_r);
    chain[ITEM_DEPTH].last     = SUM_W'(u_placer.u_windows.stage3_span_end_r);
    chain[ITEM_DEPTH].blocking = u_placer.u_windows.stage3_reserved_r;
    chain[ITEM_DEPTH].rx       = SUM_W'(u_placer.u_windows.stage3_rx_r);

    chain[ITEM_DEPTH+1] = table_item(u_placer.u_windows.stage2_valid_r,
                                     2'(u_placer.u_windows.stage2_kind_r) + 2'd1,
                                     u_placer.u_windows.stage2_index_r);
    chain[ITEM_DEPTH+2] = table_item(u_placer.u_windows.stage1_valid_r,
                                     2'(u_placer.u_windows.stage1_kind_r) + 2'd1,
                                     u_placer.u_windows.stage1_index_r);

    chain_valid = 1'b0;
    for (int age = 0; age < CHAIN; age++) begin
      chain_entry[age] = (age >= ITEM_DEPTH) || item_slots[age].has_entry;
      chain_gap[age] = chain[age].valid && !chain_entry[age];
      chain_expected[age] = table_item(chain[age].valid, chain[age].kind, chain[age].window);
      chain_valid |= chain[age].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Window reads ahead of the merge
  // ---------------------------------------------------------------------------

  logic [WINDOW_DEPTH-1:0]                      window_slot_valid;
  logic [WINDOW_DEPTH-1:0][WINDOW_W-1:0]        window_slot_index;
  window_entry_t [WINDOW_DEPTH-1:0]             window_slot_entry;
  logic [WINDOW_DEPTH-1:0]                      window_slot_stale;
  logic [WINDOW_DEPTH-1:0]                      window_slot_bad;
  logic                                         wait_current;
  logic [WINDOW_W:0]                            upcoming_low;

  always_comb begin
    for (int age = 0; age < WINDOW_DEPTH; age++) begin
      logic [1:0] slot;
      logic [WINDOW_W+$bits(window_entry_t)+1:0] raw;
      slot = 2'(u_placer.u_windows.u_window_fifo.read_index_r) + 2'(age);
      raw = u_placer.u_windows.u_window_fifo.storage[slot];
      {window_slot_index[age], window_slot_entry[age]} = raw[WINDOW_W+$bits(window_entry_t)-1:0];
      window_slot_bad[age] = raw[WINDOW_W+$bits(window_entry_t)];
      window_slot_valid[age] = (32'(age) < 32'(u_placer.u_windows.u_window_fifo.count_r))
          && walk_running && (raw[WINDOW_W+$bits(window_entry_t)+1] == walk_epoch);
      window_slot_stale[age] = (32'(age) < 32'(u_placer.u_windows.u_window_fifo.count_r))
          && !window_slot_valid[age];
    end
    wait_current = u_placer.u_windows.window_wait_r;
    upcoming_low = (WINDOW_W + 1)'(u_placer.u_windows.window_next_r);
    if (wait_current) begin
      upcoming_low = (WINDOW_W + 1)'(u_placer.u_windows.window_wait_index_r);
    end
    for (int age = WINDOW_DEPTH - 1; age >= 0; age--) begin
      if (window_slot_valid[age]) begin
        upcoming_low = (WINDOW_W + 1)'(window_slot_index[age]);
      end
    end
  end

  // Last window taken by the merge, whose end starts a gap
  logic                last_taken_valid_r;
  logic [WINDOW_W-1:0] last_taken_index_r;
  logic                head_readable;
  logic                walk_exhausted;
  logic                gap_open;
  logic [SUM_W-1:0]    gap_cursor;
  logic [SUM_W-1:0]    walk_last_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_taken_valid_r <= 1'b0;
    end else if (i_enable) begin
      if (u_placer.u_windows.i_start) begin
        last_taken_valid_r <= 1'b0;
      end else if (u_placer.u_windows.take && u_placer.u_windows.pick_window) begin
        last_taken_valid_r <= 1'b1;
        last_taken_index_r <= u_placer.u_windows.window_head_index;
      end
    end
  end

  assign head_readable  = window_slot_valid[0] && !window_slot_bad[0];
  assign walk_exhausted = u_placer.u_windows.windows_exhausted;
  assign gap_open       = u_placer.u_windows.gap_open_r;
  assign gap_cursor     = SUM_W'(u_placer.u_windows.gap_cursor_r);
  assign walk_last_end  = SUM_W'(u_placer.u_windows.last_end_r);

  // Discovery slots
  walk_item_t [1:0] discovery;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      discovery[slot] = table_item(walk_running && u_placer.u_windows.discovery_valid_r[slot],
                                   u_placer.u_windows.discovery_serial_r[slot] ? GRANT_SERIAL :
                                   GRANT_RANGING, '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries held in the placer
  // ---------------------------------------------------------------------------

  span_t      held;
  span_t      writing;
  logic [SUM_W-1:0] frontier_write;
  logic [SUM_W-1:0] frontier_hold;
  logic [SUM_W-1:0] cursor;

  assign held    = span_of(u_placer.hold_r);
  assign writing = span_of(u_placer.write_entry_r);
  assign cursor  = SUM_W'(u_placer.cursor_r);

  assign frontier_write = (u_placer.write_valid_r && writing.occupies) ? writing.last : last_end_r;
  assign frontier_hold = (u_placer.hold_valid_r && held.occupies) ? held.last : frontier_write;

  function automatic logic entry_sound(list_entry_t entry, span_t span);
    return (SUM_W'(entry.rx_position) >= span.header)
        && (SUM_W'(entry.rx_position) >= span.first + span.header)
        && (span.last <= SUM_W'(FRAME)) && (span.first <= span.last)
        && ((entry.grant.kind != GRANT_DYNAMIC) || (32'(entry.grant.size) != 0));
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Records in the placer, oldest first: staged FIFO, lookup stages, intake
  // ---------------------------------------------------------------------------

  localparam int unsigned PENDING = STAGED_DEPTH + 2 + IN_DEPTH;

  logic       [PENDING-1:0] pending_valid;
  logic       [PENDING-1:0] pending_staged;
  fv_record_t [PENDING-1:0] pending;
  fv_staged_t [STAGED_DEPTH-1:0] staged_slots;
  logic                     intake_open;
  logic                     group_valid_r;
  logic       [ONU_W-1:0]   group_staged_onu_r;

  assign intake_open = (placer_state == FV_PLACE) || (placer_state == FV_JUMP);

  always_comb begin
    for (int age = 0; age < STAGED_DEPTH; age++) begin
      logic [1:0] slot;
      slot = 2'(u_placer.u_staged_fifo.read_index_r) + 2'(age);
      staged_slots[age] = fv_staged_t'(u_placer.u_staged_fifo.storage[slot]);
      pending[age] = staged_slots[age].record;
      pending_valid[age] = (32'(age) < 32'(u_placer.u_staged_fifo.count_r))
          && (placer_state != FV_IDLE);
      pending_staged[age] = 1'b1;
    end
    pending[STAGED_DEPTH] = u_placer.lookup2_record_r;
    pending_valid[STAGED_DEPTH] = u_placer.lookup2_valid_r;
    pending_staged[STAGED_DEPTH] = 1'b0;
    pending[STAGED_DEPTH+1] = u_placer.lookup1_record_r;
    pending_valid[STAGED_DEPTH+1] = u_placer.lookup1_valid_r;
    pending_staged[STAGED_DEPTH+1] = 1'b0;
    for (int age = 0; age < IN_DEPTH; age++) begin
      logic slot;
      slot = 1'(u_placer.u_in_fifo.read_index_r) + 1'(age);
      pending[STAGED_DEPTH+2+age] = fv_record_t'(u_placer.u_in_fifo.storage[slot]);
      pending_valid[STAGED_DEPTH+2+age] = (32'(age) < 32'(u_placer.u_in_fifo.count_r))
          && intake_open;
      pending_staged[STAGED_DEPTH+2+age] = 1'b0;
    end
  end

  // Records of the solve that the placer has finished
  logic [7:0] retired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      retired_r <= '0;
    end else if (u_placer.current_done && !u_placer.stop) begin
      retired_r <= retired_r + 1'b1;
    end
  end

  // Walk entries whose epoch is not the current one
  logic alias_items;
  logic alias_windows;

  always_comb begin
    alias_items = 1'b0;
    alias_windows = 1'b0;
    for (int slot = 0; slot < ITEM_DEPTH; slot++) begin
      logic [2:0] age;
      age = 3'(slot) - u_placer.u_windows.u_item_fifo.read_index_r;
      if ((32'(age) < 32'(u_placer.u_windows.u_item_fifo.count_r))
          && (u_placer.u_windows.u_item_fifo.storage[slot][$bits(fv_item_t)] != walk_epoch)) begin
        alias_items = 1'b1;
      end
    end
    for (int slot = 0; slot < WINDOW_DEPTH; slot++) begin
      logic [1:0] age;
      age = 2'(slot) - u_placer.u_windows.u_window_fifo.read_index_r;
      if ((32'(age) < 32'(u_placer.u_windows.u_window_fifo.count_r))
          && (u_placer.u_windows.u_window_fifo.storage[slot][WINDOW_W+$bits(window_entry_t)+1]
              != walk_epoch)) begin
        alias_windows = 1'b1;
      end
    end
  end

  // Spacing at which a one-bit epoch once let an entry pass for current: a
  // start finds entries of an abandoned solve held, its own solve is
  // abandoned in the next cycle, and another start follows.
  logic fifo_held;
  logic held_start_r;
  logic quick_abandon_r;

  assign fifo_held = (u_placer.u_in_fifo.count_r != '0) || (u_placer.u_staged_fifo.count_r != '0)
      || (u_placer.u_windows.u_item_fifo.count_r != '0)
      || (u_placer.u_windows.u_window_fifo.count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_start_r    <= 1'b0;
      quick_abandon_r <= 1'b0;
    end else if (solve_begin) begin
      held_start_r    <= fifo_held && (placer_state == FV_IDLE);
      quick_abandon_r <= 1'b0;
    end else if (u_placer.stop && u_placer.walk_start_r) begin
      quick_abandon_r <= 1'b1;
    end
  end

  always_comb begin
    if (HAZARD && started_r && i_rst_n) begin
      cover (solve_begin && held_start_r && quick_abandon_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Capacity left: reserved items and split points ahead of the cursor
  // ---------------------------------------------------------------------------

  logic [WINDOWS-1:0] run_start;
  logic [SUM_W-1:0]   reserved_ahead;
  logic [7:0]         splits_ahead;
  logic [7:0]         items_ahead;
  logic [SUM_W-1:0]   words_pending;
  logic [SUM_W-1:0]   cost_pending;
  logic [SUM_W-1:0]   current_need;
  logic [SUM_W-1:0]   cursor_placed;
  logic [SUM_W-1:0]   words_held;
  logic               continues_now;

  // A window starts a run when no reserved window ends where it starts
  always_comb begin
    logic             any;
    logic [SUM_W-1:0] previous_end;
    any = 1'b0;
    previous_end = '0;
    for (int window = 0; window < WINDOWS; window++) begin
      run_start[window] = window_blocking[window]
          && (!any || (SUM_W'(windows_r[port_r][window].start) != previous_end));
      if (window_blocking[window]) begin
        any = 1'b1;
        previous_end = SUM_W'(windows_r[port_r][window].start)
            + SUM_W'(windows_r[port_r][window].size);
      end
    end
  end

  always_comb begin
    reserved_ahead = '0;
    splits_ahead = '0;
    items_ahead = '0;
    if (u_placer.walk_start_r) begin
      reserved_ahead = reserved_words + discovery_words;
      splits_ahead = split_points;
      items_ahead = windows_enabled + open_count;
    end else begin
      for (int age = 0; age < CHAIN; age++) begin
        if (chain[age].valid) begin
          items_ahead = items_ahead + 1'b1;
          if (chain[age].blocking) begin
            reserved_ahead = reserved_ahead + (chain[age].last - chain[age].first);
            if (!((age == 0) && (placer_state == FV_JUMP))
                && ((chain[age].kind != GRANT_WINDOW) || run_start[WINDOW_SEL_W'(chain[age].window)])) begin
              splits_ahead = splits_ahead + 1'b1;
            end
          end
        end
      end
      for (int window = 0; window < WINDOWS; window++) begin
        if (walk_running && windows_r[port_r][window].enable
            && ((WINDOW_W + 1)'(window) >= upcoming_low)) begin
          items_ahead = items_ahead + 1'b1;
          if (window_blocking[window]) begin
            reserved_ahead = reserved_ahead + SUM_W'(windows_r[port_r][window].size);
            if (run_start[window]) begin
              splits_ahead = splits_ahead + 1'b1;
            end
          end
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (discovery[slot].valid) begin
          items_ahead = items_ahead + 1'b1;
          reserved_ahead = reserved_ahead + (discovery[slot].last - discovery[slot].first);
          splits_ahead = splits_ahead + 1'b1;
        end
      end
    end
  end

  // Records of the solve with words
  logic [7:0] granted_r;
  logic [7:0] pending_granted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      granted_r <= '0;
    end else if (record_take && session_r && (record.words != '0)) begin
      granted_r <= granted_r + 1'b1;
    end
  end

  // Records taken and not yet placed, with the words of their bursts
  always_comb begin
    words_pending = '0;
    cost_pending = '0;
    pending_granted = '0;
    for (int age = 0; age < PENDING; age++) begin
      if (pending_valid[age]) begin
        pending_granted = pending_granted + 8'(pending[age].words != '0);
        words_pending = words_pending + SUM_W'(pending[age].words);
        cost_pending = cost_pending + SUM_W'(pending[age].words);
        if (pending[age].onu_first) begin
          cost_pending = cost_pending + onu_overhead(port_r, pending[age].onu)
              + (pending[age].mgmt ? SUM_W'(MGMT_WORDS) : '0);
        end
      end
    end
    continues_now = u_placer.open_r && !u_placer.current_first_r;
    current_need = '0;
    if (u_placer.current_valid_r && (u_placer.current_size_r != '0)) begin
      current_need = SUM_W'(u_placer.current_size_r);
      if (!continues_now) begin
        current_need = current_need + (u_placer.current_mgmt_r ?
            SUM_W'(u_placer.current_header_r) : SUM_W'(u_placer.current_overhead_r));
      end
    end
    cursor_placed = (placer_state == FV_JUMP) ? SUM_W'(u_placer.item_span_start) : cursor;
    words_held = '0;
    if (u_placer.hold_valid_r && (u_placer.hold_r.grant.kind == GRANT_DYNAMIC)) begin
      words_held = words_held + SUM_W'(u_placer.hold_r.grant.size);
    end
    if (u_placer.write_valid_r && (u_placer.write_entry_r.grant.kind == GRANT_DYNAMIC)) begin
      words_held = words_held + SUM_W'(u_placer.write_entry_r.grant.size);
    end
    if (u_placer.current_valid_r) begin
      words_held = words_held + SUM_W'(u_placer.current_size_r);
    end
  end

  // A first record of the solve has set the group values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin || (placer_state == FV_IDLE)) begin
      group_valid_r <= 1'b0;
    end else if (u_placer.staged_push && u_placer.lookup2_record_r.onu_first) begin
      group_valid_r      <= 1'b1;
      group_staged_onu_r <= u_placer.lookup2_record_r.onu;
    end
  end

  // End of the last burst or window written or held, and the lowest window
  // not read yet
  logic [ SUM_W-1:0] solid_end_r;
  logic [ SUM_W-1:0] solid_write;
  logic [ SUM_W-1:0] solid_hold;
  logic [WINDOW_W:0] unread_low;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      solid_end_r <= '0;
    end else if (write_take && occupies && (grant.kind inside {GRANT_DYNAMIC, GRANT_WINDOW})) begin
      solid_end_r <= occupied_end;
    end
  end

  assign solid_write = (u_placer.write_valid_r && writing.occupies
                        && (u_placer.write_entry_r.grant.kind inside {GRANT_DYNAMIC, GRANT_WINDOW}))
      ? writing.last : solid_end_r;
  assign solid_hold = (u_placer.hold_valid_r && held.occupies
                       && (u_placer.hold_r.grant.kind inside {GRANT_DYNAMIC, GRANT_WINDOW}))
      ? held.last : solid_write;
  assign unread_low = wait_current ? (WINDOW_W + 1)'(u_placer.u_windows.window_wait_index_r)
      : (WINDOW_W + 1)'(u_placer.u_windows.window_next_r);

  // A task that proves the capacity takes the other invariants, proved by the
  // order task, as assumptions.
`define FV_HELPER(expr) if (HELPERS_ASSUMED) assume (expr); else assert (expr)
  // The invariants of bad window words are proved by the bad task alone,
  // because the order task does not need them.
`define FV_BAD(expr) if (CHECK_BAD) assert (expr)

  logic [SUM_W-1:0] chain_end;
  logic             chain_any;

  always_comb begin
    chain_end = '0;
    chain_any = 1'b0;
    if (HELPERS && started_r && i_rst_n) begin
      // Tables hold the narrow values they were loaded with
      for (int port = 0; port < PORTS; port++) begin
        `FV_HELPER((cfg_r[port].serial_start >> VALUE_W) == '0);
        `FV_HELPER((cfg_r[port].serial_size >> VALUE_W) == '0);
        `FV_HELPER((cfg_r[port].ranging_start >> VALUE_W) == '0);
        `FV_HELPER((cfg_r[port].ranging_size >> VALUE_W) == '0);
        for (int window = 0; window < WINDOWS; window++) begin
          `FV_HELPER((windows_r[port][window].start >> VALUE_W) == '0);
          `FV_HELPER((windows_r[port][window].size >> VALUE_W) == '0);
          `FV_HELPER(32'(windows_r[port][window].onu) < ONUS);
        end
      end

      // Bad reads: the flags of the ONU lookup ride with their records, and a
      // gap item has no entry and reserves an ascending span in the frame
      for (int age = 0; age < ITEM_DEPTH; age++) begin
        if (chain_gap[age]) begin
          `FV_HELPER(chain[age].kind == GRANT_DYNAMIC);
          `FV_HELPER(chain[age].blocking);
          `FV_HELPER(chain[age].first < chain[age].last);
          `FV_HELPER(chain[age].last <= SUM_W'(FRAME));
        end
      end
      for (int window = 0; window < WINDOWS; window++) begin
        logic queued;
        queued = 1'b0;
        for (int age = 0; age < WINDOW_DEPTH; age++) begin
          if (window_slot_valid[age] && (32'(window_slot_index[age]) == window)) begin
            queued = 1'b1;
          end
        end
        if (read_bad_r[window] && !queued) begin
          `FV_BAD((WINDOW_W + 1)'(window) < upcoming_low);
        end
      end
      for (int age = 0; age < WINDOW_DEPTH; age++) begin
        if (window_slot_valid[age]) begin
          `FV_BAD(read_bad_r[WINDOW_SEL_W'(window_slot_index[age])] == window_slot_bad[age]);
        end
      end
      if (wait_current) begin
        `FV_BAD(!read_bad_r[WINDOW_SEL_W'(u_placer.u_windows.window_wait_index_r)]);
      end
      `FV_BAD(read_wait_r == wait_current);

      // Last window taken: the end that a new gap starts from
      if (placer_active) begin
        if (last_taken_valid_r) begin
          `FV_HELPER(32'(last_taken_index_r) < WINDOWS);
          `FV_HELPER(windows_r[port_r][WINDOW_SEL_W'(last_taken_index_r)].enable);
          `FV_BAD(!read_bad_r[WINDOW_SEL_W'(last_taken_index_r)]);
          `FV_HELPER((WINDOW_W + 1)'(last_taken_index_r) < upcoming_low);
          `FV_HELPER(walk_last_end == SUM_W'(windows_r[port_r][WINDOW_SEL_W'(last_taken_index_r)].start)
                  + SUM_W'(windows_r[port_r][WINDOW_SEL_W'(last_taken_index_r)].size));
          for (int age = 0; age < CHAIN; age++) begin
            if (chain[age].valid && (chain[age].kind == GRANT_WINDOW)) begin
              `FV_HELPER(chain[age].window <= last_taken_index_r);
            end
          end
        end else begin
          `FV_HELPER(walk_last_end == '0);
          for (int age = 0; age < CHAIN; age++) begin
            `FV_HELPER(!(chain[age].valid && (chain[age].kind == GRANT_WINDOW)));
          end
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (discovery[slot].valid) begin
            `FV_HELPER(discovery[slot].first >= walk_last_end);
          end
        end
        `FV_HELPER(walk_last_end <= SUM_W'(FRAME));
      end

      // While no readable window heads the walk and windows remain, nothing
      // was taken after the last window outside a gap
      if (placer_active && !gap_open && !head_readable && !walk_exhausted) begin
        `FV_HELPER(cursor <= walk_last_end);
        for (int age = 0; age < CHAIN; age++) begin
          if (chain[age].valid) begin
            `FV_HELPER(chain[age].last <= walk_last_end);
          end
        end
      end

      // An open gap lies behind everything still to come and ahead of the
      // cursor and the items already taken
      if (gap_open) begin
        `FV_HELPER(walk_running && placer_active);
        `FV_HELPER(gap_cursor <= SUM_W'(FRAME));
        `FV_HELPER(gap_cursor >= walk_last_end);
        `FV_HELPER(cursor <= gap_cursor);
        for (int age = 0; age < CHAIN; age++) begin
          if (chain[age].valid) begin
            `FV_HELPER(chain[age].last <= gap_cursor);
          end
        end
        for (int window = 0; window < WINDOWS; window++) begin
          if (windows_r[port_r][window].enable && ((WINDOW_W + 1)'(window) >= upcoming_low)) begin
            `FV_HELPER(SUM_W'(windows_r[port_r][window].start) >= gap_cursor);
          end
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (discovery[slot].valid) begin
            `FV_HELPER(discovery[slot].first >= gap_cursor);
          end
        end
      end

      if (u_placer.write_valid_r && (u_placer.write_entry_r.grant.kind == GRANT_WINDOW)) begin
        `FV_BAD(!read_bad_r[WINDOW_SEL_W'(u_placer.write_entry_r.window)]);
        `FV_BAD((WINDOW_W + 1)'(u_placer.write_entry_r.window) < upcoming_low);
        `FV_BAD(!wait_current
                || (u_placer.write_entry_r.window < u_placer.u_windows.window_wait_index_r));
      end
      if (u_placer.hold_valid_r && (u_placer.hold_r.grant.kind == GRANT_WINDOW)) begin
        `FV_BAD(!read_bad_r[WINDOW_SEL_W'(u_placer.hold_r.window)]);
        `FV_BAD((WINDOW_W + 1)'(u_placer.hold_r.window) < upcoming_low);
        `FV_BAD(!wait_current || (u_placer.hold_r.window < u_placer.u_windows.window_wait_index_r));
      end
      for (int age = 0; age < CHAIN; age++) begin
        if (chain[age].valid && (chain[age].kind == GRANT_WINDOW) && wait_current) begin
          `FV_BAD(chain[age].window < u_placer.u_windows.window_wait_index_r);
        end
      end
      for (int age = 0; age < CHAIN; age++) begin
        if (chain[age].valid && (chain[age].kind == GRANT_WINDOW)) begin
          `FV_BAD(!read_bad_r[WINDOW_SEL_W'(chain[age].window)]);
        end
      end

      // Solve context
      `FV_HELPER(placer_state <= FV_CLOSE);
      `FV_HELPER(!u_placer.done_r || (placer_state == FV_IDLE));
      if (placer_state != FV_IDLE) begin
        `FV_HELPER(u_placer.port_r == PORT_W'(port_r));
        `FV_HELPER(u_placer.count_r == frame_r);
        `FV_HELPER(u_placer.serial_open_r == serial_open_r);
        `FV_HELPER(u_placer.ranging_open_r == ranging_open_r);
        `FV_HELPER(32'(u_placer.min_grant_r) == MIN_GRANT);
        `FV_HELPER(32'(u_placer.mgmt_words_r) == MGMT_WORDS);
        `FV_HELPER(32'(u_placer.overhead_r[0]) == OVERHEAD_0);
        `FV_HELPER(32'(u_placer.overhead_r[1]) == OVERHEAD_1);
        `FV_HELPER(SUM_W'(u_placer.serial_start_r) == SUM_W'(cfg_r[port_r].serial_start));
        `FV_HELPER(SUM_W'(u_placer.serial_size_r) == SUM_W'(cfg_r[port_r].serial_size));
        `FV_HELPER(SUM_W'(u_placer.ranging_start_r) == SUM_W'(cfg_r[port_r].ranging_start));
        `FV_HELPER(SUM_W'(u_placer.ranging_size_r) == SUM_W'(cfg_r[port_r].ranging_size));
        `FV_HELPER(!serial_open_r || serial_legal[port_r]);
        `FV_HELPER(!ranging_open_r || ranging_legal[port_r]);
        `FV_HELPER(busy);
      end

      // Hold and write registers, entry count
      `FV_HELPER(32'(u_placer.entries_r) <= LIST_ENTRIES);
      if (placer_state == FV_IDLE) begin
        `FV_HELPER(!u_placer.hold_valid_r && !u_placer.write_valid_r && !u_placer.current_valid_r);
      end
      if (u_placer.walk_start_r) begin
        `FV_HELPER(placer_state == FV_PLACE);
        `FV_HELPER(!u_placer.hold_valid_r && !u_placer.write_valid_r && !u_placer.current_valid_r);
        `FV_HELPER(u_placer.entries_r == '0);
        `FV_HELPER(u_placer.cursor_r == '0);
      end
      if (u_placer.write_valid_r && !u_placer.hold_valid_r) begin
        `FV_HELPER(placer_state == FV_CLOSE);
      end
      if (placer_state inside {FV_FLUSH, FV_CLOSE}) begin
        `FV_HELPER(!u_placer.current_valid_r);
      end
      if (u_placer.hold_valid_r) begin
        `FV_HELPER(u_placer.entries_r != '0);
        `FV_HELPER(COUNT_W'(u_placer.hold_index_r) == u_placer.entries_r - 1'b1);
      end
      if (u_placer.write_valid_r) begin
        `FV_HELPER(COUNT_W'(u_placer.write_index_r) == u_placer.entries_r - 1'b1
                - COUNT_W'(u_placer.hold_valid_r));
      end
      if (placer_state != FV_IDLE) begin
        `FV_HELPER(writes_r + 8'(u_placer.hold_valid_r) + 8'(u_placer.write_valid_r)
                == 8'(u_placer.entries_r));
      end

      // Held and written entries in order, inside the frame, behind the cursor
      if (u_placer.write_valid_r && writing.occupies) begin
        `FV_HELPER(entry_sound(u_placer.write_entry_r, writing));
        `FV_HELPER(writing.first >= last_end_r);
      end
      if (u_placer.hold_valid_r && held.occupies) begin
        `FV_HELPER(entry_sound(u_placer.hold_r, held));
        `FV_HELPER(held.first >= frontier_write);
      end
      `FV_HELPER(last_end_r <= SUM_W'(FRAME));
      `FV_HELPER(cursor <= SUM_W'(FRAME));
      if (placer_state inside {FV_PLACE, FV_FLUSH, FV_CLOSE}) begin
        `FV_HELPER(frontier_hold <= cursor);
      end
      if (placer_state == FV_JUMP) begin
        `FV_HELPER(u_placer.item_valid && u_placer.item_blocking);
        `FV_HELPER(u_placer.current_valid_r && (u_placer.current_size_r != '0));
        `FV_HELPER(!u_placer.current_mgmt_r && !u_placer.open_r);
        `FV_HELPER(frontier_hold <= SUM_W'(u_placer.item_span_start));
      end

      // Current record
      if (u_placer.current_valid_r) begin
        `FV_HELPER(placer_state inside {FV_PLACE, FV_JUMP});
      end
      if (u_placer.current_valid_r && (u_placer.current_size_r != '0)) begin
        `FV_HELPER(SUM_W'(u_placer.current_overhead_r) == overhead_of(port_r,
                                                                  u_placer.current_profile_r));
        `FV_HELPER((32'(u_placer.current_profile_r) < PROFILES) || u_placer.current_bad_r);
        if (u_placer.current_mgmt_r) begin
          `FV_HELPER(u_placer.current_first_r);
          `FV_HELPER(SUM_W'(u_placer.current_header_r)
                  == SUM_W'(u_placer.current_overhead_r) + SUM_W'(MGMT_WORDS));
          `FV_HELPER(SUM_W'(u_placer.need_mgmt_r)
                  == SUM_W'(u_placer.current_header_r) + SUM_W'(u_placer.current_size_r));
          `FV_HELPER(SUM_W'(u_placer.least_mgmt_r)
                  == SUM_W'(u_placer.current_header_r) + SUM_W'(MIN_GRANT));
        end
        if (placer_state != FV_JUMP) begin
          `FV_HELPER(SUM_W'(u_placer.need_fresh_r)
                  == SUM_W'(u_placer.current_overhead_r) + SUM_W'(u_placer.current_size_r));
        end
        `FV_HELPER(SUM_W'(u_placer.least_fresh_r)
                == SUM_W'(u_placer.current_overhead_r) + SUM_W'(MIN_GRANT));
        `FV_HELPER(!u_placer.dropping_r || !CAPACITY);
      end

      // Starts clear the walk FIFOs, so every stored entry has the current epoch
      `FV_HELPER(!alias_items && !alias_windows);
      if (placer_state == FV_IDLE) begin
        `FV_HELPER(!u_placer.lookup1_valid_r && !u_placer.lookup2_valid_r);
        `FV_HELPER(!u_placer.u_windows.stage1_valid_r && !u_placer.u_windows.stage2_valid_r
                && !u_placer.u_windows.stage3_valid_r && !u_placer.u_windows.window_wait_r);
      end
      if (u_placer.walk_start_r && walk_running) begin
        `FV_HELPER(u_placer.u_windows.u_item_fifo.count_r == '0);
        `FV_HELPER(u_placer.u_windows.u_window_fifo.count_r == '0);
      end

      // Walk: FIFO counts
      `FV_HELPER(32'(u_placer.u_windows.u_item_fifo.count_r) <= ITEM_DEPTH);
      `FV_HELPER(3'(u_placer.u_windows.u_item_fifo.read_index_r
                 + 3'(u_placer.u_windows.u_item_fifo.count_r))
              == u_placer.u_windows.u_item_fifo.write_index_r);
      `FV_HELPER(u_placer.u_windows.u_item_fifo.pop_valid_r
              == (u_placer.u_windows.u_item_fifo.count_r != '0));
      `FV_HELPER(u_placer.u_windows.u_item_fifo.push_ready_r
              == (32'(u_placer.u_windows.u_item_fifo.count_r) != ITEM_DEPTH));
      `FV_HELPER(32'(u_placer.u_windows.u_window_fifo.count_r) <= WINDOW_DEPTH);
      `FV_HELPER(2'(u_placer.u_windows.u_window_fifo.read_index_r
                 + 2'(u_placer.u_windows.u_window_fifo.count_r))
              == u_placer.u_windows.u_window_fifo.write_index_r);
      `FV_HELPER(u_placer.u_windows.u_window_fifo.pop_valid_r
              == (u_placer.u_windows.u_window_fifo.count_r != '0));
      `FV_HELPER(u_placer.u_windows.u_window_fifo.push_ready_r
              == (32'(u_placer.u_windows.u_window_fifo.count_r) != WINDOW_DEPTH));
      `FV_HELPER((32'(u_placer.u_windows.item_count) + 32'(u_placer.u_windows.stage1_valid_r)
               + 32'(u_placer.u_windows.stage2_valid_r) + 32'(u_placer.u_windows.stage3_valid_r))
              <= ITEM_DEPTH);
      `FV_HELPER((32'(u_placer.u_windows.window_count) + 32'(u_placer.u_windows.window_wait_r))
              <= WINDOW_DEPTH);

      // Walk: stale entries only ahead of current ones
      for (int age = 1; age < ITEM_DEPTH; age++) begin
        if (chain[age - 1].valid && (32'(age) < 32'(u_placer.u_windows.u_item_fifo.count_r))) begin
          `FV_HELPER(chain[age].valid);
        end
      end
      for (int age = 1; age < WINDOW_DEPTH; age++) begin
        if (window_slot_valid[age - 1]) begin
          `FV_HELPER(!window_slot_stale[age]);
        end
      end

      // Walk: stages only in a running walk of the solve
      if (u_placer.u_windows.stage1_valid_r) begin
        `FV_HELPER(walk_running && (u_placer.u_windows.stage1_epoch_r == walk_epoch));
      end
      if (u_placer.u_windows.stage1_valid_r || u_placer.u_windows.stage2_valid_r
          || u_placer.u_windows.stage3_valid_r || wait_current || gap_open
          || (window_slot_valid != '0) || chain_valid
          || (walk_running && (u_placer.u_windows.discovery_valid_r[0]
                               || (u_placer.u_windows.window_next_r != (WINDOW_W + 1)'(WINDOWS))))) begin
        `FV_HELPER(placer_active && (placer_state != FV_CLOSE));
      end
      if (placer_state == FV_CLOSE) begin
        `FV_HELPER(u_placer.u_windows.u_item_fifo.count_r == '0);
        `FV_HELPER(u_placer.u_windows.u_window_fifo.count_r == '0);
      end
      if (placer_active) begin
        `FV_HELPER(walk_running);
      end
      if (wait_current) begin
        `FV_HELPER(window_address_r
                == {port_r, WINDOW_SEL_W'(u_placer.u_windows.window_wait_index_r)});
        `FV_HELPER(32'(u_placer.u_windows.window_wait_index_r) < WINDOWS);
        `FV_HELPER(u_placer.u_windows.window_wait_epoch_r == walk_epoch);
        `FV_HELPER(walk_running);
        `FV_HELPER((WINDOW_W + 1)'(u_placer.u_windows.window_wait_index_r) + 1'b1
                == u_placer.u_windows.window_next_r);
      end
      `FV_HELPER(32'(u_placer.u_windows.window_next_r) <= WINDOWS);

      // Walk: items match the tables
      for (int age = 0; age < CHAIN; age++) begin
        if (chain[age].valid && chain_entry[age]) begin
          `FV_HELPER(item_legal(chain[age]));
          `FV_HELPER(chain[age].first == chain_expected[age].first);
          `FV_HELPER(chain[age].last == chain_expected[age].last);
          `FV_HELPER(chain[age].blocking == chain_expected[age].blocking);
          `FV_HELPER(chain[age].rx >= chain[age].first);
        end
      end
      for (int age = 0; age < ITEM_DEPTH; age++) begin
        if (chain[age].valid && chain_entry[age]) begin
          `FV_HELPER(item_slots[age].entry.grant.first_of_burst);
          `FV_HELPER(!item_slots[age].entry.grant.mgmt);
        end
      end
      if (u_placer.u_windows.stage2_valid_r
          && (u_placer.u_windows.stage2_kind_r == ITEM_WINDOW)) begin
        `FV_HELPER(u_placer.u_windows.stage2_window_r
                == windows_r[port_r][WINDOW_SEL_W'(u_placer.u_windows.stage2_index_r)]);
      end
      if (u_placer.u_windows.stage1_valid_r
          && (u_placer.u_windows.stage1_kind_r == ITEM_WINDOW)) begin
        `FV_HELPER(u_placer.u_windows.stage1_window_r
                == windows_r[port_r][WINDOW_SEL_W'(u_placer.u_windows.stage1_index_r)]);
      end
      for (int age = 0; age < WINDOW_DEPTH; age++) begin
        if (window_slot_valid[age]) begin
          `FV_HELPER(32'(window_slot_index[age]) < WINDOWS);
          if (!window_slot_bad[age]) begin
            `FV_HELPER(window_slot_entry[age] == windows_r[port_r][WINDOW_SEL_W'(window_slot_index[age])]);
            `FV_HELPER(window_slot_entry[age].enable);
          end
          `FV_HELPER((WINDOW_W + 1)'(window_slot_index[age]) < u_placer.u_windows.window_next_r);
          if (wait_current) begin
            `FV_HELPER(window_slot_index[age] < u_placer.u_windows.window_wait_index_r);
          end
          for (int later = age + 1; later < WINDOW_DEPTH; later++) begin
            if (window_slot_valid[later]) begin
              `FV_HELPER(window_slot_index[age] < window_slot_index[later]);
            end
          end
        end
      end

      // Walk: no enabled window skipped between the merge and the next read
      for (int window = 0; window < WINDOWS; window++) begin
        logic held;
        held = wait_current && (32'(u_placer.u_windows.window_wait_index_r) == window);
        for (int age = 0; age < WINDOW_DEPTH; age++) begin
          if (window_slot_valid[age] && (32'(window_slot_index[age]) == window)) begin
            held = 1'b1;
          end
        end
        if (walk_running && windows_r[port_r][window].enable
            && ((WINDOW_W + 1)'(window) >= upcoming_low)
            && ((WINDOW_W + 1)'(window) < (WINDOW_W + 1)'(u_placer.u_windows.window_next_r))) begin
          `FV_HELPER(held);
        end
      end
      for (int age = 0; age < CHAIN; age++) begin
        if (chain[age].valid && (chain[age].kind == GRANT_WINDOW)) begin
          `FV_HELPER((WINDOW_W + 1)'(chain[age].window) < upcoming_low);
          for (int later = age + 1; later < CHAIN; later++) begin
            if (chain[later].valid && (chain[later].kind == GRANT_WINDOW)) begin
              `FV_HELPER(chain[age].window < chain[later].window);
            end
          end
        end
      end

      // Walk: items in start order, each after the cursor when it blocks
      for (int age = 0; age < CHAIN; age++) begin
        if (chain[age].valid) begin
          if (chain_any) begin
            `FV_HELPER(chain[age].first >= chain_end);
          end
          chain_end = chain[age].last;
          chain_any = 1'b1;
          if (placer_active) begin
            `FV_HELPER(chain[age].first >= cursor);
          end
        end
      end
      for (int window = 0; window < WINDOWS; window++) begin
        if (walk_running && windows_r[port_r][window].enable
            && ((WINDOW_W + 1)'(window) >= upcoming_low)) begin
          if (chain_any) begin
            `FV_HELPER(SUM_W'(windows_r[port_r][window].start) >= chain_end);
          end
          if (placer_active) begin
            `FV_HELPER(SUM_W'(windows_r[port_r][window].start) >= cursor);
          end
        end
      end
      if (discovery[1].valid) begin
        `FV_HELPER(discovery[0].valid);
        `FV_HELPER(u_placer.u_windows.discovery_serial_r[0] != u_placer.u_windows.discovery_serial_r[1]);
        `FV_HELPER(discovery[1].first >= discovery[0].last);
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (discovery[slot].valid) begin
          `FV_HELPER(item_legal(discovery[slot]));
          if (chain_any) begin
            `FV_HELPER(discovery[slot].first >= chain_end);
          end
          if (placer_active) begin
            `FV_HELPER(discovery[slot].first >= cursor);
          end
        end
      end

      // Bad spans, proved in a task of their own over the invariants above
      if (CHECK_BAD) begin
        // The span of a window whose word read bad is passed, or lies ahead of
        // the cursor with the gap that covers it still to come
        for (int window = 0; window < WINDOWS; window++) begin
          if (placer_active && bad_span[window]) begin
            logic [SUM_W-1:0] bad_first;
            logic [SUM_W-1:0] bad_last;
            logic             covered;
            bad_first = SUM_W'(windows_r[port_r][window].start);
            bad_last  = bad_first + SUM_W'(windows_r[port_r][window].size);
            covered   = gap_open && (gap_cursor <= bad_first);
            for (int age = 0; age < CHAIN; age++) begin
              if (chain_gap[age] && (chain[age].first <= bad_first) && (chain[age].last >= bad_last)) begin
                covered = 1'b1;
              end
            end
            for (int age = 0; age < WINDOW_DEPTH; age++) begin
              if (window_slot_valid[age] && window_slot_bad[age]
                  && (window_slot_index[age] == WINDOW_W'(window))) begin
                covered = 1'b1;
              end
            end
            assert ((cursor >= bad_last) || ((cursor <= bad_first) && covered));
            if (covered) begin
              for (int age = 0; age < CHAIN; age++) begin
                if (chain[age].valid && !((chain[age].first <= bad_first) && (chain[age].last >= bad_last))) begin
                  assert ((chain[age].last <= bad_first) || (chain[age].first >= bad_last));
                end
              end
            end
          end
        end
        // Everything written or held before a bad word is read ends before
        // its window, so the checks at each later write cover the whole list
        if (placer_active && read_returns_bad && windows_r[port_r][WINDOW_SEL_W'(read_index)].enable) begin
          assert (frontier_hold <= SUM_W'(windows_r[port_r][WINDOW_SEL_W'(read_index)].start));
        end
        if (u_placer.write_valid_r && writing.occupies) begin
          assert (clear_of_bad(writing.first, writing.last));
        end
        if (u_placer.hold_valid_r && held.occupies) begin
          assert (clear_of_bad(held.first, held.last));
        end

        // Every burst and window written or held when a bad word returns ends
        // at or before the start of its gap
        if (placer_active && read_returns_bad) begin
          assert (solid_hold <= gap_low[WINDOW_SEL_W'(read_index)]);
        end
        if (u_placer.write_valid_r && writing.occupies
            && (u_placer.write_entry_r.grant.kind inside {GRANT_DYNAMIC, GRANT_WINDOW})) begin
          assert (clear_of_gaps(writing.first, writing.last));
        end
        if (u_placer.hold_valid_r && held.occupies
            && (u_placer.hold_r.grant.kind inside {GRANT_DYNAMIC, GRANT_WINDOW})) begin
          assert (clear_of_gaps(held.first, held.last));
        end
        `FV_BAD(solid_end_r <= last_end_r);
        `FV_BAD(solid_write <= frontier_write);
        `FV_BAD(solid_hold <= frontier_hold);
        if (placer_active && (32'(unread_low) < WINDOWS)) begin
          `FV_BAD(solid_hold <= gap_low[WINDOW_SEL_W'(unread_low)]);
        end

        // Gaps: no space left free ahead of the cursor lies in a gap, and a
        // gap whose word has left the window FIFO is open or wholly reserved
        if (placer_active) begin
          logic [SUM_W-1:0] free_from;
          free_from = cursor;
          for (int age = 0; age < CHAIN; age++) begin
            if (chain[age].valid) begin
              `FV_BAD(free_of_gaps(free_from, chain[age].first));
              free_from = chain[age].last;
            end
          end
          `FV_BAD(free_of_gaps(free_from, walk_last_end));
          if (gap_open) begin
            `FV_BAD(free_of_gaps(free_from, gap_cursor));
          end else if (head_readable) begin
            `FV_BAD(free_of_gaps(free_from, SUM_W'(window_slot_entry[0].start)));
          end else if (walk_exhausted) begin
            `FV_BAD(free_of_gaps(free_from, SUM_W'(FRAME)));
          end
          for (int window = 0; window < WINDOWS; window++) begin
            logic queued;
            logic high_known;
            queued = 1'b0;
            for (int age = 0; age < WINDOW_DEPTH; age++) begin
              if (window_slot_valid[age] && (32'(window_slot_index[age]) == window)) begin
                queued = 1'b1;
              end
            end
            high_known = 32'(unread_low) >= WINDOWS;
            for (int other = WINDOWS - 1; other > window; other--) begin
              if (windows_r[port_r][other].enable && !read_bad_r[other]) begin
                high_known = (WINDOW_W + 1)'(other) < unread_low;
              end
            end
            if (read_bad_r[window] && !queued) begin
              `FV_BAD(gap_open || (high_known && ((free_from >= gap_high[window])
                                                  || (gap_low[window] >= gap_high[window]))));
            end
          end
        end
        if (gap_open) begin
          logic popped;
          popped = 1'b0;
          for (int window = 0; window < WINDOWS; window++) begin
            logic queued;
            queued = 1'b0;
            for (int age = 0; age < WINDOW_DEPTH; age++) begin
              if (window_slot_valid[age] && (32'(window_slot_index[age]) == window)) begin
                queued = 1'b1;
              end
            end
            if (read_bad_r[window] && !queued && ((WINDOW_W + 1)'(window) < upcoming_low)) begin
              popped = 1'b1;
            end
          end
          `FV_BAD(popped);
        end
      end

      // Capacity: what is left of the frame covers the records still to place,
      // the reserved items ahead and one split loss for each split point ahead
      if (CAPACITY) begin
        assert (!u_placer.dropping_r);
        assert (32'(entry_budget) <= LIST_ENTRIES);
        if (placer_state != FV_IDLE) begin
          assert (32'(granted_r) + 32'(entry_budget) <= LIST_ENTRIES);
          assert ((granted_r == records_r)
                  || ((records_r == 8'd1) && (granted_r == '0) && (pending_granted == '0) && !session_r
                      && !(u_placer.current_valid_r && (u_placer.current_size_r != '0))));
          if (granted_r != '0) begin
            assert (32'(cost_r) + 32'(taken_words) <= FRAME);
          end else begin
            assert ((cost_r == '0) && (record_words_r == '0));
          end
        end
        // Reserved items already passed lie behind the cursor
        if (placer_active) begin
          for (int window = 0; window < WINDOWS; window++) begin
            logic ahead;
            ahead = (WINDOW_W + 1)'(window) >= upcoming_low;
            for (int age = 0; age < CHAIN; age++) begin
              if (chain[age].valid && (chain[age].kind == GRANT_WINDOW)
                  && (WINDOW_SEL_W'(chain[age].window) == WINDOW_SEL_W'(window))) begin
                ahead = 1'b1;
              end
            end
            if (window_blocking[window] && !ahead) begin
              assert (cursor >= SUM_W'(windows_r[port_r][window].start)
                      + SUM_W'(windows_r[port_r][window].size));
              if (u_placer.open_r) begin
                assert (cursor > SUM_W'(windows_r[port_r][window].start)
                        + SUM_W'(windows_r[port_r][window].size));
              end
            end
          end
          for (int kind = GRANT_SERIAL; kind <= GRANT_RANGING; kind++) begin
            logic ahead;
            logic open;
            walk_item_t item;
            item = table_item(1'b1, 2'(kind), '0);
            open = (kind == GRANT_SERIAL) ? serial_open_r : ranging_open_r;
            ahead = 1'b0;
            for (int age = 0; age < CHAIN; age++) begin
              if (chain[age].valid && (chain[age].kind == 2'(kind))) begin
                ahead = 1'b1;
              end
            end
            for (int slot = 0; slot < 2; slot++) begin
              if (discovery[slot].valid && (discovery[slot].kind == 2'(kind))) begin
                ahead = 1'b1;
              end
            end
            if (open && !ahead) begin
              assert (cursor >= item.last);
              if (u_placer.open_r) begin
                assert (cursor > item.last);
              end
            end
          end
        end
        if (placer_state inside {FV_PLACE, FV_JUMP}) begin
          assert (32'(cursor_placed) + 32'(current_need) + 32'(cost_pending) + 32'(reserved_ahead)
                  + 32'(splits_ahead) * 32'(split_unit) <= 32'(cost_r) + 32'(taken_words));
        end
        if (placer_state inside {FV_PLACE, FV_JUMP, FV_FLUSH}) begin
          assert (32'(u_placer.entries_r) + 32'(u_placer.current_valid_r && (u_placer.current_size_r != '0))
                  + 32'(pending_granted) + 32'(items_ahead) + 32'(splits_ahead)
                  <= 32'(granted_r) + 32'(entry_budget));
        end
        assert (!u_placer.overflow && !u_placer.truncate);
        assert (u_placer.fault_r == '0);
        if (placer_state != FV_IDLE) begin
          assert (record_words_r <= cost_r);
          assert (dynamic_words_r <= last_end_r);
          if (u_placer.write_valid_r && (u_placer.write_entry_r.grant.kind == GRANT_DYNAMIC)) begin
            assert (32'(dynamic_words_r) + 32'(u_placer.write_entry_r.grant.size)
                    <= 32'(frontier_write));
          end
          if (u_placer.hold_valid_r && (u_placer.hold_r.grant.kind == GRANT_DYNAMIC)) begin
            assert (32'(dynamic_words_r) + 32'(u_placer.hold_r.grant.size)
                    + ((u_placer.write_valid_r && (u_placer.write_entry_r.grant.kind == GRANT_DYNAMIC)) ?
                       32'(u_placer.write_entry_r.grant.size) : '0) <= 32'(frontier_hold));
          end
          assert (32'(dynamic_words_r) + 32'(words_held) + 32'(words_pending) >= 32'(record_words_r));
          assert (32'(u_placer.entries_r) <= 32'(granted_r) + 32'(entry_budget));
        end
        if (u_placer.current_valid_r && u_placer.current_first_r && (u_placer.current_size_r != '0)) begin
          assert (u_placer.current_profile_r
                  == onu_profiles_r[port_r][ONU_SEL_W'(u_placer.current_onu_r)]);
        end
        if ((placer_state == FV_PLACE) && !u_placer.current_valid_r && (retired_r != '0)) begin
          assert (u_placer.open_r);
        end
        if ((retired_r == '0) && u_placer.current_valid_r) begin
          assert (u_placer.current_first_r || (u_placer.current_size_r == '0));
        end
        if ((retired_r == '0) && !u_placer.current_valid_r) begin
          for (int age = 0; age < PENDING; age++) begin
            if (pending_valid[age] && ((pending_valid & ((PENDING)'(1) << age) - 1'b1) == '0)) begin
              assert (pending[age].onu_first || (pending[age].words == '0));
            end
          end
        end
        if (u_placer.current_valid_r && !u_placer.current_first_r) begin
          assert (!u_placer.current_mgmt_r);
        end
      end

      // Records: looked-up overheads match the profiles
      for (int age = 0; age < STAGED_DEPTH; age++) begin
        logic [1:0] slot;
        fv_staged_t staged;
        slot = 2'(u_placer.u_staged_fifo.read_index_r) + 2'(age);
        staged = fv_staged_t'(u_placer.u_staged_fifo.storage[slot]);
        if ((32'(age) < 32'(u_placer.u_staged_fifo.count_r)) && (placer_state != FV_IDLE)
            && (staged.record.words != '0)) begin
          `FV_HELPER(staged.overhead == SIZE_W'(overhead_of(port_r, staged.profile)));
          if (staged.record.onu_first && !staged.bad) begin
            `FV_HELPER(staged.profile == onu_profiles_r[port_r][ONU_SEL_W'(staged.record.onu)]);
          end
          `FV_HELPER((32'(staged.profile) < PROFILES) || staged.bad);
          `FV_HELPER(staged.header == staged.overhead
                  + ((staged.record.onu_first && staged.record.mgmt) ? SIZE_W'(MGMT_WORDS) : '0));
        end
      end
      `FV_HELPER(32'(u_placer.u_staged_fifo.count_r) <= STAGED_DEPTH);
      `FV_HELPER(2'(u_placer.u_staged_fifo.read_index_r + 2'(u_placer.u_staged_fifo.count_r))
              == u_placer.u_staged_fifo.write_index_r);
      `FV_HELPER(u_placer.u_staged_fifo.pop_valid_r == (u_placer.u_staged_fifo.count_r != '0));
      `FV_HELPER(u_placer.u_staged_fifo.push_ready_r
              == (32'(u_placer.u_staged_fifo.count_r) != STAGED_DEPTH));
      `FV_HELPER((32'(u_placer.u_staged_fifo.count_r) + 32'(u_placer.lookup1_valid_r)
               + 32'(u_placer.lookup2_valid_r)) <= STAGED_DEPTH);
      `FV_HELPER(32'(u_placer.u_in_fifo.count_r) <= IN_DEPTH);
      `FV_HELPER(1'(u_placer.u_in_fifo.read_index_r + 1'(u_placer.u_in_fifo.count_r))
              == u_placer.u_in_fifo.write_index_r);
      `FV_HELPER(u_placer.u_in_fifo.pop_valid_r == (u_placer.u_in_fifo.count_r != '0));
      `FV_HELPER(u_placer.u_in_fifo.push_ready_r == (32'(u_placer.u_in_fifo.count_r) != IN_DEPTH));
      // Records: the stream of the solve in order, groups as the solver sent them
      `FV_HELPER(!session_r || (placer_state != FV_IDLE));
      `FV_HELPER(!leftover_r || (placer_state == FV_IDLE));
      `FV_HELPER(!(session_r && leftover_r));
      if (placer_state != FV_IDLE) begin
        `FV_HELPER(32'(records_r) <= LIST_ENTRIES);
      end
      if ((placer_state != FV_IDLE) && (records_r == '0)) begin
        `FV_HELPER(!group_open_r);
        `FV_HELPER(!group_valid_r);
        `FV_HELPER(retired_r == '0);
      end
      if (u_placer.lookup1_valid_r || u_placer.lookup2_valid_r) begin
        `FV_HELPER(intake_open);
      end
      for (int age = 1; age < STAGED_DEPTH; age++) begin
        if (pending_valid[age - 1] && (32'(age) < 32'(u_placer.u_staged_fifo.count_r))) begin
          `FV_HELPER(pending_valid[age]);
        end
      end
      if (pending_valid[STAGED_DEPTH+2] && (u_placer.u_in_fifo.count_r == 2'd2)) begin
        `FV_HELPER(pending_valid[STAGED_DEPTH+3]);
      end
      begin
        logic       any;
        fv_record_t newest;
        logic       oldest_unstaged_seen;
        any = 1'b0;
        newest = '0;
        oldest_unstaged_seen = 1'b0;
        for (int age = 0; age < PENDING; age++) begin
          if (pending_valid[age]) begin
            `FV_HELPER(!session_r || !pending[age].last);
            if (any) begin
              `FV_HELPER(!newest.last);
              `FV_HELPER(pending[age].onu_first == newest.onu_last);
              `FV_HELPER(pending[age].onu_first || (pending[age].onu == newest.onu));
              `FV_HELPER(pending[age].words != '0);
            end
            if (pending[age].words == '0) begin
              `FV_HELPER(pending[age].last && !pending[age].onu_first && (records_r == 8'd1));
            end
            if (!pending_staged[age] && !oldest_unstaged_seen) begin
              oldest_unstaged_seen = 1'b1;
              if (!group_valid_r) begin
                `FV_HELPER(pending[age].onu_first || (pending[age].words == '0));
              end
              if (group_valid_r && !pending[age].onu_first) begin
                `FV_HELPER(pending[age].onu == group_staged_onu_r);
              end
            end
            if (!group_valid_r && pending_staged[age]) begin
              `FV_HELPER(pending[age].words == '0);
            end
            any = 1'b1;
            newest = pending[age];
          end
        end
        if (placer_state != FV_IDLE) begin
          `FV_HELPER(32'(records_r) == 32'(retired_r) + 32'(u_placer.current_valid_r)
                  + 32'($countones(pending_valid)));
        end
        if (any && !session_r) begin
          `FV_HELPER(newest.last);
        end
        if (any) begin
          `FV_HELPER(group_open_r == !newest.onu_last);
          `FV_HELPER(group_onu_r == newest.onu);
        end
        if (!group_valid_r && !oldest_unstaged_seen && session_r) begin
          `FV_HELPER(records_r == '0);
        end
        if (group_valid_r && !oldest_unstaged_seen && group_open_r && (placer_state != FV_IDLE)) begin
          `FV_HELPER(group_onu_r == group_staged_onu_r);
        end
      end
      if (placer_state inside {FV_FLUSH, FV_CLOSE}) begin
        `FV_HELPER(!session_r);
        `FV_HELPER(pending_valid == '0);
      end
      if (session_r && u_placer.current_valid_r) begin
        `FV_HELPER(!u_placer.current_last_r);
      end
      if (u_placer.current_valid_r && u_placer.current_last_r) begin
        `FV_HELPER(pending_valid == '0);
        `FV_HELPER(!session_r);
      end
      if (u_placer.current_valid_r && (u_placer.current_size_r == '0)) begin
        `FV_HELPER(u_placer.current_last_r && (records_r == 8'd1));
      end
      if (!group_valid_r && u_placer.current_valid_r) begin
        `FV_HELPER(u_placer.current_size_r == '0);
      end
      if (group_valid_r && (placer_state != FV_IDLE)) begin
        `FV_HELPER(SUM_W'(u_placer.group_overhead_r) == overhead_of(port_r, u_placer.group_profile_r));
        if (!u_placer.group_bad_r) begin
          `FV_HELPER(32'(u_placer.group_profile_r) < PROFILES);
          `FV_HELPER(u_placer.group_profile_r == onu_profiles_r[port_r][ONU_SEL_W'(group_staged_onu_r)]);
        end
        `FV_HELPER(32'(group_staged_onu_r) < ONUS);
      end
      for (int age = 0; age < PENDING; age++) begin
        if (pending_valid[age]) begin
          `FV_HELPER(32'(pending[age].onu) < ONUS);
        end
      end
      if (u_placer.lookup2_valid_r && u_placer.lookup2_record_r.onu_first
          && !u_placer.lookup2_bad_r) begin
        `FV_HELPER(32'(u_placer.lookup2_profile_r) < PROFILES);
        `FV_HELPER(u_placer.lookup2_profile_r
                == onu_profiles_r[port_r][ONU_SEL_W'(u_placer.lookup2_record_r.onu)]);
      end
      if (u_placer.lookup1_valid_r && u_placer.lookup1_record_r.onu_first) begin
        `FV_HELPER(onu_address_r == {port_r, ONU_SEL_W'(u_placer.lookup1_record_r.onu)});
      end
    end
  end

endmodule
