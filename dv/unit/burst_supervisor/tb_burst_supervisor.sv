// =============================================================================
// tb_burst_supervisor.sv : burst supervisor test against a reference model
// =============================================================================

// =============================================================================
// Reference model of one port
// =============================================================================

class supervisor_model;

  localparam int ONUS = 128;

  typedef struct {
    bit governed;
    bit fallback;
    bit closed;
    int cursor;
    int expected[$];
    int owner[$];
    bit serial;
    int serial_start;
    int serial_end;
    bit ranging;
    int ranging_start;
    int ranging_end;
    int tolerance;
  } frame_t;

  frame_t      frames[int];
  int          current;
  bit          in_sync;
  bit          armed;
  bit          open_valid;
  int          open_onu;
  int          tolerance;

  int unsigned lost        [ONUS];
  int unsigned late        [ONUS];
  int unsigned rogue       [ONUS];
  int unsigned port_lost;
  int unsigned port_late;
  int unsigned port_rogue;
  int unsigned errors;
  int unsigned dropped;
  int unsigned on_time;

  function new();
    reset();
  endfunction

  function void reset();
    frames.delete();
    current    = -1;
    in_sync    = 0;
    armed      = 0;
    open_valid = 0;
    open_onu   = 0;
    foreach (lost[onu]) begin
      lost[onu]  = 0;
      late[onu]  = 0;
      rogue[onu] = 0;
    end
    port_lost  = 0;
    port_late  = 0;
    port_rogue = 0;
    errors     = 0;
    dropped    = 0;
    on_time    = 0;
  endfunction

  function void sync_lost();
    in_sync    = 0;
    armed      = 0;
    open_valid = 0;
    frames.delete();
  endfunction

  // The frame that starts now, with its governing list if it has one
  function void frame_start(int number, frame_t frame);
    in_sync = 1;
    current = number;
    frame.closed = 0;
    frame.cursor = 0;
    frames[number] = frame;
    if (frame.governed) armed = 1;
    if (frames.exists(number - 2)) frames.delete(number - 2);
  endfunction

  function bit is_open(int number);
    return frames.exists(number) && frames[number].governed && !frames[number].closed;
  endfunction

  function void count_lost(int number);
    int onu;
    onu = frames[number].owner[frames[number].cursor];
    if (lost[onu] < 65535) lost[onu]++;
    port_lost++;
    frames[number].cursor++;
  endfunction

  function void close(int number);
    while (frames[number].cursor < frames[number].expected.size()) count_lost(number);
    frames[number].closed = 1;
  endfunction

  function void cutoff();
    if (is_open(current - 1)) close(current - 1);
  endfunction

  function void rogue_for(int onu);
    if (rogue[onu] < 65535) rogue[onu]++;
    port_rogue++;
  endfunction

  function bit in_window(int number, int position);
    if (frames[number].fallback) return 0;
    if (frames[number].serial && (position >= frames[number].serial_start)
        && (position < frames[number].serial_end))
      return 1;
    if (frames[number].ranging && (position >= frames[number].ranging_start)
        && (position < frames[number].ranging_end))
      return 1;
    return 0;
  endfunction

  // One supervisor event as it is taken from the stream
  function void take(int kind, int tag, int onu, int position);
    int number;
    if (!in_sync || !armed) begin
      dropped++;
      return;
    end
    if (tag == (current & 15)) begin
      if (is_open(current - 1)) close(current - 1);
      if (!(frames.exists(current) && frames[current].governed)) begin
        dropped++;
        return;
      end
      number = current;
    end else if (tag == ((current - 1) & 15)) begin
      if (is_open(current - 1)) begin
        number = current - 1;
      end else if (!(frames.exists(current - 1) && frames[current-1].governed)) begin
        dropped++;
        return;
      end else begin
        errors++;
        return;
      end
    end else begin
      errors++;
      return;
    end
    handle(number, kind, onu, position);
  endfunction

  function void handle(int number, int kind, int onu, int position);
    int m;
    int i;
    int tolerance;
    tolerance = frames[number].tolerance;
    if (in_window(number, position)) begin
      dropped++;
      return;
    end
    m = frames[number].expected.size();
    if ((kind == 1) || (kind == 3)) begin
      // Skip bursts that this event cannot be
      forever begin
        bit could_be;
        i = frames[number].cursor;
        if (i >= m) break;
        if (!(frames[number].expected[i] + tolerance < position)) break;
        could_be = (frames[number].owner[i] == onu)
                   && ((i == m - 1) || (position < frames[number].expected[i+1] - tolerance));
        if (could_be) break;
        count_lost(number);
      end
      i = frames[number].cursor;
      if (kind == 1) begin
        open_valid = 1;
        open_onu   = onu;
        if ((i < m) && (frames[number].owner[i] == onu)
            && (position >= frames[number].expected[i] - tolerance)
            && (position <= frames[number].expected[i] + tolerance)) begin
          frames[number].cursor++;
          on_time++;
        end else if ((i < m) && (frames[number].owner[i] == onu)
                     && (position > frames[number].expected[i] + tolerance)) begin
          frames[number].cursor++;
          if (late[onu] < 65535) late[onu]++;
          port_late++;
        end else begin
          rogue_for(onu);
        end
      end else begin
        if ((i < m) && (frames[number].owner[i] == onu)
            && (position >= frames[number].expected[i] - tolerance)
            && (position <= frames[number].expected[i] + tolerance)) begin
          count_lost(number);
        end else begin
          errors++;
        end
      end
    end else if (kind == 2) begin
      if (open_valid && (open_onu == onu)) open_valid = 0;
      else rogue_for(onu);
    end else begin
      port_rogue++;
    end
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

