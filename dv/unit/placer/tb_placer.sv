// =============================================================================
// tb_placer.sv : timeline placer unit test against a placement model
// =============================================================================

module tb_placer;

  import gdb_pkg::*;

  localparam int unsigned PORTS = 4;
  localparam int unsigned FRAME = 3000;
  localparam int unsigned WINDOWS = 16;
  localparam int unsigned PROFILES = 4;
  localparam int unsigned LIST_ENTRIES = GRANTS_PER_LIST;
  localparam int unsigned ONUS = ONUS_PER_PORT;
  localparam int unsigned ALLOCS = ALLOCS_PER_PORT;
  localparam int unsigned COUNT_W = $clog2(LIST_ENTRIES + 1);
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                        clk;
  logic                                        rst_n;
  logic                                        enable;
  logic                                        solve_start;
  logic           [  PORT_W-1:0]               solve_port;
  logic                                        record_valid;
  logic                                        record_ready;
  grant_record_t                               record;
  logic           [   PORTS-1:0]               abandon;
  frame_status_t  [   PORTS-1:0]               frame_status;
  port_cfg_t      [   PORTS-1:0]               port_cfg;
  profile_entry_t [   PORTS-1:0][PROFILES-1:0] profiles;
  logic           [   PORTS-1:0]               serial_open;
  logic           [   PORTS-1:0]               ranging_open;
  logic           [   PORTS-1:0][   ONU_W-1:0] ranging_onu;
  logic                                        window_read;
  logic           [  PORT_W-1:0]               window_read_port;
  logic           [WINDOW_W-1:0]               window_read_index;
  window_entry_t                               window_entry;
  logic                                        window_read_bad;
  logic                                        onu_read;
  logic           [  PORT_W-1:0]               onu_read_port;
  logic           [   ONU_W-1:0]               onu_read_index;
  onu_entry_t                                  onu_entry;
  logic                                        onu_read_bad;
  onu_live_t                                   onu_live;
  logic                                        hint_read;
  logic           [  PORT_W-1:0]               hint_read_port;
  logic           [ ALLOC_W-1:0]               hint_read_alloc;
  logic           [  WORD_W-1:0]               hint_words;
  logic                                        list_write;
  logic                                        list_write_ready;
  logic           [  PORT_W-1:0]               list_write_port;
  logic           [ ENTRY_W-1:0]               list_write_index;
  list_entry_t                                 list_write_entry;
  logic                                        list_done;
  logic           [  PORT_W-1:0]               list_done_port;
  logic           [ COUNT_W-1:0]               list_done_count;
  logic           [   PORTS-1:0]               fault;
  logic                                        busy;

  // Tables seen through the read ports
  window_entry_t                               window_table         [PORTS][WINDOWS];
  onu_entry_t                                  onu_table            [PORTS][   ONUS];
  onu_live_t                                   live_table           [PORTS][   ONUS];
  logic           [  WORD_W-1:0]               hint_table           [PORTS][ ALLOCS];
  bit                                          window_bad           [PORTS][WINDOWS];
  bit                                          onu_bad              [PORTS][   ONUS];

  int unsigned                                 passed;
  int                                          cycle;
  int unsigned                                 failed;
  int unsigned                                 write_ready_percent;
  int unsigned                                 model_cuts;
  int unsigned                                 model_moves;
  int unsigned                                 model_placeholders;
  int unsigned                                 model_entries;
  int unsigned                                 model_gaps;
  int unsigned                                 record_valid_percent;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  gdb_placer #(
      .PORTS       (PORTS),
      .FRAME       (FRAME),
      .WINDOWS     (WINDOWS),
      .PROFILES    (PROFILES),
      .LIST_ENTRIES(LIST_ENTRIES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable),
      .i_solve_start      (solve_start),
      .i_solve_port       (solve_port),
      .i_record_valid     (record_valid),
      .o_record_ready     (record_ready),
      .i_record           (record),
      .i_abandon          (abandon),
      .i_frame_status     (frame_status),
      .i_port_cfg         (port_cfg),
      .i_profiles         (profiles),
      .i_serial_open      (serial_open),
      .i_ranging_open     (ranging_open),
      .i_ranging_onu      (ranging_onu),
      .o_window_read      (window_read),
      .o_window_read_port (window_read_port),
      .o_window_read_index(window_read_index),
      .i_window_entry     (window_entry),
      .i_window_read_bad  (window_read_bad),
      .o_onu_read         (onu_read),
      .o_onu_read_port    (onu_read_port),
      .o_onu_read_index   (onu_read_index),
      .i_onu_entry        (onu_entry),
      .i_onu_read_bad     (onu_read_bad),
      .i_onu_live         (onu_live),
      .o_hint_read        (hint_read),
      .o_hint_read_port   (hint_read_port),
      .o_hint_read_alloc  (hint_read_alloc),
      .i_hint_words       (hint_words),
      .o_list_write       (list_write),
      .i_list_write_ready (list_write_ready),
      .o_list_write_port  (list_write_port),
      .o_list_write_index (list_write_index),
      .o_list_write_entry (list_write_entry),
      .o_list_done        (list_done),
      .o_list_done_port   (list_done_port),
      .o_list_done_count  (list_done_count),
      .o_fault            (fault),
      .o_busy             (busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Register unit and hint store, one cycle read latency
  // ===========================================================================

  // Between reads the data lines carry junk, so a late sample shows.
  always @(posedge clk) begin
    window_entry <= window_read ? window_table[window_read_port][window_read_index] :
        window_entry_t'({$urandom, $urandom});
    onu_entry <= onu_read ? onu_table[onu_read_port][onu_read_index] : onu_entry_t'($urandom);
    onu_live <= onu_read ? live_table[onu_read_port][onu_read_index] : onu_live_t'($urandom);
    hint_words <= hint_read ? hint_table[hint_read_port][hint_read_alloc] : WORD_W'($urandom);
    window_read_bad <= window_read ? window_bad[window_read_port][window_read_index] : 1'($urandom);
    onu_read_bad <= onu_read ? onu_bad[onu_read_port][onu_read_index] : 1'($urandom);
  end

  // ===========================================================================
  // List sink and monitors
  // ===========================================================================

  list_entry_t got_list     [PORTS] [LIST_ENTRIES];
  bit          got_written  [PORTS] [LIST_ENTRIES];
  int unsigned got_writes   [PORTS];
  int unsigned done_events  [PORTS];
  int unsigned done_count   [PORTS];
  int unsigned fault_events [PORTS];
  bit          record_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (list_write && list_write_ready) begin
        got_list[list_write_port][list_write_index]    <= list_write_entry;
        got_written[list_write_port][list_write_index] <= 1'b1;
        got_writes[list_write_port]                    <= got_writes[list_write_port] + 1;
      end
      if (list_done) begin
        done_events[list_done_port] <= done_events[list_done_port] + 1;
        done_count[list_done_port]  <= 32'(list_done_count);
      end
      for (int port = 0; port < PORTS; port++) begin
        if (fault[port]) fault_events[port] <= fault_events[port] + 1;
      end
    end
    record_taken <= record_valid && record_ready;
  end

  always @(negedge clk) begin
    list_write_ready <= ($urandom_range(99, 0) < write_ready_percent);
  end

  // ===========================================================================
  // Model rules
  // ===========================================================================

  function automatic int overhead_of(int port, int profile);
    return int'(profiles[port][profile].guard) + int'(profiles[port][profile].preamble)
        + int'(profiles[port][profile].delimiter);
  endfunction

  function automatic bit reserved_in(int n, int period_log2, int phase);
    return (n % (1 << period_log2)) == phase;
  endfunction

  function automatic bit eligible_in(int port, int onu, int n);
    onu_entry_t entry;
    onu_live_t  live;
    bit         wake;
    entry = onu_table[port][onu];
    live  = live_table[port][onu];
    wake  = ((n % (1 << entry.wake_log2)) == int'(entry.wake_phase));
    return entry.enable && live.ranged && (live.power != POWER_OFF)
        && ((live.power == POWER_ACTIVE) || live.awake || wake);
  endfunction

  function automatic int offset_of(int port, int onu);
    return int'(port_cfg[port].eqd_max) - int'(live_table[port][onu].eqd);
  endfunction

  typedef struct {
    list_entry_t entry;
    int          span_start;
    int          span_end;
    bit          blocking;
    bit          has_entry;
  } item_t;

  // Reserved items without an entry over a gap of bad window words, split
  // around the open discovery windows that start in it
  function automatic void gap_items(int gap_start, int gap_end, ref item_t discovery[$],
                                    ref item_t items[$]);
    item_t piece;
    int    cursor;
    cursor = gap_start;
    while ((discovery.size() > 0) && (discovery[0].span_start < gap_end)) begin
      if (discovery[0].span_start > cursor) begin
        piece = '{default: 0};
        piece.span_start = cursor;
        piece.span_end = discovery[0].span_start;
        piece.blocking = 1;
        items.push_back(piece);
      end
      cursor = discovery[0].span_end;
      items.push_back(discovery.pop_front());
    end
    if (gap_end > cursor) begin
      piece = '{default: 0};
      piece.span_start = cursor;
      piece.span_end = gap_end;
      piece.blocking = 1;
      items.push_back(piece);
    end
    model_gaps++;
  endfunction

  // Reserved, placeholder and discovery items of frame n in walk order
  function automatic void walk_items(int port, int n, ref item_t items[$]);
    item_t discovery[$];
    item_t item;
    int    h;
    int    size;
    int    profile;
    bit    gap_open;
    int    gap_start;
    int    last_end;

    items.delete();
    if (serial_open[port]) begin
      item = '{default: 0};
      item.entry = '0;
      item.entry.grant.kind = GRANT_SERIAL;
      item.entry.grant.size = port_cfg[port].serial_size;
      item.entry.grant.start = START_W'(int'(port_cfg[port].serial_start)
                                        + int'(port_cfg[port].eqd_max));
      item.entry.rx_position = port_cfg[port].serial_start;
      item.span_start = int'(port_cfg[port].serial_start);
      item.span_end = item.span_start + int'(port_cfg[port].serial_size);
      item.blocking = 1;
      item.has_entry = 1;
      discovery.push_back(item);
    end
    if (ranging_open[port]) begin
      item = '{default: 0};
      item.entry = '0;
      item.entry.grant.kind = GRANT_RANGING;
      item.entry.grant.onu = ranging_onu[port];
      item.entry.grant.profile = onu_bad[port][ranging_onu[port]] ? '0 :
          onu_table[port][ranging_onu[port]].profile;
      item.entry.placeholder = onu_bad[port][ranging_onu[port]];
      item.entry.grant.size = port_cfg[port].ranging_size;
      item.entry.grant.start = START_W'(int'(port_cfg[port].ranging_start)
                                        + int'(port_cfg[port].eqd_max));
      item.entry.rx_position = port_cfg[port].ranging_start;
      item.span_start = int'(port_cfg[port].ranging_start);
      item.span_end = item.span_start + int'(port_cfg[port].ranging_size);
      item.blocking = 1;
      item.has_entry = 1;
      if ((discovery.size() > 0) && (item.span_start < discovery[0].span_start)) begin
        discovery.push_front(item);
      end else begin
        discovery.push_back(item);
      end
    end

    gap_open  = 0;
    gap_start = 0;
    last_end  = 0;
    for (int index = 0; index < WINDOWS; index++) begin
      window_entry_t window;
      window = window_table[port][index];
      if (window_bad[port][index]) begin
        if (!gap_open) gap_start = last_end;
        gap_open = 1;
        continue;
      end
      if (!window.enable) continue;
      if (gap_open) begin
        gap_items(gap_start, int'(window.start), discovery, items);
        gap_open = 0;
      end
      while ((discovery.size() > 0) && (discovery[0].span_start < int'(window.start))) begin
        items.push_back(discovery.pop_front());
      end
      last_end = int'(window.start) + int'(window.size);
      profile = onu_bad[port][window.onu] ? 0 : int'(onu_table[port][window.onu].profile);
      h = overhead_of(port, profile);
      size = int'(window.size) - h;
      if (size < 0) size = 0;
      if (onu_bad[port][window.onu]) size = 0;
      if ((window.kind == WINDOW_LC) && (int'(hint_table[port][window.alloc]) < size)) begin
        size = int'(hint_table[port][window.alloc]);
      end
      item = '{default: 0};
      item.entry = '0;
      item.entry.grant.kind = GRANT_WINDOW;
      item.entry.grant.alloc = window.alloc;
      item.entry.grant.onu = window.onu;
      item.entry.grant.profile = PROFILE_W'(profile);
      item.entry.grant.size = WORD_W'(size);
      item.entry.rx_position = WORD_W'(int'(window.start) + h);
      item.entry.grant.start = START_W'(int'(window.start) + h + offset_of(port, window.onu));
      item.entry.window = WINDOW_W'(index);
      item.entry.period_log2 = window.period_log2;
      item.entry.phase = window.phase;
      item.blocking = reserved_in(n, window.period_log2, window.phase);
      item.entry.placeholder = !(item.blocking && eligible_in(port, window.onu, n) && (size != 0));
      item.span_start = int'(window.start);
      item.span_end = int'(window.start) + int'(window.size);
      item.has_entry = 1;
      items.push_back(item);
    end
    if (gap_open) gap_items(gap_start, FRAME, discovery, items);
    while (discovery.size() > 0) items.push_back(discovery.pop_front());

    foreach (items[i]) begin
      items[i].entry.grant.frame_tag = TAG_W'(n);
      items[i].entry.grant.first_of_burst = 1'b1;
    end
  endfunction

  // Section 10.5 step by step
  function automatic void expected_list(int port, int n, ref grant_record_t records[$],
                                        ref list_entry_t expected[$], output int faults);
    item_t items[$];
    int    next;
    int    cursor;
    bit    open;
    bit    dropping;
    bit    group_bad;
    int    h;
    int    offset;
    int    profile;
    int    m;
    int    minimum;

    walk_items(port, n, items);
    expected.delete();
    faults    = 0;
    next      = 0;
    cursor    = 0;
    open      = 0;
    dropping  = 0;
    group_bad = 0;
    h         = 0;
    offset    = 0;
    profile   = 0;
    m         = int'(port_cfg[port].mgmt_words);
    minimum   = int'(port_cfg[port].min_grant);

    while ((next < items.size()) && !items[next].blocking) begin
      expected.push_back(items[next].entry);
      next++;
    end

    foreach (records[r]) begin
      int size;
      bit mgmt;
      bit continues;
      if (records[r].onu_first) begin
        profile   = onu_table[port][records[r].onu].profile;
        h         = overhead_of(port, profile);
        offset    = offset_of(port, records[r].onu);
        group_bad = onu_bad[port][records[r].onu];
      end
      if ((records[r].words == 0) || dropping || group_bad) continue;
      size      = int'(records[r].words);
      mgmt      = records[r].onu_first && records[r].mgmt;
      continues = open && !records[r].onu_first;
      forever begin
        int          d;
        int          rx;
        int          limit;
        list_entry_t entry;
        d                          = continues ? 0 : (mgmt ? h + m : h);
        rx                         = cursor + d;
        limit                      = (next < items.size()) ? items[next].span_start : FRAME;
        entry                      = '0;
        entry.grant.frame_tag      = TAG_W'(n);
        entry.grant.kind           = GRANT_DYNAMIC;
        entry.grant.first_of_burst = !continues;
        entry.grant.mgmt           = mgmt;
        entry.grant.profile        = PROFILE_W'(profile);
        entry.grant.onu            = records[r].onu;
        entry.grant.alloc          = records[r].alloc;
        entry.grant.start          = START_W'(rx + offset);
        entry.rx_position          = WORD_W'(rx);
        if (rx + size <= limit) begin
          entry.grant.size   = WORD_W'(size);
          entry.grant.report = records[r].report;
          expected.push_back(entry);
          cursor = rx + size;
          open   = 1;
          break;
        end
        if (next >= items.size()) begin
          faults++;
          dropping = 1;
          break;
        end
        if (limit - rx >= minimum) begin
          model_cuts++;
          entry.grant.size = WORD_W'(limit - rx);
          expected.push_back(entry);
          size = size - (limit - rx);
          if (size < minimum) size = minimum;
          mgmt = 0;
        end else begin
          model_moves++;
        end
        if (items[next].has_entry) expected.push_back(items[next].entry);
        cursor = items[next].span_end;
        next++;
        open      = 0;
        continues = 0;
        while ((next < items.size()) && !items[next].blocking) begin
          expected.push_back(items[next].entry);
          next++;
        end
      end
    end

    while (next < items.size()) begin
      if (items[next].has_entry) expected.push_back(items[next].entry);
      next++;
    end

    foreach (expected[i]) begin
      if (expected[i].placeholder) model_placeholders++;
    end
    model_entries += expected.size();
    for (int i = 0; i < expected.size(); i++) begin
      expected[i].grant.last_of_burst = (i + 1 < expected.size()) ?
          expected[i + 1].grant.first_of_burst : 1'b1;
    end
    if (expected.size() > LIST_ENTRIES) begin
      faults++;
      expected[LIST_ENTRIES-1].grant.last_of_burst = 1'b1;
      while (expected.size() > LIST_ENTRIES) void'(expected.pop_back());
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Bursts of the list never overlap each other or a reserved item, and stay
  // in the frame.
  function automatic void check_layout(int port, int n, int count);
    int spans_start[$];
    int spans_end[$];
    int burst_start;
    int burst_end;
    bit in_burst;
    bit ok;
    ok = 1;
    in_burst = 0;
    burst_start = 0;
    burst_end = 0;
    for (int index = 0; index < WINDOWS; index++) begin
      window_entry_t window;
      window = window_table[port][index];
      if (window.enable && reserved_in(n, window.period_log2, window.phase)) begin
        spans_start.push_back(int'(window.start));
        spans_end.push_back(int'(window.start) + int'(window.size));
      end
    end
    if (serial_open[port]) begin
      spans_start.push_back(int'(port_cfg[port].serial_start));
      spans_end.push_back(int'(port_cfg[port].serial_start) + int'(port_cfg[port].serial_size));
    end
    if (ranging_open[port]) begin
      spans_start.push_back(int'(port_cfg[port].ranging_start));
      spans_end.push_back(int'(port_cfg[port].ranging_start) + int'(port_cfg[port].ranging_size));
    end
    for (int i = 0; i < count; i++) begin
      list_entry_t entry;
      entry = got_list[port][i];
      if (entry.grant.kind != GRANT_DYNAMIC) continue;
      if (entry.grant.first_of_burst) begin
        burst_start = int'(entry.rx_position) - overhead_of(port, entry.grant.profile) -
            (entry.grant.mgmt ? int'(port_cfg[port].mgmt_words) : 0);
        burst_end = int'(entry.rx_position);
        in_burst = 1;
      end
      if (!in_burst || (int'(entry.rx_position) != burst_end)) ok = 0;
      if (int'(entry.grant.start) != int'(entry.rx_position) + offset_of(port, entry.grant.onu))
        ok = 0;
      burst_end = int'(entry.rx_position) + int'(entry.grant.size);
      if (entry.grant.last_of_burst) begin
        in_burst = 0;
        if ((burst_start < 0) || (burst_end > FRAME)) ok = 0;
        foreach (spans_start[s]) begin
          if ((burst_start < spans_end[s]) && (spans_start[s] < burst_end)) ok = 0;
        end
        spans_start.push_back(burst_start);
        spans_end.push_back(burst_end);
      end
    end
    expect_true(ok, $sformatf("port %0d frame %0d: bursts apart and inside the frame", port, n));
  endfunction

  function automatic void compare_list(int port, ref list_entry_t expected[$]);
    int shown;
    shown = 0;
    expect_true(done_count[port] == expected.size(), $sformatf(
                "port %0d: %0d entries, expected %0d", port, done_count[port], expected.size()));
    foreach (expected[i]) begin
      if (!got_written[port][i] || (got_list[port][i] !== expected[i])) begin
        failed++;
        if (shown++ < 4) begin
          $display("FAIL: port %0d entry %0d written %0b", port, i, got_written[port][i]);
          $display("  got      %p", got_list[port][i]);
          $display("  expected %p", expected[i]);
        end
      end else begin
        passed++;
      end
    end
    expect_true(got_writes[port] == expected.size(), $sformatf(
                "port %0d: %0d writes", port, got_writes[port]));
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function automatic void random_port(int port);
    int position;
    int placed;
    port_cfg_t cfg;

    for (int profile = 0; profile < PROFILES; profile++) begin
      profiles[port][profile] = '0;
      profiles[port][profile].guard = 8'($urandom_range(16, 0));
      profiles[port][profile].preamble = 8'($urandom_range(16, 0));
      profiles[port][profile].delimiter = 8'($urandom_range(8, 0));
    end

    cfg = port_cfg_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    cfg.eqd_max = EQD_W'($urandom_range(5000, 0));
    cfg.min_grant = WORD_W'($urandom_range(24, 1));
    cfg.mgmt_words = 8'($urandom_range(16, 0));

    for (int onu = 0; onu < ONUS; onu++) begin
      onu_table[port][onu] = onu_entry_t'($urandom);
      onu_table[port][onu].enable = ($urandom_range(9, 0) != 0);
      onu_table[port][onu].wake_log2 = 4'($urandom_range(3, 0));
      onu_table[port][onu].wake_phase = 8'($urandom_range(4, 0));
      live_table[port][onu] = onu_live_t'($urandom);
      live_table[port][onu].eqd = EQD_W'($urandom_range(int'(cfg.eqd_max), 0));
      live_table[port][onu].ranged = ($urandom_range(9, 0) != 0);
    end
    for (int alloc = 0; alloc < ALLOCS; alloc++) begin
      hint_table[port][alloc] = ($urandom_range(3, 0) == 0) ? '0 : WORD_W'($urandom_range(300, 1));
    end

    // Ascending windows with runs and gaps, disabled entries in between
    position = $urandom_range(300, 0);
    placed   = 0;
    for (int index = 0; index < WINDOWS; index++) begin
      window_entry_t window;
      window = window_entry_t'({$urandom, $urandom});
      window.enable = 1'b0;
      if (($urandom_range(4, 0) != 0) && (position < FRAME - 400)) begin
        window.enable = 1'b1;
        window.kind = 1'($urandom_range(1, 0));
        window.period_log2 = PERIOD_W'($urandom_range(2, 0));
        window.phase = PHASE_W'($urandom_range((1 << window.period_log2) - 1, 0));
        window.onu = ONU_W'($urandom_range(ONUS - 1, 0));
        window.alloc = ALLOC_W'($urandom_range(ALLOCS - 1, 0));
        window.start = WORD_W'(position);
        window.size = WORD_W
            '(overhead_of(port, onu_table[port][window.onu].profile) + $urandom_range(150, 1));
        position += int'(window.size);
        if ($urandom_range(2, 0) != 0) position += $urandom_range(400, 1);
        placed++;
      end
      window_table[port][index] = window;
    end

    // Discovery windows in gaps of every enabled window
    cfg.serial_size = WORD_W'($urandom_range(200, 20));
    cfg.ranging_size = WORD_W'($urandom_range(200, 20));
    serial_open[port] = ($urandom_range(1, 0) != 0) && find_gap(
        port, $urandom_range(FRAME - 1, 0), int'(cfg.serial_size), -1, 0, cfg.serial_start);
    ranging_open[port] = ($urandom_range(
        1, 0
    ) != 0) && find_gap(
        port,
        $urandom_range(
            FRAME - 1, 0
        ),
        int'(cfg.ranging_size),
        serial_open[port] ? int'(cfg.serial_start) : -1,
        int'(cfg.serial_size),
        cfg.ranging_start
    );
    ranging_onu[port] = ONU_W'($urandom_range(ONUS - 1, 0));
    port_cfg[port] = cfg;
  endfunction

  function automatic bit find_gap(int port, int from, int size, int other_start, int other_size,
                                  output logic [WORD_W-1:0] start);
    for (int candidate = from; candidate + size <= FRAME; candidate++) begin
      bit clear;
      clear = 1;
      for (int index = 0; index < WINDOWS; index++) begin
        window_entry_t window;
        window = window_table[port][index];
        if (window.enable && (candidate < int'(window.start) + int'(window.size))
            && (int'(window.start) < candidate + size)) begin
          clear = 0;
        end
      end
      if ((other_start >= 0) && (candidate < other_start + other_size)
          && (other_start < candidate + size)) begin
        clear = 0;
      end
      if (clear) begin
        start = WORD_W'(candidate);
        return 1;
      end
    end
    start = '0;
    return 0;
  endfunction

  // Free capacity with a reserve of h_max + mgmt_words + min_grant - 1 per
  // split point (section 10.6)
  function automatic int free_capacity(int port, int n);
    int free;
    int split_points;
    int previous_end;
    int h_max;
    free = FRAME;
    split_points = 0;
    previous_end = -1;
    h_max = 0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (overhead_of(port, profile) > h_max) h_max = overhead_of(port, profile);
    end
    for (int index = 0; index < WINDOWS; index++) begin
      window_entry_t window;
      window = window_table[port][index];
      if (window.enable && reserved_in(n, window.period_log2, window.phase)) begin
        free -= int'(window.size);
        if (int'(window.start) != previous_end) split_points++;
        previous_end = int'(window.start) + int'(window.size);
      end
    end
    if (serial_open[port]) begin
      free -= int'(port_cfg[port].serial_size);
      split_points++;
    end
    if (ranging_open[port]) begin
      free -= int'(port_cfg[port].ranging_size);
      split_points++;
    end
    return free - split_points * (h_max + int'(port_cfg[port].mgmt_words)
                                  + int'(port_cfg[port].min_grant) - 1);
  endfunction

  // Groups of records that fill the capacity, or overfill it by extra words
  function automatic void random_records(int port, int n, int groups, int extra,
                                         ref grant_record_t records[$]);
    int budget;
    int onu;
    budget = free_capacity(port, n) + extra;
    records.delete();
    for (int group = 0; (group < groups) && (budget > 0); group++) begin
      int members;
      int h;
      bit mgmt;
      onu = $urandom_range(ONUS - 1, 0);
      h = overhead_of(port, onu_table[port][onu].profile);
      mgmt = ($urandom_range(2, 0) == 0);
      budget -= h + (mgmt ? int'(port_cfg[port].mgmt_words) : 0);
      members = $urandom_range(4, 1);
      for (int member = 0; (member < members) && (budget > 0); member++) begin
        grant_record_t rec;
        int words;
        words = ($urandom_range(9, 0) == 0) ? $urandom_range(int'(port_cfg[port].min_grant), 1) :
            $urandom_range(260, 1);
        if ((group == groups - 1) && (member == members - 1)) words = budget;
        if (words > budget) words = budget;
        budget -= words;
        rec = '0;
        rec.alloc = ALLOC_W'($urandom_range(ALLOCS - 1, 0));
        rec.onu = ONU_W'(onu);
        rec.words = WORD_W'(words);
        rec.report = 1'($urandom_range(1, 0));
        rec.mgmt = (member == 0) && mgmt;
        rec.onu_first = (member == 0);
        records.push_back(rec);
      end
    end
    for (int r = 0; r < records.size(); r++) begin
      records[r].onu_last = (r + 1 == records.size()) || records[r+1].onu_first;
    end
    if (records.size() == 0) begin
      grant_record_t rec;
      rec = '0;
      records.push_back(rec);
    end
    records[records.size()-1].last = 1'b1;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic clear_capture(int port);
    for (int i = 0; i < LIST_ENTRIES; i++) got_written[port][i] = 0;
    got_writes[port]   = 0;
    done_events[port]  = 0;
    done_count[port]   = 0;
    fault_events[port] = 0;
  endtask

  task automatic start_solve(int port, int n);
    frame_status[port].count = SFC_W'(n - 1);
    step();
    solve_start = 1'b1;
    solve_port  = PORT_W'(port);
    step();
    solve_start = 1'b0;
  endtask

  // Offers the records one by one, with gaps. stop_after ends early.
  task automatic send_records(ref grant_record_t records[$], input int stop_after = -1);
    foreach (records[r]) begin
      if ((stop_after >= 0) && (r >= stop_after)) break;
      while ($urandom_range(99, 0) >= record_valid_percent) step();
      record_valid = 1'b1;
      record       = records[r];
      do step(); while (!record_taken);
      record_valid = 1'b0;
      record       = grant_record_t'($urandom);
    end
  endtask

  task automatic wait_done(int port, int limit);
    int cycles;
    cycles = 0;
    while ((done_events[port] == 0) && (cycles < limit)) begin
      step();
      cycles++;
    end
  endtask

  task automatic run_solve(int port, int n, ref grant_record_t records[$], input int delay,
                           input int expect_faults = 0);
    list_entry_t expected[$];
    int          faults;
    clear_capture(port);
    expected_list(port, n, records, expected, faults);
    start_solve(port, n);
    step(delay);
    send_records(records);
    wait_done(port, 5000);
    step(3);
    expect_true(done_events[port] == 1, $sformatf("port %0d: one completion", port));
    compare_list(port, expected);
    if (expect_faults >= 0) begin
      expect_true(faults == expect_faults, $sformatf("model faults %0d", faults));
    end
    expect_true(fault_events[port] == ((faults > 0) ? 1 : 0), $sformatf(
                "port %0d: %0d fault pulses for %0d faults", port, fault_events[port], faults));
    if (faults == 0) check_layout(port, n, int'(done_count[port]));
    expect_true(!busy, "placer idle after the list");
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  function automatic grant_record_t make_record(int alloc, int onu, int words, bit first, bit mgmt,
                                                bit report);
    grant_record_t rec;
    rec = '0;
    rec.alloc = ALLOC_W'(alloc);
    rec.onu = ONU_W'(onu);
    rec.words = WORD_W'(words);
    rec.onu_first = first;
    rec.mgmt = mgmt;
    rec.report = report;
    return rec;
  endfunction

  // A plain port: profile 0 of 10 words, every ONU eligible, no windows
  function automatic void plain_port(int port);
    for (int profile = 0; profile < PROFILES; profile++) begin
      profiles[port][profile] = '0;
      profiles[port][profile].guard = 8'(4 + profile);
      profiles[port][profile].preamble = 8'(4);
      profiles[port][profile].delimiter = 8'(2);
    end
    for (int onu = 0; onu < ONUS; onu++) begin
      onu_table[port][onu] = '0;
      onu_table[port][onu].enable = 1'b1;
      live_table[port][onu] = '0;
      live_table[port][onu].ranged = 1'b1;
      live_table[port][onu].eqd = EQD_W'(onu * 3);
    end
    for (int index = 0; index < WINDOWS; index++) window_table[port][index] = '0;
    port_cfg[port] = '0;
    port_cfg[port].eqd_max = EQD_W'(1000);
    port_cfg[port].min_grant = WORD_W'(8);
    port_cfg[port].mgmt_words = 8'(6);
    serial_open[port] = 1'b0;
    ranging_open[port] = 1'b0;
  endfunction

  task automatic directed_cases();
    grant_record_t records[$];
    int port;
    port = 1;
    plain_port(port);

    // Two ONUs back to back, management words on the first
    records.delete();
    records.push_back(make_record(3, 5, 100, 1, 1, 0));
    records.push_back(make_record(4, 5, 50, 0, 0, 1));
    records.push_back(make_record(9, 7, 20, 1, 0, 1));
    records[2].last = 1'b1;
    run_solve(port, 10, records, 20);
    expect_true(
        (got_list[port][0].rx_position == 16) && (got_list[port][1].rx_position == 116)
                && (got_list[port][2].rx_position == 176),
        "back-to-back bursts");

    // Cut at a window: 60 of 100 words fit, the rest goes past the window
    window_table[port][0] = '0;
    window_table[port][0].enable = 1'b1;
    window_table[port][0].onu = 7'd2;
    window_table[port][0].alloc = 9'd40;
    window_table[port][0].start = 16'd70;
    window_table[port][0].size = 16'd30;
    records.delete();
    records.push_back(make_record(3, 5, 100, 1, 0, 1));
    records[0].last = 1'b1;
    run_solve(port, 11, records, 5);
    expect_true(
        (got_list[port][0].grant.size == 60) && !got_list[port][0].grant.report
                && (got_list[port][1].grant.kind == GRANT_WINDOW)
                && (got_list[port][2].grant.size == 40) && got_list[port][2].grant.report
                && (got_list[port][2].rx_position == 110),
        "cut keeps the report on the rest");

    // Rest raised to the minimum grant
    records[0].words = 64;
    run_solve(port, 12, records, 5);
    expect_true(got_list[port][2].grant.size == 8, "rest raised to the minimum grant");

    // Move: fewer than min_grant words before the window
    window_table[port][0].start = 16'd15;
    records[0].words = 30;
    run_solve(port, 13, records, 5);
    expect_true(
        (got_list[port][0].grant.kind == GRANT_WINDOW) && (got_list[port][1].rx_position == 55),
        "burst moved past the window");

    // Off-phase window is free space, its placeholder opens the list
    window_table[port][0].period_log2 = 3'd1;
    window_table[port][0].phase = 7'd1;
    run_solve(port, 14, records, 5);
    expect_true(got_list[port][0].placeholder && (got_list[port][1].rx_position == 10),
                "off-phase window placed over");

    // Empty solve
    records.delete();
    records.push_back('0);
    records[0].last = 1'b1;
    run_solve(port, 15, records, 5);

    // Discovery windows in front of a window
    serial_open[port] = 1'b1;
    port_cfg[port].serial_start = 16'd0;
    port_cfg[port].serial_size = 16'd10;
    ranging_open[port] = 1'b1;
    ranging_onu[port] = 7'd9;
    port_cfg[port].ranging_start = 16'd200;
    port_cfg[port].ranging_size = 16'd40;
    window_table[port][0].period_log2 = 3'd0;
    window_table[port][0].phase = 7'd0;
    records.delete();
    records.push_back(make_record(1, 3, 300, 1, 1, 1));
    records[0].last = 1'b1;
    run_solve(port, 16, records, 5);
    serial_open[port]  = 1'b0;
    ranging_open[port] = 1'b0;

    // Truncation and overflow, with their assertions silenced
    $assertoff(0, u_dut.a_no_truncation);
    $assertoff(0, u_dut.a_no_overflow);
    records.delete();
    records.push_back(make_record(1, 3, FRAME - 100, 1, 0, 0));
    records.push_back(make_record(2, 4, 200, 1, 0, 0));
    records.push_back(make_record(3, 4, 20, 0, 0, 0));
    records[2].last = 1'b1;
    window_table[port][0].enable = 1'b0;
    run_solve(port, 17, records, 5, 1);
    records.delete();
    for (int r = 0; r < LIST_ENTRIES + 10; r++) begin
      records.push_back(make_record(r % ALLOCS, r % ONUS, 1, 1, 0, 0));
    end
    records[records.size()-1].last = 1'b1;
    run_solve(port, 18, records, 5, 1);
    $asserton(0, u_dut.a_no_truncation);
    $asserton(0, u_dut.a_no_overflow);
  endtask

  // A bad window word with both discovery windows in its gap, records
  // carried past every item, and bad ONU entries of a window, of the ranging
  // ONU and of a record group
  task automatic ecc_cases();
    grant_record_t records      [$];
    int            port;
    bit            ok;
    int            windows_seen;
    port = 2;
    plain_port(port);
    window_table[port][0]        = '0;
    window_table[port][0].enable = 1'b1;
    window_table[port][0].onu    = 7'd2;
    window_table[port][0].alloc  = 9'd40;
    window_table[port][0].start  = 16'd100;
    window_table[port][0].size   = 16'd20;
    window_table[port][1]        = window_table[port][0];
    window_table[port][1].onu    = 7'd3;
    window_table[port][1].start  = 16'd500;
    window_table[port][1].size   = 16'd40;
    window_table[port][2]        = window_table[port][0];
    window_table[port][2].onu    = 7'd4;
    window_table[port][2].start  = 16'd900;
    window_table[port][2].size   = 16'd30;
    window_bad[port][1]          = 1;
    serial_open[port]            = 1'b1;
    port_cfg[port].serial_start  = 16'd300;
    port_cfg[port].serial_size   = 16'd50;
    ranging_open[port]           = 1'b1;
    ranging_onu[port]            = 7'd9;
    port_cfg[port].ranging_start = 16'd400;
    port_cfg[port].ranging_size  = 16'd30;
    records.delete();
    records.push_back(make_record(1, 5, 50, 1, 0, 1));
    records.push_back(make_record(2, 6, 200, 1, 0, 1));
    records.push_back(make_record(3, 7, 100, 1, 0, 1));
    records[2].last = 1'b1;
    run_solve(port, 30, records, 5);
    ok = 1;
    windows_seen = 0;
    for (int i = 0; i < int'(done_count[port]); i++) begin
      list_entry_t entry;
      int          burst_start;
      entry = got_list[port][i];
      if (entry.grant.kind == GRANT_WINDOW) begin
        windows_seen++;
        if (entry.window == 1) ok = 0;
      end
      if (entry.grant.kind == GRANT_DYNAMIC) begin
        burst_start = int'(entry.rx_position) - 10;
        if (!entry.grant.first_of_burst) burst_start = int'(entry.rx_position);
        if ((burst_start < 930) && (int'(entry.rx_position) + int'(entry.grant.size) > 120)) ok = 0;
      end
    end
    expect_true(ok && (windows_seen == 2) && (done_count[port] >= 7),
                "no entry of the bad window and no burst from 120 to 930");

    // Gap to the frame end, and two bad words in a row
    window_bad[port][2] = 1;
    run_solve(port, 31, records, 5, -1);
    window_bad[port][0] = 1;
    run_solve(port, 32, records, 5, -1);

    // Bad ONU entries: window placeholder of size 0, ranging placeholder,
    // records of the ONU not placed
    window_bad[port][0] = 0;
    window_bad[port][1] = 0;
    window_bad[port][2] = 0;
    onu_bad[port][2]    = 1;
    onu_bad[port][9]    = 1;
    onu_bad[port][6]    = 1;
    run_solve(port, 33, records, 5);
    ok = 1;
    for (int i = 0; i < int'(done_count[port]); i++) begin
      list_entry_t entry;
      entry = got_list[port][i];
      if ((entry.grant.kind == GRANT_WINDOW) && (entry.window == 0)) begin
        ok &= entry.placeholder && (entry.grant.size == 0);
      end
      if (entry.grant.kind == GRANT_RANGING) ok &= entry.placeholder;
      if ((entry.grant.kind == GRANT_DYNAMIC) && (entry.grant.onu == 6)) ok = 0;
    end
    expect_true(ok, "bad ONU entries give placeholders and drop the ONU's records");
    for (int onu = 0; onu < ONUS; onu++) onu_bad[port][onu] = 0;
    serial_open[port]  = 1'b0;
    ranging_open[port] = 1'b0;

    // The gap starts at the end of window 0 in a frame where window 0 is not
    // due, so bursts may cover window 0 but nothing from 120 to 900
    window_table[port][0].period_log2 = 4'd1;
    window_table[port][0].phase       = 7'd1;
    window_bad[port][1]               = 1;
    run_solve(port, 34, records, 5, -1);
    expect_true(bursts_over(port, 100, 120) && !bursts_over(port, 120, 900),
                "gap from the end of a window that is not due");

    // A bad word of a disabled window opens the same gap
    window_table[port][1].enable = 1'b0;
    run_solve(port, 36, records, 5, -1);
    expect_true(bursts_over(port, 100, 120) && !bursts_over(port, 120, 900),
                "gap of a bad word whose window is disabled");
    window_table[port][1].enable = 1'b1;
    window_bad[port][1]          = 0;

    // A due window whose ONU entry is bad keeps its span, with profile 0
    window_table[port][0].period_log2 = 4'd0;
    window_table[port][0].phase       = 7'd0;
    onu_table[port][2].profile        = 2'd1;
    onu_bad[port][2]                  = 1;
    run_solve(port, 38, records, 5);
    ok = !bursts_over(port, 100, 120);
    for (int i = 0; i < int'(done_count[port]); i++) begin
      list_entry_t entry;
      entry = got_list[port][i];
      if ((entry.grant.kind == GRANT_WINDOW) && (entry.window == 0)) begin
        ok &= entry.placeholder && (entry.grant.size == 0) && (entry.grant.profile == 0)
            && (entry.rx_position == 110);
      end
    end
    expect_true(ok, "window of a bad ONU entry reserved with profile 0");
    onu_bad[port][2]           = 0;
    onu_table[port][2].profile = 2'd0;
  endtask

  // A streamed burst of the list, header included, overlaps first to last - 1
  function automatic bit bursts_over(int port, int first, int last);
    for (int i = 0; i < int'(done_count[port]); i++) begin
      list_entry_t entry;
      int          burst_start;
      entry = got_list[port][i];
      if (entry.grant.kind != GRANT_DYNAMIC) continue;
      burst_start = int'(entry.rx_position);
      if (entry.grant.first_of_burst) begin
        burst_start -= 10 + (entry.grant.mgmt ? 6 : 0);
      end
      if ((burst_start < last) && (int'(entry.rx_position) + int'(entry.grant.size) > first)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Random solves with bad window words and ONU entries
  task automatic random_ecc_cases(int solves);
    grant_record_t records[$];
    for (int iteration = 0; iteration < solves; iteration++) begin
      int port;
      int n;
      port = $urandom_range(PORTS - 1, 0);
      n = $urandom_range(65535, 1);
      write_ready_percent = ($urandom_range(3, 0) == 0) ? 30 : 90;
      record_valid_percent = ($urandom_range(3, 0) == 0) ? 40 : 100;
      random_port(port);
      for (int index = 0; index < WINDOWS; index++) begin
        window_bad[port][index] = ($urandom_range(5, 0) == 0);
      end
      for (int onu = 0; onu < ONUS; onu++) onu_bad[port][onu] = ($urandom_range(15, 0) == 0);
      random_records(port, n, $urandom_range(40, 1), 0, records);
      run_solve(port, n, records, $urandom_range(30, 0), -1);
      for (int index = 0; index < WINDOWS; index++) window_bad[port][index] = 0;
      for (int onu = 0; onu < ONUS; onu++) onu_bad[port][onu] = 0;
    end
  endtask

  // One record per cycle, and the window tail at one entry per cycle
  task automatic throughput_case();
    grant_record_t records[$];
    int port;
    int started;
    int port_windows;
    port = 0;
    plain_port(port);
    write_ready_percent  = 100;
    record_valid_percent = 100;
    records.delete();
    for (int r = 0; r < 200; r++) begin
      records.push_back(make_record(r, r / 4, 10, (r % 4) == 0, 0, 1));
    end
    records[records.size()-1].last = 1'b1;
    clear_capture(port);
    start_solve(port, 30);
    step(20);
    started = cycle;
    send_records(records);
    wait_done(port, 5000);
    expect_true(cycle - started <= 200 + 20, $sformatf(
                "200 records placed in %0d cycles", cycle - started));

    port_windows = 0;
    for (int index = 0; index < WINDOWS; index++) begin
      window_table[port][index] = '0;
      window_table[port][index].enable = 1'b1;
      window_table[port][index].start = WORD_W'(1000 + 40 * index);
      window_table[port][index].size = 16'd30;
      port_windows++;
    end
    records.delete();
    records.push_back('0);
    records[0].last = 1'b1;
    clear_capture(port);
    start_solve(port, 31);
    step(40);
    started = cycle;
    send_records(records);
    wait_done(port, 5000);
    expect_true(cycle - started <= port_windows + 12, $sformatf(
                "tail of %0d windows written in %0d cycles", port_windows, cycle - started));
    expect_true(done_count[port] == port_windows, "tail list complete");
  endtask

  // A solve abandoned halfway leaves no completion, and the next one is exact.
  task automatic abandon_case();
    grant_record_t records[$];
    int port;
    port = 2;
    random_port(port);
    random_records(port, 7, 20, 0, records);
    clear_capture(port);
    start_solve(port, 7);
    step(4);
    send_records(records, records.size() / 2);
    step(2);
    abandon[port] = 1'b1;
    step();
    abandon = '0;
    step(20);
    expect_true((done_events[port] == 0) && !busy, "abandoned solve never completes");
    random_records(port, 8, 20, 0, records);
    run_solve(port, 8, records, 1);
  endtask

  // Entries of an abandoned solve still queued when a second solve is
  // abandoned in the cycle after its start, and a third starts at once. Two
  // starts bring a one-bit tag back to its old value, so this is the spacing
  // where a leftover would pass for current.
  task automatic stale_case();
    grant_record_t stale_records[$];
    grant_record_t records      [$];
    list_entry_t   expected     [$];
    int            port;
    int            faults;
    int            offered;
    bit            foreign;
    port = 0;
    plain_port(port);
    for (int index = 0; index < WINDOWS; index++) begin
      window_table[port][index] = '0;
      window_table[port][index].enable = 1'b1;
      window_table[port][index].onu = ONU_W'(index);
      window_table[port][index].alloc = ALLOC_W'(400 + index);
      window_table[port][index].start = WORD_W'(1500 + 40 * index);
      window_table[port][index].size = 16'd30;
    end
    for (int r = 0; r < 12; r++) begin
      stale_records.push_back(make_record(300 + r, 20 + r, 10, 1, 0, 1));
      stale_records[r].onu_last = 1'b1;
    end
    stale_records[11].last = 1'b1;
    for (int r = 0; r < 6; r++) begin
      records.push_back(make_record(10 + r, 40 + r, 20, 1, 0, 1));
      records[r].onu_last = 1'b1;
    end
    records[5].last = 1'b1;

    // First solve backs up behind a stalled list and is abandoned
    clear_capture(port);
    write_ready_percent  = 0;
    record_valid_percent = 100;
    start_solve(port, 40);
    offered = 0;
    for (int cycles = 0; (cycles < 40) && (offered < stale_records.size()); cycles++) begin
      record_valid = 1'b1;
      record       = stale_records[offered];
      step();
      if (record_taken) offered++;
    end
    expect_true(offered >= 8, $sformatf("%0d records queued before the abandon", offered));
    abandon[port] = 1'b1;
    step();
    abandon                  = '0;
    record_valid             = 1'b0;

    // Second solve starts at once and is abandoned in the next cycle
    frame_status[port].count = SFC_W'(40);
    solve_start              = 1'b1;
    solve_port               = PORT_W'(port);
    step();
    solve_start   = 1'b0;
    abandon[port] = 1'b1;
    step();
    abandon = '0;

    // Third solve starts in the cycle after, and must see none of the first
    write_ready_percent = 100;
    expected_list(port, 42, records, expected, faults);
    clear_capture(port);
    frame_status[port].count = SFC_W'(41);
    solve_start = 1'b1;
    step();
    solve_start = 1'b0;
    send_records(records);
    wait_done(port, 5000);
    step(3);
    foreign = 0;
    for (int i = 0; i < LIST_ENTRIES; i++) begin
      if (got_written[port][i]
          && ((int'(got_list[port][i].grant.alloc) inside {[300 : 311]})
              || (got_list[port][i].grant.frame_tag != TAG_W'(42)))) begin
        foreign = 1;
      end
    end
    expect_true(!foreign, "no entry of an abandoned solve placed");
    expect_true(done_events[port] == 1, "solve after two abandons completes once");
    compare_list(port, expected);
    expect_true(faults == 0, "model places the solve after two abandons whole");
    for (int index = 0; index < WINDOWS; index++) window_table[port][index] = '0;
  endtask

  task automatic random_cases(int solves);
    grant_record_t records[$];
    for (int iteration = 0; iteration < solves; iteration++) begin
      int port;
      int n;
      port = $urandom_range(PORTS - 1, 0);
      n = $urandom_range(65535, 1);
      write_ready_percent = ($urandom_range(3, 0) == 0) ? 30 : 90;
      record_valid_percent = ($urandom_range(3, 0) == 0) ? 40 : 100;
      random_port(port);
      random_records(port, n, $urandom_range(40, 1), 0, records);
      run_solve(port, n, records, $urandom_range(30, 0));
    end
  endtask

  // Reset in the middle of a solve, then a solve start in the first cycle
  task automatic reset_case();
    grant_record_t records[$];
    int port;
    port = 3;
    random_port(port);
    random_records(port, 21, 10, 0, records);
    start_solve(port, 21);
    send_records(records, 3);
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    expect_true(!busy && !list_write && !list_done && (fault == '0), "reset clears the placer");
    clear_capture(port);
    frame_status[port].count = SFC_W'(21);
    solve_start = 1'b1;
    solve_port = PORT_W'(port);
    step();
    solve_start = 1'b0;
    begin
      list_entry_t expected[$];
      int          faults;
      random_records(port, 22, 10, 0, records);
      expected_list(port, 22, records, expected, faults);
      send_records(records);
      wait_done(port, 5000);
      step(3);
      compare_list(port, expected);
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    enable = 1'b1;
    solve_start = 1'b0;
    solve_port = '0;
    record_valid = 1'b0;
    record = '0;
    abandon = '0;
    frame_status = '0;
    write_ready_percent = 100;
    record_valid_percent = 100;
    for (int port = 0; port < PORTS; port++) begin
      random_port(port);
      clear_capture(port);
    end

    do_reset();
    step(2);
    directed_cases();
    throughput_case();
    write_ready_percent = 60;
    abandon_case();
    stale_case();
    write_ready_percent = 60;
    model_cuts = 0;
    model_moves = 0;
    model_placeholders = 0;
    model_entries = 0;
    random_cases(300);
    $display("random solves: %0d entries, %0d cuts, %0d moves, %0d placeholders", model_entries,
             model_cuts, model_moves, model_placeholders);
    expect_true((model_cuts > 50) && (model_moves > 50) && (model_placeholders > 50),
                "random solves reach cuts, moves and placeholders");
    ecc_cases();
    model_gaps = 0;
    model_placeholders = 0;
    random_ecc_cases(200);
    $display("random solves with bad words: %0d gaps, %0d placeholders", model_gaps,
             model_placeholders);
    expect_true((model_gaps > 50) && (model_placeholders > 50),
                "random solves with bad words reach gaps and placeholders");
    reset_case();

    $display("tb_placer: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_placer: failures");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_placer: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_placer: watchdog time-out");
  end

endmodule