module tb_burst_supervisor;

  import gdb_pkg::*;
  import gdb_placement_pkg::*;

  localparam int unsigned PORTS = 2;
  localparam int unsigned PROFILES = PROFILES_PER_PORT;
  localparam int unsigned ONUS = ONUS_PER_PORT;
  localparam int unsigned FRAME = 2400;
  localparam int unsigned FRAMES = 400;
  localparam int unsigned CUTOFF = 900;
  localparam int unsigned DEADLINE = 2000;

  logic                                          clk;
  logic                                          rst_n;
  logic                                          enable;
  logic                                          sleep;
  logic                                          active;
  logic                                          init_done;
  frame_status_t  [     PORTS-1:0]               frame_status;
  port_cfg_t      [     PORTS-1:0]               port_cfg;
  profile_entry_t [     PORTS-1:0][PROFILES-1:0] profiles;
  logic           [     PORTS-1:0]               serial_open;
  logic           [     PORTS-1:0]               ranging_open;
  list_view_t     [     PORTS-1:0]               current_view;
  list_view_t     [     PORTS-1:0]               previous_view;
  logic           [     PORTS-1:0]               list_read;
  logic           [     PORTS-1:0]               list_read_previous;
  logic           [     PORTS-1:0][ ENTRY_W-1:0] list_read_index;
  list_entry_t    [     PORTS-1:0]               list_entry;
  logic           [     PORTS-1:0]               event_valid;
  logic           [     PORTS-1:0]               event_ready;
  logic           [     PORTS-1:0][STREAM_W-1:0] event_data;
  logic           [     PORTS-1:0]               usage_valid;
  logic           [     PORTS-1:0]               usage_ready;
  logic           [     PORTS-1:0]               ranging_valid;
  logic           [     PORTS-1:0]               ranging_ready;
  burst_event_t   [     PORTS-1:0]               routed_event;
  logic                                          host_valid;
  logic           [    PORT_W-1:0]               host_port;
  logic           [     ONU_W-1:0]               host_onu;
  logic                                          host_word;
  logic                                          host_done;
  logic           [APB_DATA_W-1:0]               host_data;
  logic           [     PORTS-1:0]               usage_error;
  logic           [     PORTS-1:0]               ranging_error;
  logic           [     PORTS-1:0]               lost;
  logic           [     PORTS-1:0]               late;
  logic           [     PORTS-1:0]               rogue;
  logic           [     PORTS-1:0]               event_error;
  logic                                          host_error;
  logic                                          scrub_slot;
  logic                                          scrub_start;
  logic                                          inject_valid;
  logic           [           6:0]               inject_instance;
  logic           [          11:0]               inject_word;
  logic           [           1:0]               inject_lane;
  logic           [           6:0]               inject_first;
  logic           [           6:0]               inject_second;
  logic                                          inject_two;
  logic                                          inject_done;
  logic           [           4:0]               ecc_corrected;
  logic           [           4:0]               ecc_uncorrectable;
  logic                                          ecc_first_valid;
  logic           [           6:0]               ecc_first_instance;
  logic           [          11:0]               ecc_first_word;
  logic           [           1:0]               ecc_first_lane;
  logic           [           4:0]               scrub_writes;

  gdb_burst_supervisor #(
      .PORTS(PORTS)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable),
      .i_sleep             (sleep),
      .o_active            (active),
      .o_init_done         (init_done),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_profiles          (profiles),
      .i_serial_open       (serial_open),
      .i_ranging_open      (ranging_open),
      .i_current           (current_view),
      .i_previous          (previous_view),
      .o_list_read         (list_read),
      .o_list_read_previous(list_read_previous),
      .o_list_read_index   (list_read_index),
      .i_list_entry        (list_entry),
      .i_burst_event_valid (event_valid),
      .o_burst_event_ready (event_ready),
      .i_burst_event_data  (event_data),
      .o_usage_valid       (usage_valid),
      .i_usage_ready       (usage_ready),
      .o_ranging_valid     (ranging_valid),
      .i_ranging_ready     (ranging_ready),
      .o_routed_event      (routed_event),
      .i_host_read_valid   (host_valid),
      .i_host_read_port    (host_port),
      .i_host_read_onu     (host_onu),
      .i_host_read_word    (host_word),
      .o_host_read_done    (host_done),
      .o_host_read_data    (host_data),
      .o_host_read_error   (host_error),
      .i_usage_error       (usage_error),
      .i_ranging_error     (ranging_error),
      .o_lost              (lost),
      .o_late              (late),
      .o_rogue             (rogue),
      .o_event_error       (event_error),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done),
      .o_ecc_corrected     (ecc_corrected),
      .o_ecc_uncorrectable (ecc_uncorrectable),
      .o_ecc_first_valid   (ecc_first_valid),
      .o_ecc_first_instance(ecc_first_instance),
      .o_ecc_first_word    (ecc_first_word),
      .o_ecc_first_lane    (ecc_first_lane),
      .o_scrub_writes      (scrub_writes)
  );

  // The power coordinator enables the unit in the cycle it asks, with a few
  // extra enabled cycles, and the counter RAM sleeps otherwise.
  logic extra_enable;
  assign enable = active || extra_enable || scrub_slot;
  assign sleep  = !enable;

  // ===========================================================================
  // Test state
  // ===========================================================================

  typedef struct {
    bit                       published;
    bit                       fallback;
    bit                       serial_offered;
    bit                       ranging_offered;
    list_entry_t              entries[$];
    supervisor_model::frame_t model_frame;
  } list_t;

  supervisor_model model               [PORTS];
  list_t           lists               [PORTS] [int];
  int              frame_number        [PORTS];
  int              next_list           [PORTS];
  int              current_list        [PORTS];
  int              previous_list       [PORTS];
  int unsigned     position            [PORTS];
  bit              in_sync             [PORTS];
  int unsigned     sync_off_frames     [PORTS];
  burst_event_t    pending             [PORTS] [$];
  int unsigned     seen_lost           [PORTS];
  int unsigned     seen_late           [PORTS];
  int unsigned     seen_rogue          [PORTS];
  int unsigned     seen_errors         [PORTS];
  int unsigned     expected_errors     [PORTS];
  int unsigned     usage_sent          [PORTS];
  int unsigned     usage_routed        [PORTS];
  int unsigned     ranging_sent        [PORTS];
  int unsigned     ranging_routed      [PORTS];
  int unsigned     passed;
  int unsigned     failed;
  int unsigned     host_reads;
  bit              traffic;
  bit              closing_by_tag      [PORTS];
  bit              shift_pending       [PORTS];
  bit              force_loss          [PORTS];
  int unsigned     quick_acquire       [PORTS];
  int unsigned     acquire_in          [PORTS];
  bit              acquire_start       [PORTS];
  int unsigned     cutoff_at           [PORTS];
  bit              directed;
  bit              swap_settings;
  int unsigned     settings_swaps;
  int              directed_bursts;
  int              directed_long;
  int unsigned     bad_entries;

  // ===========================================================================
  // Scrub slots, injection and error report
  // ===========================================================================

  int unsigned     slot_left;
  bit              random_slots;
  int unsigned     slot_cycle;
  int unsigned     total_corrected;
  int unsigned     total_uncorrectable;
  int unsigned     total_scrub_writes;
  int unsigned     inject_done_cycle;
  int unsigned     cycle_count;
  bit              first_seen;
  int unsigned     first_instance;
  int unsigned     first_word;
  int unsigned     first_lane;
  bit              host_error_seen;
  int unsigned     slot_requests;
  int unsigned     slots_granted;
  int unsigned     inject_dones;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (rst_n) begin
      total_corrected     <= total_corrected + ecc_corrected;
      total_uncorrectable <= total_uncorrectable + ecc_uncorrectable;
      total_scrub_writes  <= total_scrub_writes + scrub_writes;
      if (inject_done) begin
        inject_done_cycle <= cycle_count;
        inject_dones      <= inject_dones + 1;
      end
      if (ecc_first_valid) begin
        first_seen     <= 1;
        first_instance <= ecc_first_instance;
        first_word     <= ecc_first_word;
        first_lane     <= ecc_first_lane;
      end
      if (host_done) host_error_seen <= host_error;
    end
  end

  // Slots of four cycles, as the power coordinator grants them
  always @(negedge clk) begin
    if (!rst_n || !init_done) begin
      slot_left   <= 0;
      scrub_slot  <= 1'b0;
      scrub_start <= 1'b0;
    end else if (slot_left > 0) begin
      slot_left   <= slot_left - 1;
      scrub_slot  <= 1'b1;
      scrub_start <= 1'b0;
    end else if ((slot_requests != slots_granted) || (random_slots && ($urandom_range(
            150
        ) == 0))) begin
      if (slot_requests != slots_granted) slots_granted <= slots_granted + 1;
      slot_left   <= 3;
      scrub_slot  <= 1'b1;
      scrub_start <= 1'b1;
      slot_cycle  <= cycle_count;
    end else begin
      scrub_slot  <= 1'b0;
      scrub_start <= 1'b0;
    end
  end

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_burst_supervisor: FAIL at %0t: %s", $time, what);
    end
  endfunction

  // ===========================================================================
  // Grant output stand-in
  // ===========================================================================

  function automatic list_view_t view_of(int port, int number);
    list_view_t view;
    view = '0;
    if ((number >= 0) && lists[port].exists(number) && lists[port][number].published) begin
      view.valid    = 1'b1;
      view.fallback = lists[port][number].fallback;
      view.count    = (ENTRY_W + 1)'(lists[port][number].entries.size());
    end
    return view;
  endfunction

  function automatic void drive_views(int port);
    current_view[port]  = view_of(port, current_list[port]);
    previous_view[port] = view_of(port, previous_list[port]);
  endfunction

  // Reads see the views of the read cycle and answer after the edge
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (list_read[port]) begin
        int number;
        number = list_read_previous[port] ? previous_list[port] : current_list[port];
        if (lists[port].exists(
                number
            ) && (32'(list_read_index[port]) < lists[port][number].entries.size())) begin
          list_entry[port] <= lists[port][number].entries[list_read_index[port]];
        end else begin
          list_entry[port] <= '1;
          check(0, $sformatf("list read outside a published list on port %0d", port));
        end
      end
    end
  end

  // ===========================================================================
  // List generation
  // ===========================================================================

  function automatic int overhead_of(int port, int profile);
    return int'(profiles[port][profile].preamble) + int'(profiles[port][profile].delimiter);
  endfunction

  function automatic void add_entry(int port, int number, grant_kind_e kind, int onu, int rx,
                                    int size, int profile, bit first, bit mgmt, bit placeholder);
    list_entry_t entry;
    entry                      = '0;
    entry.grant.kind           = 2'(kind);
    entry.grant.onu            = ONU_W'(onu);
    entry.grant.alloc          = ALLOC_W'($urandom_range(511));
    entry.grant.size           = WORD_W'(size);
    entry.grant.profile        = PROFILE_W'(profile);
    entry.grant.first_of_burst = first;
    entry.grant.last_of_burst  = 1'b1;
    entry.grant.mgmt           = mgmt;
    entry.grant.fallback       = lists[port][number].fallback;
    entry.rx_position          = WORD_W'(rx);
    entry.placeholder          = placeholder;
    if (!first && (lists[port][number].entries.size() > 0)) begin
      lists[port][number].entries[$].grant.last_of_burst = 1'b0;
    end
    lists[port][number].entries.push_back(entry);
  endfunction

  function automatic supervisor_model::frame_t blank_frame();
    supervisor_model::frame_t frame;
    frame.governed      = 0;
    frame.fallback      = 0;
    frame.closed        = 0;
    frame.cursor        = 0;
    frame.expected      = {};
    frame.owner         = {};
    frame.serial        = 0;
    frame.serial_start  = 0;
    frame.serial_end    = 0;
    frame.ranging       = 0;
    frame.ranging_start = 0;
    frame.ranging_end   = 0;
    frame.tolerance     = 0;
    return frame;
  endfunction

  // A list as the placer lays it out, with the fallback view applied
  function automatic void make_list(int port, int number, bit published, bit fallback);
    int cursor;
    int bursts;
    supervisor_model::frame_t frame;

    lists[port][number].published = published;
    lists[port][number].fallback = fallback;
    lists[port][number].entries = {};
    frame = blank_frame();
    frame.governed = published;
    frame.fallback = fallback;

    frame.serial = serial_open[port];
    frame.serial_start = int'(port_cfg[port].serial_start);
    frame.serial_end = int'(port_cfg[port].serial_start) + int'(port_cfg[port].serial_size);
    frame.ranging = ranging_open[port];
    frame.ranging_start = int'(port_cfg[port].ranging_start);
    frame.ranging_end = int'(port_cfg[port].ranging_start) + int'(port_cfg[port].ranging_size);
    frame.tolerance = int'(port_cfg[port].burst_tolerance);

    // Long list of profile 0 bursts 30 words apart, eight ONUs in turn
    if (directed && (port == 0) && (directed_long > 0)) begin
      for (int burst = 0; burst < directed_long; burst++) begin
        add_entry(port, number, GRANT_DYNAMIC, 20 + burst % 8, 112 + 30 * burst, 10, 0, 1, 0, 0);
        frame.expected.push_back(100 + 30 * burst);
        frame.owner.push_back(20 + burst % 8);
      end
      lists[port][number].model_frame = frame;
      return;
    end

    // Four known bursts of profile 0 (preamble 10, delimiter 2)
    if (directed && (port == 0)) begin
      for (int burst = 0; burst < directed_bursts; burst++) begin
        add_entry(port, number, GRANT_DYNAMIC, 10 + burst, 112 + 100 * burst, 20, 0, 1, burst == 1,
                  0);
      end
      if (directed_bursts > 0) begin
        frame.expected = {100, 196, 300, 400};
        frame.owner    = {10, 11, 12, 13};
      end
      lists[port][number].model_frame = frame;
      return;
    end

    cursor = $urandom_range(40);
    bursts = $urandom_range(40);
    if ($urandom_range(9) == 0) bursts = 0;
    for (int burst = 0; burst < bursts; burst++) begin
      int onu;
      int profile;
      int grants;
      bit mgmt;
      bit window;
      int header;
      int bad_grant;
      onu = $urandom_range(ONUS - 1);
      if ($urandom_range(3) == 0) onu = $urandom_range(3);
      profile = $urandom_range(PROFILES - 1);
      mgmt = ($urandom_range(4) == 0);
      window = ($urandom_range(5) == 0);
      header = int'(profiles[port][profile].guard) + overhead_of(port, profile) +
          (mgmt ? int'(port_cfg[port].mgmt_words) : 0);
      cursor += $urandom_range(20) + header;

      // Discovery entry in front of some bursts
      if (frame.serial && ($urandom_range(7) == 0)) begin
        add_entry(port, number, GRANT_SERIAL, 0, frame.serial_start, 10, 0, 1, 0, 0);
      end

      if (window) begin
        bit granted;
        granted = fallback ? ($urandom_range(2) != 0) : ($urandom_range(4) != 0);
        add_entry(port, number, GRANT_WINDOW, onu, cursor, 30, profile, 1, 0, !granted);
        if (granted) begin
          frame.expected.push_back(cursor - overhead_of(port, profile));
          frame.owner.push_back(onu);
        end
        cursor += 30;
      end else begin
        // An entry that the grant output reads as uncorrectable comes as a
        // placeholder. A bad first entry leaves no burst to expect, and the
        // entries after it belong to none.
        grants = $urandom_range(1, 3);
        bad_grant = -1;
        if (!fallback && ($urandom_range(5) == 0)) bad_grant = $urandom_range(grants - 1);
        if (!fallback && (bad_grant != 0)) begin
          frame.expected.push_back(cursor - overhead_of(port, profile
                                   ) - (mgmt ? int'(port_cfg[port].mgmt_words) : 0));
          frame.owner.push_back(onu);
        end
        if (bad_grant >= 0) bad_entries++;
        for (int grant = 0; grant < grants; grant++) begin
          int size;
          size = $urandom_range(4, 40);
          add_entry(port, number, GRANT_DYNAMIC, onu, cursor, size, profile, grant == 0,
                    mgmt && (grant == 0), fallback || (grant == bad_grant));
          cursor += size;
        end
      end

      // Placeholder of a window off its phase
      if ($urandom_range(9) == 0) begin
        add_entry(port, number, GRANT_WINDOW, $urandom_range(ONUS - 1), $urandom_range(2000), 20, 0,
                  1, 0, 1);
      end
      if (frame.ranging && ($urandom_range(9) == 0)) begin
        add_entry(port, number, GRANT_RANGING, 3, frame.ranging_start, 10, 1, 1, 0, 0);
      end
    end
    lists[port][number].serial_offered  = frame.serial;
    lists[port][number].ranging_offered = frame.ranging;
    if (fallback) begin
      frame.serial  = 0;
      frame.ranging = 0;
    end
    lists[port][number].model_frame = frame;
  endfunction

  // ===========================================================================
  // Event generation
  // ===========================================================================

  function automatic burst_event_t make_event(event_kind_e kind, int tag, int onu, int position);
    burst_event_t word;
    word         = '0;
    word.kind    = 4'(kind);
    word.rx_tag  = TAG_W'(tag);
    word.onu     = ONU_W'(onu);
    word.value_a = WORD_W'(position);
    word.alloc   = ALLOC_W'($urandom_range(511));
    word.value_b = 24'($urandom);
    return word;
  endfunction

  function automatic void push_event(int port, burst_event_t word);
    pending[port].push_back(word);
  endfunction

  // Noise that goes to the other units or is malformed
  function automatic void push_noise(int port, int tag);
    int pick;
    burst_event_t word;
    pick = $urandom_range(9);
    if (pick < 4) begin
      word = make_event(EVENT_USAGE, tag, $urandom_range(ONUS - 1), $urandom_range(1, 100));
    end else if (pick < 7) begin
      word = make_event(EVENT_RANGING, tag, $urandom_range(ONUS - 1), 0);
    end else begin
      word = make_event(EVENT_NONE, tag, 0, 0);
      word.kind = ($urandom_range(1) == 0) ? 4'd0 : 4'($urandom_range(15, 7));
    end
    push_event(port, word);
  endfunction

  // Events of part of a frame's bursts, from burst first to burst last
  function automatic void push_frame_events(int port, int number, int first, int last);
    supervisor_model::frame_t frame;
    int tolerance;
    int tag;
    frame     = lists[port][number].model_frame;
    tolerance = frame.tolerance;
    tag       = number & 15;
    for (int burst = first; burst < last && burst < frame.expected.size(); burst++) begin
      int expected;
      int onu;
      int pick;
      expected = frame.expected[burst];
      onu      = frame.owner[burst];
      pick     = $urandom_range(99);
      if (pick < 50) begin
        int offset;
        offset = $urandom_range(2 * tolerance) - tolerance;
        if ($urandom_range(3) == 0) offset = ($urandom_range(1) == 0) ? tolerance : -tolerance;
        push_event(port, make_event(EVENT_START, tag, onu, expected + offset));
        if ($urandom_range(3) != 0)
          push_event(port, make_event(EVENT_END, tag, onu, expected + 50));
      end else if (pick < 60) begin
        push_event(port, make_event(
                   EVENT_START, tag, onu, expected + tolerance + $urandom_range(1, 12)));
      end else if (pick < 68) begin
        push_event(port, make_event(EVENT_LOSS, tag, onu, expected + $urandom_range(2) - 1));
      end else if (pick < 75) begin
        // Early start, then the burst on time
        push_event(port, make_event(
                   EVENT_START, tag, onu, expected - tolerance - $urandom_range(1, 8)));
        push_event(port, make_event(EVENT_START, tag, onu, expected));
      end else if (pick < 80) begin
        push_event(port, make_event(EVENT_START, tag, (onu + 1) % ONUS, expected));
      end else if (pick < 84) begin
        push_event(port, make_event(EVENT_END, tag, $urandom_range(ONUS - 1), expected));
      end else if (pick < 87) begin
        push_event(port, make_event(EVENT_IDLE_ENERGY, tag, 0, expected + 3));
      end else if (pick < 89) begin
        push_event(port, make_event(EVENT_LOSS, tag, onu, expected + 4 * tolerance + 9));
      end else if (pick < 91) begin
        push_event(port, make_event(EVENT_START, tag + 5, onu, expected));
      end else if (pick < 95) begin
        // Another ONU right at the edge of the tolerance, then the burst itself
        push_event(port, make_event(EVENT_START, tag, (onu + 3) % ONUS, expected + tolerance));
        push_event(port, make_event(EVENT_START, tag, onu, expected - tolerance - 1));
        push_event(port, make_event(EVENT_LOSS, tag, onu, expected - tolerance));
      end
      if ($urandom_range(5) == 0) push_noise(port, tag);
      // Window positions are offered even when a fallback closed the windows
      if (lists[port][number].serial_offered && ($urandom_range(9) == 0)) begin
        push_event(port, make_event(
                   EVENT_START,
                   tag,
                   $urandom_range(
                       ONUS - 1
                   ),
                   $urandom_range(
                       frame.serial_start, frame.serial_end - 1)
                   ));
        push_event(port, make_event(
                   EVENT_IDLE_ENERGY,
                   tag,
                   0,
                   ($urandom_range(
                       1) == 0) ? frame.serial_end : frame.serial_start - 1
                   ));
      end
      if (lists[port][number].ranging_offered && ($urandom_range(9) == 0)) begin
        push_event(
            port, make_event(
            EVENT_IDLE_ENERGY, tag, 0, $urandom_range(frame.ranging_start, frame.ranging_end - 1)));
      end
    end
  endfunction

  // ===========================================================================
  // Stream driver and monitors
  // ===========================================================================

  // The model takes every supervisor word when the stream accepts it.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        burst_event_t word;
        word = burst_event_t'(event_data[port]);
        if (!init_done) begin
          check(!event_ready[port], "ready low during the sweep");
        end
        if (event_valid[port] && event_ready[port]) begin
          if ((word.kind >= 4'd1) && (word.kind <= 4'd4)) begin
            model[port].take(int'(word.kind), int'(word.rx_tag), int'(word.onu),
                             int'(word.value_a));
          end else if (word.kind == 4'd5) begin
            usage_sent[port]++;
            check(usage_valid[port] && usage_ready[port] && (routed_event[port] == word), $sformatf(
                  "usage word routed on port %0d", port));
          end else if (word.kind == 4'd6) begin
            ranging_sent[port]++;
            check(ranging_valid[port] && ranging_ready[port] && (routed_event[port] == word),
                  $sformatf("ranging word routed on port %0d", port));
          end else begin
            expected_errors[port]++;
          end
        end
        if (event_valid[port] && init_done) begin
          if (word.kind == 4'd5) begin
            check(event_ready[port] == usage_ready[port], $sformatf(
                  "ready follows the usage FIFO on port %0d", port));
          end else if (word.kind == 4'd6) begin
            check(event_ready[port] == ranging_ready[port], $sformatf(
                  "ready follows the ranging FIFO on port %0d", port));
          end else if ((word.kind == 4'd0) || (word.kind >= 4'd7)) begin
            check(event_ready[port], $sformatf("malformed word taken on port %0d", port));
          end
        end
        if (usage_valid[port] && usage_ready[port]) usage_routed[port]++;
        if (ranging_valid[port] && ranging_ready[port]) ranging_routed[port]++;
        if (usage_error[port]) expected_errors[port]++;
        if (ranging_error[port]) expected_errors[port]++;
        if (lost[port]) seen_lost[port]++;
        if (late[port]) seen_late[port]++;
        if (rogue[port]) seen_rogue[port]++;
        if (event_error[port]) seen_errors[port]++;
      end
    end
  end

  function automatic void drive_stream(int port);
    if (pending[port].size() > 0) begin
      event_valid[port] = 1'b1;
      event_data[port]  = STREAM_W'(pending[port][0]);
    end else begin
      event_valid[port] = 1'b0;
      event_data[port]  = STREAM_W'($urandom);
    end
    usage_ready[port]   = ($urandom_range(3) != 0);
    ranging_ready[port] = ($urandom_range(3) != 0);
    usage_error[port]   = traffic && ($urandom_range(199) == 0);
    ranging_error[port] = traffic && ($urandom_range(199) == 0);
  endfunction

  // ===========================================================================
  // Frame sequencing
  // ===========================================================================

  function automatic void drive_timing(int port);
    frame_status[port]          = '0;
    frame_status[port].in_sync  = in_sync[port];
    frame_status[port].position = WORD_W'(position[port]);
    frame_status[port].count    = SFC_W'(frame_number[port]);
    if (in_sync[port]) begin
      frame_status[port].frame_start = (position[port] == 0) || acquire_start[port];
      frame_status[port].cutoff      = (position[port] == cutoff_at[port]);
      frame_status[port].deadline    = (position[port] == DEADLINE);
    end
  endfunction

  // Work done at the rising edge that takes the strobes driven now
  function automatic void on_strobes(int port);
    if (frame_status[port].deadline) begin
      int number;
      bit published;
      bit fallback;
      number    = frame_number[port] + 1;
      published = directed || ($urandom_range(11) != 0);
      fallback  = !directed && published && ($urandom_range(5) == 0);
      make_list(port, number, published, fallback);
      next_list[port] = number;
    end
    // A bank swap at the frame start changes the settings, which must not
    // reach the lists published before it.
    if (frame_status[port].frame_start && swap_settings && ($urandom_range(1) == 0)) begin
      port_cfg[port].burst_tolerance = 8'($urandom_range(0, 12));
      port_cfg[port].mgmt_words      = 8'($urandom_range(0, 10));
      for (int profile = 0; profile < PROFILES; profile++) begin
        profiles[port][profile].preamble  = 8'($urandom_range(2, 30));
        profiles[port][profile].delimiter = 8'($urandom_range(1, 8));
      end
      settings_swaps++;
    end
    if (frame_status[port].frame_start) begin
      shift_pending[port] = 1;
      if (lists[port].exists(next_list[port])) begin
        model[port].frame_start(frame_number[port], lists[port][next_list[port]].model_frame);
      end else begin
        supervisor_model::frame_t empty;
        empty = blank_frame();
        model[port].frame_start(frame_number[port], empty);
      end
    end
    if (frame_status[port].cutoff) begin
      check(pending[port].size() == 0, $sformatf("events left at the cutoff of port %0d", port));
      model[port].cutoff();
    end
  endfunction

  // Per-frame event plan of a port, keyed on its position
  function automatic void plan_events(int port);
    int number;
    int size;
    if (!traffic || !in_sync[port]) return;
    number = frame_number[port];
    if (position[port] == 50) begin
      // Late events of the previous frame, or events of this one that close it
      if (lists[port].exists(number - 1)) begin
        size = lists[port][number-1].model_frame.expected.size();
        if (!closing_by_tag[port]) push_frame_events(port, number - 1, size / 2, size);
      end
      if (closing_by_tag[port] && lists[port].exists(number)) begin
        push_frame_events(port, number, 0, 2);
      end
      if ($urandom_range(3) == 0) begin
        push_event(port, make_event(EVENT_IDLE_ENERGY, number & 15, 0, $urandom_range(3000)));
      end
    end
    // A loss with events of the frame still queued, and a pulse soon after.
    // A start from another ONU late in the frame skips bursts one by one, so
    // the events behind it wait in the FIFO.
    if ((position[port] == FRAME - 8) && lists[port].exists(
            number
        ) && !force_loss[port] && ($urandom_range(
            9
        ) == 0)) begin
      size = lists[port][number].model_frame.expected.size();
      if (size > 0) begin
        int first;
        first = $urandom_range(size - 1);
        push_event(port, make_event(
                   EVENT_START,
                   number & 15,
                   (lists[port][number].model_frame.owner[first] + 1) % ONUS,
                   lists[port][number].model_frame.expected[first]
                   ));
        push_frame_events(port, number, first, size);
      end
      force_loss[port]    = 1;
      quick_acquire[port] = $urandom_range(1, 12);
    end
    if ((position[port] == CUTOFF + 300) && lists[port].exists(number)) begin
      size = lists[port][number].model_frame.expected.size();
      push_frame_events(port, number, closing_by_tag[port] ? 2 : 0, size / 2);
      closing_by_tag[port] = ($urandom_range(2) == 0);
    end
  endfunction

  task automatic host_read(int port, int onu, bit word, bit immediate = 0);
    int unsigned expected;
    int          wait_cycles;
    if (!immediate) @(negedge clk);
    event_valid = '0;
    usage_error = '0;
    ranging_error = '0;
    host_valid = 1'b1;
    host_port = PORT_W'(port);
    host_onu = ONU_W'(onu);
    host_word = word;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!host_done && (wait_cycles < 1000));
    if (word) begin
      expected = model[port].rogue[onu];
      model[port].rogue[onu] = 0;
    end else begin
      expected = (model[port].late[onu] << 16) | model[port].lost[onu];
      model[port].late[onu] = 0;
      model[port].lost[onu] = 0;
    end
    check(
        host_done && (host_data == expected), $sformatf(
        "counter word %0d of ONU %0d port %0d: %h against %h", word, onu, port, host_data, expected
        ));
    host_reads++;
    @(negedge clk);
    host_valid = 1'b0;
  endtask

  // One injection into the counter RAM of port 0, made in the first slot in
  // which the RAM reads. The write reaches the array two cycles after the
  // slot starts.
  task automatic inject(int word, int first, int second, bit two);
    int unsigned dones_before;
    bit          made;
    @(negedge clk);
    inject_valid    = 1'b1;
    inject_instance = 7'd92;
    inject_word     = 12'(word);
    inject_lane     = 2'd0;
    inject_first    = 7'(first);
    inject_second   = 7'(second);
    inject_two      = two;
    dones_before    = inject_dones;
    made            = 0;
    for (int attempt = 0; (attempt < 8) && !made; attempt++) begin
      slot_requests++;
      run_cycles(8);
      made = (inject_dones == dones_before + 1);
    end
    check(made && (inject_done_cycle == slot_cycle + 2), $sformatf(
          "injection into ONU %0d made two cycles after its slot started", word));
    inject_valid = 1'b0;
    if (two) begin
      model[0].lost[word]  = 0;
      model[0].late[word]  = 0;
      model[0].rogue[word] = 0;
    end
  endtask

  // A command cancelled in the cycle after its slot's read makes no write
  task automatic inject_cancelled(int word);
    int unsigned dones_before;
    @(negedge clk);
    inject_valid    = 1'b1;
    inject_instance = 7'd92;
    inject_word     = 12'(word);
    inject_lane     = 2'd0;
    inject_first    = 7'd1;
    inject_second   = 7'd2;
    inject_two      = 1'b1;
    dones_before    = inject_dones;
    slot_requests++;
    run_cycles(2);
    inject_valid = 1'b0;
    run_cycles(8);
    check(inject_dones == dones_before, "injection cancelled after its read makes no write");
  endtask

  // A host read that checks the error flag and the counted lanes of its read
  task automatic host_read_checked(int onu, bit word, bit bad, bit single);
    int unsigned corrected_before;
    int unsigned uncorrectable_before;
    corrected_before     = total_corrected;
    uncorrectable_before = total_uncorrectable;
    first_seen           = 0;
    host_read(0, onu, word);
    check(host_error_seen == bad, $sformatf(
          "host read of ONU %0d: error flag %0b", onu, host_error_seen));
    check(
        (total_corrected - corrected_before == 32'(single))
            && (total_uncorrectable - uncorrectable_before == 32'(bad)),
        $sformatf(
        "host read of ONU %0d: %0d corrected and %0d uncorrectable lanes counted",
        onu,
        total_corrected - corrected_before,
        total_uncorrectable - uncorrectable_before
        ));
    if (bad) begin
      check(first_seen && (first_instance == 92) && (first_word == onu) && (first_lane == 0),
            $sformatf(
            "first error %0b instance %0d word %0d lane %0d",
            first_seen,
            first_instance,
            first_word,
            first_lane
            ));
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #0;
    rst_n = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      model[port].reset();
      model[port].tolerance = int'(port_cfg[port].burst_tolerance);
      lists[port].delete();
      pending[port].delete();
      next_list[port]       = -1;
      current_list[port]    = -1;
      previous_list[port]   = -1;
      shift_pending[port]   = 0;
      seen_lost[port]       = 0;
      seen_late[port]       = 0;
      seen_rogue[port]      = 0;
      seen_errors[port]     = 0;
      expected_errors[port] = 0;
      usage_sent[port]      = 0;
      usage_routed[port]    = 0;
      ranging_sent[port]    = 0;
      ranging_routed[port]  = 0;
      drive_views(port);
    end
    event_valid = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    host_read(0, 5, 1'b0, 1'b1);
    check(init_done, "host read after reset answered once the sweep ended");
  endtask

  task automatic run_frames(int unsigned frames);
    run_cycles(frames * FRAME);
  endtask

  task automatic run_cycles(int unsigned cycles);
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      for (int port = 0; port < PORTS; port++) begin
        // The grant output moves its views at the frame start edge
        if (shift_pending[port]) begin
          previous_list[port] = current_list[port];
          current_list[port]  = next_list[port];
          next_list[port]     = -1;
          shift_pending[port] = 0;
        end
        position[port] = (position[port] + 1) % FRAME;
        // A pulse soon after the loss, which the timer takes at once. The
        // frame of the acquisition is cut short to keep the phase of the
        // frames and of the host reads, which the supervisor cannot see.
        acquire_start[port] = 0;
        if (acquire_in[port] > 0) begin
          acquire_in[port]--;
          if (acquire_in[port] == 0) begin
            in_sync[port]       = 1;
            acquire_start[port] = 1;
            frame_number[port]++;
          end
        end else if (position[port] == 0) begin
          if (sync_off_frames[port] > 0) begin
            sync_off_frames[port]--;
            if (sync_off_frames[port] == 0) in_sync[port] = 1;
          end else if (force_loss[port]) begin
            in_sync[port] = 0;
            if (quick_acquire[port] > 0) begin
              acquire_in[port] = quick_acquire[port];
            end else begin
              sync_off_frames[port] = 1;
            end
            quick_acquire[port] = 0;
            force_loss[port] = 0;
            model[port].sync_lost();
            next_list[port] = -1;
          end else if (traffic && ($urandom_range(24) == 0)) begin
            in_sync[port] = 0;
            if ($urandom_range(2) == 0) begin
              acquire_in[port] = $urandom_range(1, 40);
            end else begin
              sync_off_frames[port] = $urandom_range(1, 2);
            end
            model[port].sync_lost();
            next_list[port] = -1;
            for (int noise = 0; noise < 4; noise++) push_noise(port, $urandom_range(15));
            push_event(port, make_event(EVENT_START, $urandom_range(15), 1, 100));
          end
          if (in_sync[port]) frame_number[port]++;
        end
        // Out-of-sync ports hold their lists in the grant output
        drive_timing(port);
        plan_events(port);
        on_strobes(port);
        drive_views(port);
        drive_stream(port);
      end
      extra_enable = ($urandom_range(7) == 0);
    end
  endtask

  task automatic run_to_position(int port, int unsigned target);
    do run_cycles(1); while (position[port] != target);
  endtask

  // Port 0 counts against the model and against the expected change since
  // the snapshot
  task automatic check_counts(int lost_before, int rogue_before, int errors_before, int lost_change,
                              int rogue_change, int errors_change, string what);
    check(
        (seen_lost[0] - lost_before == lost_change)
            && (seen_rogue[0] - rogue_before == rogue_change)
            && (seen_errors[0] - errors_before == errors_change),
        $sformatf(
        "%s: lost %0d, rogue %0d, errors %0d, expected %0d, %0d, %0d",
        what,
        seen_lost[0] - lost_before,
        seen_rogue[0] - rogue_before,
        seen_errors[0] - errors_before,
        lost_change,
        rogue_change,
        errors_change
        ));
    check(
        (seen_lost[0] == model[0].port_lost) && (seen_rogue[0] == model[0].port_rogue)
            && (seen_errors[0] == expected_errors[0] + model[0].errors),
        $sformatf(
        "%s: port 0 lost %0d, rogue %0d, errors %0d, model %0d, %0d, %0d",
        what,
        seen_lost[0],
        seen_rogue[0],
        seen_errors[0],
        model[0].port_lost,
        model[0].port_rogue,
        expected_errors[0] + model[0].errors
        ));
  endtask

  // Acquisitions that meet a drain, counted for the summary
  int unsigned drain_acquisitions[PORTS];
  always @(posedge clk) begin
    if (rst_n && frame_status[0].frame_start && (dut.g_port[0].drain_r != '0)) begin
      drain_acquisitions[0]++;
    end
    if (rst_n && frame_status[1].frame_start && (dut.g_port[1].drain_r != '0)) begin
      drain_acquisitions[1]++;
    end
  end

  // Accepted words leave the queue at the edge
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && event_valid[port] && event_ready[port]) void'(pending[port].pop_front());
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    passed              = 0;
    failed              = 0;
    host_reads          = 0;
    traffic             = 0;
    host_valid          = 1'b0;
    host_port           = '0;
    host_onu            = '0;
    host_word           = 1'b0;
    extra_enable        = 1'b0;
    directed            = 0;
    bad_entries         = 0;
    random_slots        = 0;
    slot_requests       = 0;
    slots_granted       = 0;
    inject_dones        = 0;
    cycle_count         = 0;
    total_corrected     = 0;
    total_uncorrectable = 0;
    total_scrub_writes  = 0;
    inject_valid        = 1'b0;
    inject_instance     = '0;
    inject_word         = '0;
    inject_lane         = '0;
    inject_first        = '0;
    inject_second       = '0;
    inject_two          = 1'b0;
    swap_settings       = 0;
    settings_swaps      = 0;
    port_cfg            = '0;
    profiles            = '0;
    list_entry          = '0;
    for (int port = 0; port < PORTS; port++) begin
      model[port]                    = new();
      frame_number[port]             = 0;
      next_list[port]                = -1;
      current_list[port]             = -1;
      previous_list[port]            = -1;
      position[port]                 = FRAME - 1 - 300 * port;
      in_sync[port]                  = 1'b1;
      sync_off_frames[port]          = 0;
      seen_lost[port]                = 0;
      seen_late[port]                = 0;
      seen_rogue[port]               = 0;
      seen_errors[port]              = 0;
      expected_errors[port]          = 0;
      usage_sent[port]               = 0;
      usage_routed[port]             = 0;
      ranging_sent[port]             = 0;
      ranging_routed[port]           = 0;
      closing_by_tag[port]           = 0;
      shift_pending[port]            = 0;
      force_loss[port]               = 0;
      drain_acquisitions[port]       = 0;
      quick_acquire[port]            = 0;
      acquire_in[port]               = 0;
      acquire_start[port]            = 0;
      cutoff_at[port]                = CUTOFF;
      port_cfg[port].burst_tolerance = 8'(2 + 3 * port);
      port_cfg[port].mgmt_words      = 8'(4 + port);
      port_cfg[port].serial_start    = 16'(2600);
      port_cfg[port].serial_size     = 16'(40);
      port_cfg[port].ranging_start   = 16'(2700);
      port_cfg[port].ranging_size    = 16'(30);
      model[port].tolerance          = int'(port_cfg[port].burst_tolerance);
      for (int profile = 0; profile < PROFILES; profile++) begin
        profiles[port][profile].guard     = 8'($urandom_range(1, 6));
        profiles[port][profile].preamble  = 8'($urandom_range(2, 20));
        profiles[port][profile].delimiter = 8'($urandom_range(1, 8));
      end
      serial_open[port]  = 1'b0;
      ranging_open[port] = 1'b0;
      drive_timing(port);
      drive_views(port);
      drive_stream(port);
    end

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Stream offered during the sweep is held off
    for (int port = 0; port < PORTS; port++) begin
      push_event(port, make_event(EVENT_USAGE, 0, 1, 1));
    end
    directed        = 1;
    directed_bursts = 0;
    directed_long   = 0;
    run_frames(1);
    check(init_done, "sweep over within a frame");

    // Directed frame on port 0: on time, late, rogue, loss, early and close
    directed_bursts = 4;
    serial_open = '0;
    ranging_open = '0;
    profiles[0][0].preamble = 8'd10;
    profiles[0][0].delimiter = 8'd2;
    port_cfg[0].mgmt_words = 8'd4;
    port_cfg[0].burst_tolerance = 8'd2;
    model[0].tolerance = 2;
    run_frames(1);
    directed = 0;
    run_cycles(100);
    begin
      int tag;
      int lost_before;
      int late_before;
      int rogue_before;
      tag          = frame_number[0] & 15;
      lost_before  = seen_lost[0];
      late_before  = seen_late[0];
      rogue_before = seen_rogue[0];
      push_event(0, make_event(EVENT_START, tag, 10, 101));
      push_event(0, make_event(EVENT_START, tag, 11, 199));
      push_event(0, make_event(EVENT_START, tag, 99, 250));
      push_event(0, make_event(EVENT_LOSS, tag, 12, 300));
      push_event(0, make_event(EVENT_START, tag, 13, 395));
      push_event(0, make_event(EVENT_END, tag, 13, 420));
      push_event(0, make_event(EVENT_END, tag, 14, 430));
      push_event(0, make_event(EVENT_IDLE_ENERGY, tag, 0, 440));
      run_cycles(FRAME - 100);
      check(
          (seen_lost[0] - lost_before == 1) && (seen_late[0] - late_before == 1)
            && (seen_rogue[0] - rogue_before == 4),
          "directed frame before its close");
      run_frames(1);
      check(seen_lost[0] - lost_before == 2, "directed frame closed with one burst lost");
    end
    begin
      int unsigned expected_lost[4];
      expected_lost = '{0, 0, 1, 1};
      for (int onu = 10; onu < 14; onu++) begin
        int unsigned counted;
        counted = model[0].lost[onu] | (model[0].late[onu] << 16);
        check(counted == (expected_lost[onu-10] | ((onu == 11) ? 32'h1_0000 : 0)), $sformatf(
              "model counters of ONU %0d", onu));
        host_read(0, onu, 1'b0);
      end
      check((model[0].rogue[99] == 1) && (model[0].rogue[13] == 1) && (model[0].rogue[14] == 1),
            "model rogue counters");
      host_read(0, 99, 1'b1);
      host_read(0, 13, 1'b1);
      host_read(0, 14, 1'b1);
    end
    port_cfg[0].burst_tolerance = 8'd2;

    // Events in the last cycles of a frame, taken with the frame that ends.
    // The start at word 1000 skips the four bursts one per cycle, so the
    // events behind it leave the FIFO after the frame start. The tag one
    // ahead is stale when it is taken, although the frame it names has
    // started before it is matched.
    directed                    = 1;
    directed_bursts             = 4;
    run_to_position(0, DEADLINE + 1);
    run_to_position(0, CUTOFF + 300);
    begin
      int tag;
      int lost_before;
      int rogue_before;
      int errors_before;
      tag           = frame_number[0] & 15;
      lost_before   = seen_lost[0];
      rogue_before  = seen_rogue[0];
      errors_before = seen_errors[0];
      run_to_position(0, FRAME - 4);
      push_event(0, make_event(EVENT_START, tag, 99, 1000));
      run_cycles(1);
      push_event(0, make_event(EVENT_IDLE_ENERGY, tag, 0, 1100));
      run_cycles(1);
      push_event(0, make_event(EVENT_IDLE_ENERGY, tag + 1, 0, 1200));
      run_cycles(50);
      check_counts(lost_before, rogue_before, errors_before, 4, 2, 1, "events at a frame start");
      host_read(0, 99, 1'b1);
    end

    // Events in the last cycles before a sync loss are still checked, and
    // the event of the loss cycle is dropped
    run_to_position(0, CUTOFF + 300);
    begin
      int tag;
      int lost_before;
      int rogue_before;
      int errors_before;
      tag           = frame_number[0] & 15;
      lost_before   = seen_lost[0];
      rogue_before  = seen_rogue[0];
      errors_before = seen_errors[0];
      run_to_position(0, FRAME - 3);
      push_event(0, make_event(EVENT_START, tag, 99, 1000));
      run_cycles(1);
      push_event(0, make_event(EVENT_IDLE_ENERGY, tag, 0, 1100));
      run_cycles(1);
      push_event(0, make_event(EVENT_IDLE_ENERGY, tag, 0, 1200));
      force_loss[0] = 1;
      run_cycles(50);
      check(!in_sync[0], "port 0 out of sync after the forced loss");
      check_counts(lost_before, rogue_before, errors_before, 4, 2, 0, "events at a sync loss");
      host_read(0, 99, 1'b1);
    end
    run_frames(3);

    // A full FIFO at a sync loss and a pulse three cycles later. The start
    // at the head skips 30 bursts one by one and 15 idle-energy events wait
    // behind it, so the drain runs into the frame of the acquisition. Every
    // event is still checked, and the bursts behind the cursor are forgotten
    // when the drain ends, not lost at the cutoff of the acquisition frame.
    // A start of the acquisition frame waits behind them and is dropped.
    directed_long = 60;
    run_to_position(0, DEADLINE + 1);
    run_to_position(0, CUTOFF + 300);
    begin
      int tag;
      int lost_before;
      int rogue_before;
      int errors_before;
      tag           = frame_number[0] & 15;
      lost_before   = seen_lost[0];
      rogue_before  = seen_rogue[0];
      errors_before = seen_errors[0];
      run_to_position(0, FRAME - 20);
      push_event(0, make_event(EVENT_START, tag, 99, 1000));
      for (int idle = 0; idle < 15; idle++) begin
        push_event(0, make_event(EVENT_IDLE_ENERGY, tag, 0, 2200 + idle));
      end
      force_loss[0]    = 1;
      quick_acquire[0] = 3;
      run_to_position(0, FRAME - 1);
      check(pending[0].size() == 0, "drain: every event accepted before the loss");
      run_cycles(1);
      check(!in_sync[0], "drain: port 0 out of sync");
      run_cycles(3);
      check(in_sync[0] && frame_status[0].frame_start,
            "drain: port 0 acquired three cycles after the loss");
      push_event(0, make_event(EVENT_START, frame_number[0] & 15, 21, 130));
      run_cycles(200);
      check_counts(lost_before, rogue_before, errors_before, 30, 16, 0,
                   "drain through an acquisition");
      run_to_position(0, CUTOFF + 10);
      check_counts(lost_before, rogue_before, errors_before, 30, 16, 0,
                   "drain through an acquisition, after the next cutoff");
      for (int onu = 20; onu < 28; onu++) host_read(0, onu, 1'b0);
      host_read(0, 99, 1'b1);

      // The burst that the start opened in the drain is forgotten with its
      // frame, so an end of that ONU in the first governed frame is rogue
      run_to_position(0, DEADLINE + 1);
      run_to_position(0, 100);
      lost_before   = seen_lost[0];
      rogue_before  = seen_rogue[0];
      errors_before = seen_errors[0];
      push_event(0, make_event(EVENT_END, frame_number[0] & 15, 99, 2350));
      run_cycles(50);
      check_counts(lost_before, rogue_before, errors_before, 0, 1, 0,
                   "end after a drain through an acquisition");
      host_read(0, 99, 1'b1);
    end

    // The same with a cutoff of the acquisition frame inside the drain. The
    // start at the head skips all 60 bursts, and the cutoff comes before it
    // is done. The close counts the bursts from the cursor on as lost, the
    // start is taken again in the acquisition frame, where its frame is
    // closed, and it and the events behind it are stale.
    run_to_position(0, DEADLINE + 1);
    run_to_position(0, CUTOFF + 300);
    begin
      int tag;
      int lost_before;
      int rogue_before;
      int errors_before;
      tag           = frame_number[0] & 15;
      lost_before   = seen_lost[0];
      rogue_before  = seen_rogue[0];
      errors_before = seen_errors[0];
      run_to_position(0, FRAME - 20);
      push_event(0, make_event(EVENT_START, tag, 99, 2300));
      for (int idle = 0; idle < 15; idle++) begin
        push_event(0, make_event(EVENT_IDLE_ENERGY, tag, 0, 2200 + idle));
      end
      force_loss[0]    = 1;
      quick_acquire[0] = 3;
      cutoff_at[0]     = 5;
      run_to_position(0, FRAME - 1);
      check(pending[0].size() == 0, "drain and cutoff: every event accepted before the loss");
      run_cycles(4);
      check(in_sync[0] && frame_status[0].frame_start, "drain and cutoff: port 0 acquired");
      run_to_position(0, 5);
      check(dut.g_port[0].drain_r != '0, "drain and cutoff: the drain runs at the cutoff");
      run_cycles(200);
      cutoff_at[0] = CUTOFF;

      // The model judged the events when they were accepted
      model[0].port_rogue -= 16;
      model[0].rogue[99]--;
      model[0].errors += 16;
      check_counts(lost_before, rogue_before, errors_before, 60, 0, 16,
                   "drain through an acquisition with its cutoff");
      for (int onu = 20; onu < 28; onu++) host_read(0, onu, 1'b0);
      host_read(0, 99, 1'b1);
    end
    directed_long = 0;
    directed = 0;
    run_frames(3);

    // Counter words with errors. Every counter of port 0 is read to zero
    // first, and four bursts lost in one frame then set ONUs 10 to 13 to one.
    directed        = 1;
    directed_bursts = 0;
    run_frames(2);
    for (int onu = 0; onu < ONUS; onu++) begin
      host_read(0, onu, 1'b0);
      host_read(0, onu, 1'b1);
    end
    directed_bursts = 4;
    run_to_position(0, DEADLINE + 1);
    directed_bursts = 0;
    run_frames(2);
    begin
      int unsigned corrected_before;
      int unsigned uncorrectable_before;
      int unsigned writes_before;
      corrected_before     = total_corrected;
      uncorrectable_before = total_uncorrectable;
      writes_before        = total_scrub_writes;
      for (int onu = 10; onu < 14; onu++) begin
        check(model[0].lost[onu] == 1, $sformatf("ONU %0d has one lost burst", onu));
      end

      // A bad word reads 0 with the error flag and is cleared whole
      inject(10, 3, 50, 1'b1);
      host_read_checked(10, 1'b0, 1'b1, 1'b0);
      host_read_checked(10, 1'b1, 1'b0, 1'b0);
      host_read_checked(10, 1'b0, 1'b0, 1'b0);

      // A bad word restarts its counters at zero on the next update, and a
      // corrected word keeps its count
      inject(11, 0, 47, 1'b1);
      inject(12, 20, 0, 1'b0);
      directed_bursts = 4;
      run_to_position(0, DEADLINE + 1);
      directed_bursts = 0;
      run_frames(2);
      check(total_uncorrectable - uncorrectable_before == 2, "update read of the bad word counted");
      check(total_corrected - corrected_before == 1, "update read of the corrected word counted");
      host_read_checked(11, 1'b0, 1'b0, 1'b0);
      host_read_checked(12, 1'b0, 1'b0, 1'b0);
      check(model[0].lost[11] == 0, "bad counter word restarted at zero");

      // A scrub pass corrects a single flip and writes only that word
      inject(13, 51, 0, 1'b0);
      corrected_before = total_corrected;
      writes_before    = total_scrub_writes;
      for (int slot = 0; slot < ONUS + 8; slot++) begin
        slot_requests++;
        run_cycles(8);
      end
      check(total_scrub_writes - writes_before == 1, $sformatf(
            "scrub pass wrote %0d words", total_scrub_writes - writes_before));
      check(total_corrected - corrected_before == 1, "scrub read of the single flip counted");
      host_read_checked(13, 1'b0, 1'b0, 1'b0);
      host_read_checked(13, 1'b1, 1'b0, 1'b0);
      inject_cancelled(20);
      host_read_checked(20, 1'b0, 1'b0, 1'b0);
    end
    directed = 0;
    run_frames(2);

    // Random frames, with scrub slots that must change nothing
    random_slots = 1;
    begin
      int unsigned corrected_before;
      int unsigned uncorrectable_before;
      int unsigned writes_before;
      corrected_before     = total_corrected;
      uncorrectable_before = total_uncorrectable;
      writes_before        = total_scrub_writes;
      run_frames(1);
      check(
          (total_corrected == corrected_before) && (total_uncorrectable == uncorrectable_before)
            && (total_scrub_writes == writes_before),
          "scrub slots on clean words count nothing");
    end

    // Random frames
    traffic = 1;
    for (int round = 0; round < FRAMES; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        serial_open[port]  = ($urandom_range(2) == 0);
        ranging_open[port] = ($urandom_range(3) == 0);
      end
      run_frames(1);
      for (int read = 0; read < 2; read++) begin
        int port;
        port = $urandom_range(PORTS - 1);
        host_read(port, $urandom_range(3), $urandom_range(1));
      end
    end

    // Reset in traffic, with a host read waiting from the first cycle after it
    run_cycles(1210);
    apply_reset();
    run_cycles(FRAME - 1210);
    swap_settings = 1;
    for (int round = 0; round < FRAMES / 4; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        serial_open[port]  = ($urandom_range(2) == 0);
        ranging_open[port] = ($urandom_range(3) == 0);
      end
      run_frames(1);
    end

    // Drain and compare
    swap_settings = 0;
    check(bad_entries > 50, $sformatf("%0d bursts with an entry read as bad", bad_entries));
    check((total_corrected == 2) && (total_uncorrectable == 2) && (total_scrub_writes == 1),
          $sformatf(
          "errors counted over the test: %0d corrected, %0d uncorrectable, %0d writes",
          total_corrected,
          total_uncorrectable,
          total_scrub_writes
          ));
    check(settings_swaps > 10, "settings swapped while frames were checked");
    traffic = 0;
    run_frames(3);
    for (int port = 0; port < PORTS; port++) begin
      $display(
          "tb_burst_supervisor: port %0d on time %0d, lost %0d, late %0d, rogue %0d, errors %0d, dropped %0d, acquisitions in a drain %0d",
          port, model[port].on_time, model[port].port_lost, model[port].port_late,
          model[port].port_rogue, model[port].errors, model[port].dropped,
          drain_acquisitions[port]);
      check(seen_lost[port] == model[port].port_lost, $sformatf(
            "lost bursts of port %0d: %0d against %0d", port, seen_lost[port], model[port].port_lost
            ));
      check(seen_late[port] == model[port].port_late, $sformatf(
            "late bursts of port %0d: %0d against %0d", port, seen_late[port], model[port].port_late
            ));
      check(seen_rogue[port] == model[port].port_rogue, $sformatf(
            "rogue events of port %0d: %0d against %0d",
            port,
            seen_rogue[port],
            model[port].port_rogue
            ));
      check(seen_errors[port] == expected_errors[port] + model[port].errors, $sformatf(
            "burst-event errors of port %0d: %0d against %0d",
            port,
            seen_errors[port],
            expected_errors[port] + model[port].errors
            ));
      check(usage_routed[port] == usage_sent[port], $sformatf("usage words of port %0d", port));
      check(ranging_routed[port] == ranging_sent[port], $sformatf("ranging words of port %0d", port
            ));
      check(model[port].port_late > 10, $sformatf("late bursts seen on port %0d", port));
      check(model[port].on_time > 100, $sformatf("bursts on time on port %0d", port));
      check(model[port].dropped > 10, $sformatf("dropped events on port %0d", port));
      check(drain_acquisitions[port] > 2, $sformatf("acquisitions in a drain on port %0d", port));
      for (int onu = 0; onu < ONUS; onu++) begin
        host_read(port, onu, 1'b0);
        host_read(port, onu, 1'b1);
      end
    end

    $display("tb_burst_supervisor: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_burst_supervisor: failures");
    $finish;
  end

  initial begin
    #20_000_000;
    $display("tb_burst_supervisor: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_burst_supervisor: watchdog time-out");
  end

endmodule
