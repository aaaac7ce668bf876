// =============================================================================
// tb_grant_output.sv : grant output unit test against a publish model
// =============================================================================

module tb_grant_output;

  import gdb_pkg::*;
  import gdb_placement_pkg::list_view_t;

  localparam int unsigned PORTS = 4;
  localparam int unsigned LIST_ENTRIES = GRANTS_PER_LIST;
  localparam int unsigned ONUS = ONUS_PER_PORT;
  localparam int unsigned COUNT_W = $clog2(LIST_ENTRIES + 1);
  localparam int unsigned FRAME_LENGTH = 1200;
  localparam int unsigned CUTOFF = 200;
  localparam int unsigned DEADLINE = 700;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                      clk;
  logic                                      rst_n;
  logic                                      enable;
  logic                                      list_sleep;
  frame_status_t [  PORTS-1:0]               frame_status;
  port_cfg_t     [  PORTS-1:0]               port_cfg;
  logic                                      solve_start;
  logic          [ PORT_W-1:0]               solve_port;
  logic                                      list_write;
  logic                                      list_write_ready;
  logic          [ PORT_W-1:0]               list_write_port;
  logic          [ENTRY_W-1:0]               list_write_index;
  list_entry_t                               list_write_entry;
  logic                                      list_done;
  logic          [ PORT_W-1:0]               list_done_port;
  logic          [COUNT_W-1:0]               list_done_count;
  logic          [  PORTS-1:0]               abandon;
  logic          [  PORTS-1:0]               fallback_event;
  logic          [  PORTS-1:0]               onu_read;
  logic          [  PORTS-1:0][   ONU_W-1:0] onu_read_index;
  onu_entry_t    [  PORTS-1:0]               onu_entry;
  onu_live_t     [  PORTS-1:0]               onu_live;
  logic          [  PORTS-1:0]               grant_valid;
  logic          [  PORTS-1:0]               grant_ready;
  logic          [  PORTS-1:0][STREAM_W-1:0] grant_data;
  logic          [  PORTS-1:0]               grant_last;
  logic          [  PORTS-1:0]               grant_fallback;
  logic          [  PORTS-1:0]               supervisor_read;
  logic          [  PORTS-1:0]               supervisor_previous;
  logic          [  PORTS-1:0][ ENTRY_W-1:0] supervisor_index;
  list_entry_t   [  PORTS-1:0]               supervisor_entry;
  list_view_t    [  PORTS-1:0]               current_view;
  list_view_t    [  PORTS-1:0]               previous_view;
  logic                                      busy;
  logic          [  PORTS-1:0]               onu_read_bad;
  logic                                      scrub_slot;
  logic                                      scrub_start;
  logic                                      inject_valid;
  logic          [        6:0]               inject_instance;
  logic          [       11:0]               inject_word;
  logic          [        1:0]               inject_lane;
  logic          [        6:0]               inject_first;
  logic          [        6:0]               inject_second;
  logic                                      inject_two;
  logic                                      inject_done;
  logic          [        4:0]               ecc_corrected;
  logic          [        4:0]               ecc_uncorrectable;
  logic                                      ecc_first_valid;
  logic          [        6:0]               ecc_first_instance;
  logic          [       11:0]               ecc_first_word;
  logic          [        1:0]               ecc_first_lane;
  logic          [        4:0]               scrub_writes;

  onu_entry_t                                onu_table           [PORTS][ONUS];
  bit                                        onu_bad_table       [PORTS][ONUS];
  onu_live_t                                 live_table          [PORTS][ONUS];

  int unsigned                               passed;
  int unsigned                               failed;
  int unsigned                               cycle;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  gdb_grant_output #(
      .PORTS       (PORTS),
      .LIST_ENTRIES(LIST_ENTRIES)
  ) u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_enable             (enable),
      .i_list_sleep         (list_sleep),
      .i_frame_status       (frame_status),
      .i_port_cfg           (port_cfg),
      .i_solve_start        (solve_start),
      .i_solve_port         (solve_port),
      .i_list_write         (list_write),
      .o_list_write_ready   (list_write_ready),
      .i_list_write_port    (list_write_port),
      .i_list_write_index   (list_write_index),
      .i_list_write_entry   (list_write_entry),
      .i_list_done          (list_done),
      .i_list_done_port     (list_done_port),
      .i_list_done_count    (list_done_count),
      .o_abandon            (abandon),
      .o_fallback_event     (fallback_event),
      .o_onu_read           (onu_read),
      .o_onu_read_index     (onu_read_index),
      .i_onu_entry          (onu_entry),
      .i_onu_read_bad       (onu_read_bad),
      .i_onu_live           (onu_live),
      .o_grant_valid        (grant_valid),
      .i_grant_ready        (grant_ready),
      .o_grant_data         (grant_data),
      .o_grant_last         (grant_last),
      .o_grant_fallback     (grant_fallback),
      .i_supervisor_read    (supervisor_read),
      .i_supervisor_previous(supervisor_previous),
      .i_supervisor_index   (supervisor_index),
      .o_supervisor_entry   (supervisor_entry),
      .o_current            (current_view),
      .o_previous           (previous_view),
      .o_busy               (busy),
      .i_scrub_slot         (scrub_slot),
      .i_scrub_start        (scrub_start),
      .i_inject_valid       (inject_valid),
      .i_inject_instance    (inject_instance),
      .i_inject_word        (inject_word),
      .i_inject_lane        (inject_lane),
      .i_inject_first       (inject_first),
      .i_inject_second      (inject_second),
      .i_inject_two         (inject_two),
      .o_inject_done        (inject_done),
      .o_ecc_corrected      (ecc_corrected),
      .o_ecc_uncorrectable  (ecc_uncorrectable),
      .o_ecc_first_valid    (ecc_first_valid),
      .o_ecc_first_instance (ecc_first_instance),
      .o_ecc_first_word     (ecc_first_word),
      .o_ecc_first_lane     (ecc_first_lane),
      .o_scrub_writes       (scrub_writes)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Register unit ONU reads, one cycle latency, junk between reads
  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      onu_entry[port] <= onu_read[port] ? onu_table[port][onu_read_index[port]] :
          onu_entry_t'($urandom);
      onu_live[port]  <= onu_read[port] ? live_table[port][onu_read_index[port]] :
          onu_live_t'($urandom);
      onu_read_bad[port] <= onu_read[port] ? onu_bad_table[port][onu_read_index[port]] :
          1'($urandom);
    end
  end

  // ===========================================================================
  // Scrub slots, injection and error report
  // ===========================================================================

  bit          random_slots;
  int unsigned slot_left;
  int unsigned slot_requests;
  int unsigned slots_granted;
  int unsigned slot_cycle;
  int unsigned inject_dones;
  int unsigned inject_done_cycle;
  int unsigned total_corrected;
  int unsigned total_uncorrectable;
  int unsigned total_scrub_writes;
  int unsigned first_words         [$];
  bit          drop_armed;
  bit          drop_next;
  bit          drop_done;
  int          drop_port;

  always @(posedge clk) begin
    if (rst_n) begin
      total_corrected     <= total_corrected + ecc_corrected;
      total_uncorrectable <= total_uncorrectable + ecc_uncorrectable;
      total_scrub_writes  <= total_scrub_writes + scrub_writes;
      if (inject_done) begin
        inject_dones      <= inject_dones + 1;
        inject_done_cycle <= cycle;
      end
      if (ecc_first_valid) begin
        first_words.push_back({ecc_first_instance, ecc_first_lane, ecc_first_word[ENTRY_W-1:0]});
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      slot_left   <= 0;
      scrub_slot  <= 1'b0;
      scrub_start <= 1'b0;
    end else if (slot_left > 0) begin
      slot_left   <= slot_left - 1;
      scrub_slot  <= 1'b1;
      scrub_start <= 1'b0;
    end else if ((slot_requests != slots_granted) || (random_slots && ($urandom_range(
            199, 0
        ) == 0))) begin
      if (slot_requests != slots_granted) slots_granted <= slots_granted + 1;
      slot_left   <= 3;
      scrub_slot  <= 1'b1;
      scrub_start <= 1'b1;
      slot_cycle  <= cycle;
    end else begin
      scrub_slot  <= 1'b0;
      scrub_start <= 1'b0;
    end
  end

  function automatic void expect_true(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // ===========================================================================
  // Frame timers
  // ===========================================================================

  int unsigned position    [PORTS];
  bit          timing_on;
  bit          port_in_sync[PORTS];

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      frame_status[port].frame_start <= 1'b0;
      frame_status[port].cutoff      <= 1'b0;
      frame_status[port].deadline    <= 1'b0;
      if (!rst_n) begin
        frame_status[port].count <= '0;
      end
      if (timing_on && rst_n) begin
        position[port] = (position[port] + 1) % FRAME_LENGTH;
        frame_status[port].position <= WORD_W'(position[port]);
        if (port_in_sync[port]) begin
          if (position[port] == 0) begin
            frame_status[port].frame_start <= 1'b1;
            frame_status[port].count       <= frame_status[port].count + 1'b1;
          end
          frame_status[port].cutoff   <= (position[port] == CUTOFF);
          frame_status[port].deadline <= (position[port] == DEADLINE);
        end
      end
      frame_status[port].in_sync <= port_in_sync[port];
    end
  end

  // ===========================================================================
  // Publish model
  // ===========================================================================

  typedef struct packed {
    grant_t grant;
    logic   last;
    logic   fallback;
  } transfer_t;

  list_entry_t model_buffer       [PORTS] [2] [LIST_ENTRIES];
  bit          model_bad          [PORTS] [2] [LIST_ENTRIES];
  list_entry_t model_flips        [PORTS] [2] [LIST_ENTRIES];
  bit          model_mask         [PORTS] [2] [LIST_ENTRIES];
  bit          good_valid         [PORTS];
  bit          good_buffer        [PORTS];
  int          good_count         [PORTS];
  bit          build_open         [PORTS];
  bit          build_complete     [PORTS];
  bit          build_buffer       [PORTS];
  int          build_count        [PORTS];
  bit          model_in_sync      [PORTS];
  list_view_t  model_next         [PORTS];
  list_view_t  model_current      [PORTS];
  list_view_t  model_previous     [PORTS];
  bit          cutoff_seen        [PORTS];
  transfer_t   expected_streams   [PORTS] [$];
  int          lists_expected     [PORTS];
  int          lists_received     [PORTS];
  bit          expect_abandon     [PORTS];
  bit          expect_fallback    [PORTS];
  int          deadline_cycle     [PORTS];
  int          fallbacks          [PORTS];
  int          goods              [PORTS];
  int          streamed_lists     [PORTS];
  int          fallback_grants    [PORTS];
  int          supervisor_checks;

  int unsigned supervisor_percent;
  bit          supervisor_check   [PORTS];
  list_entry_t supervisor_expected[PORTS];

  function automatic bit stream_settled(int port);
    return (lists_expected[port] == lists_received[port]) && !busy;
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

  function automatic void model_reset();
    for (int port = 0; port < PORTS; port++) begin
      good_valid[port]     = 0;
      good_buffer[port]    = 0;
      good_count[port]     = 0;
      build_open[port]     = 0;
      build_complete[port] = 0;
      build_buffer[port]   = 0;
      build_count[port]    = 0;
      model_in_sync[port]  = 0;
      model_next[port]     = '0;
      model_current[port]  = '0;
      model_previous[port] = '0;
      cutoff_seen[port]    = 0;
      expected_streams[port].delete();
      lists_expected[port] = 0;
      foreach (model_bad[port][buffer]) begin
        foreach (model_bad[port][buffer][index]) begin
          model_bad[port][buffer][index]   = 0;
          model_flips[port][buffer][index] = '0;
        end
      end
      lists_received[port] = 0;
    end
  endfunction

  // The list published at a deadline, as section 11 streams it
  function automatic void publish(int port, int n);
    list_view_t view;
    int         streamed;
    transfer_t  transfers         [$];
    bit         drop;
    bit         previous_streamed;
    view = '0;
    view.bank = n[0];
    if (build_complete[port]) begin
      good_valid[port] = 1;
      good_buffer[port] = build_buffer[port];
      good_count[port] = build_count[port];
      view.valid = 1;
      view.buffer = build_buffer[port];
      view.count = (ENTRY_W + 1)'(build_count[port]);
      // A bad entry is not streamed, nor are the entries after it up to the
      // next readable first entry, and the entry streamed just before it
      // ends its burst.
      drop = 0;
      previous_streamed = 0;
      for (int i = 0; i < build_count[port]; i++) begin
        list_entry_t entry;
        bit          streamed;
        entry = model_buffer[port][build_buffer[port]][i];
        streamed = 0;
        if (model_bad[port][build_buffer[port]][i]) begin
          if (previous_streamed) transfers[transfers.size()-1].grant.last_of_burst = 1'b1;
          drop = 1;
        end else begin
          if (entry.grant.first_of_burst) drop = 0;
          streamed = !entry.placeholder && !drop;
        end
        if (streamed) begin
          transfer_t transfer;
          transfer.grant = entry.grant;
          transfer.last = 0;
          transfer.fallback = entry.grant.fallback;
          transfers.push_back(transfer);
        end
        previous_streamed = streamed;
      end
      goods[port]++;
    end else begin
      fallbacks[port]++;
      if (good_valid[port]) begin
        view.valid = 1;
        view.buffer = good_buffer[port];
        view.count = (ENTRY_W + 1)'(good_count[port]);
        view.fallback = 1;
        for (int i = 0; i < good_count[port]; i++) begin
          list_entry_t entry;
          bit          granted;
          entry = model_buffer[port][good_buffer[port]][i];
          granted = (entry.grant.kind == GRANT_WINDOW) &&
              reserved_in(n, entry.period_log2, entry.phase) &&
              eligible_in(port, entry.grant.onu, n) && (entry.grant.size != 0) &&
              !model_bad[port][good_buffer[port]][i] && !onu_bad_table[port][entry.grant.onu];
          model_mask[port][n[0]][i] = granted;
          if (granted) begin
            transfer_t transfer;
            transfer.grant = entry.grant;
            transfer.grant.start = START_W'(int'(entry.rx_position) + int'(port_cfg[port].eqd_max)
                                            - int'(live_table[port][entry.grant.onu].eqd));
            transfer.grant.frame_tag = TAG_W'(n);
            transfer.grant.fallback = 1'b1;
            transfer.last = 0;
            transfer.fallback = 1;
            transfers.push_back(transfer);
          end
        end
      end
    end
    if (transfers.size() > 0) begin
      transfers[transfers.size()-1].last = 1;
      foreach (transfers[i]) expected_streams[port].push_back(transfers[i]);
      lists_expected[port]++;
    end
    model_next[port] = view;
  endfunction

  function automatic void capture_supervisor(int port);
    list_view_t view;
    supervisor_check[port] = 0;
    view = supervisor_previous[port] ? model_previous[port] : model_current[port];
    if (supervisor_read[port] && view.valid && stream_settled(
            port
        ) && (32'(supervisor_index[port]) < 32'(view.count)) &&
            !(supervisor_previous[port] && cutoff_seen[port])) begin
      supervisor_check[port] = 1;
      supervisor_expected[port] = model_buffer[port][view.buffer][supervisor_index[port]]
          ^ model_flips[port][view.buffer][supervisor_index[port]];
      if (view.fallback) begin
        supervisor_expected[port].grant.fallback = 1'b1;
        supervisor_expected[port].placeholder = !model_mask[port][view.bank][supervisor_index[port]];
      end
      if (model_bad[port][view.buffer][supervisor_index[port]]) begin
        supervisor_expected[port].placeholder = 1'b1;
      end
    end
  endfunction

  // One clock edge of the model, with the inputs the device sees at it
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        bit sync_drop;
        bit done_now;
        bit deadline;
        int n;

        sync_drop = model_in_sync[port] && !frame_status[port].in_sync;
        model_in_sync[port] = frame_status[port].in_sync;
        deadline = frame_status[port].deadline;
        n = int'(frame_status[port].count) + 1;
        done_now = list_done && (list_done_port == PORT_W'(port)) && build_open[port];

        expect_abandon[port]  = (deadline && !(build_complete[port] || done_now))
            || (sync_drop && build_open[port] && !done_now);
        expect_fallback[port] = deadline && !(build_complete[port] || done_now);

        // Outputs seen at this edge come from the state before it
        if ((abandon[port] !== expect_abandon[port])
            || (fallback_event[port] !== expect_fallback[port])) begin
          expect_true(0, $sformatf(
                      "port %0d abandon %b/%b fallback %b/%b",
                      port,
                      abandon[port],
                      expect_abandon[port],
                      fallback_event[port],
                      expect_fallback[port]
                      ));
        end
        if (!same_view(
                current_view[port], model_current[port]
            ) || !same_view(
                previous_view[port], model_previous[port]
            )) begin
          expect_true(0, $sformatf(
                      "port %0d views %p %p, expected %p %p",
                      port,
                      current_view[port],
                      previous_view[port],
                      model_current[port],
                      model_previous[port]
                      ));
        end
        capture_supervisor(port);

        if (list_write && list_write_ready && (list_write_port == PORT_W'(port))
            && build_open[port]) begin
          model_buffer[port][build_buffer[port]][list_write_index] = list_write_entry;
          model_bad[port][build_buffer[port]][list_write_index] = 0;
          model_flips[port][build_buffer[port]][list_write_index] = '0;
        end
        if (done_now) begin
          build_open[port]     = 0;
          build_complete[port] = 1;
          build_count[port]    = int'(list_done_count);
        end
        if (deadline) begin
          publish(port, n);
          deadline_cycle[port] = cycle;
          build_open[port]     = 0;
          build_complete[port] = 0;
        end
        if (sync_drop) begin
          build_open[port]     = 0;
          build_complete[port] = 0;
          model_next[port]     = '0;
        end
        if (solve_start && (solve_port == PORT_W'(port)) && !deadline && !sync_drop
            && frame_status[port].in_sync) begin
          build_open[port]     = 1;
          build_complete[port] = 0;
          build_buffer[port]   = good_valid[port] ? !good_buffer[port] : 1'b0;
        end
        if (frame_status[port].cutoff) cutoff_seen[port] = 1;
        if (frame_status[port].frame_start) begin
          model_previous[port] = model_current[port];
          model_current[port]  = model_next[port];
          model_next[port]     = '0;
          cutoff_seen[port]    = 0;
        end
      end
    end
  end

  function automatic bit same_view(list_view_t got, list_view_t want);
    if (!want.valid) return !got.valid;
    return got == want;
  endfunction

  // ===========================================================================
  // Framer streams
  // ===========================================================================

  int unsigned ready_percent[PORTS];
  bit          capture_mode [PORTS];
  transfer_t   captured     [PORTS] [$];
  bit          ready_hold   [PORTS];
  int          last_transfer[PORTS];

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      grant_ready[port] <= !ready_hold[port] && ($urandom_range(99, 0) < ready_percent[port]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (grant_valid[port] && grant_ready[port]) begin
          transfer_t got;
          got.grant = grant_t'(grant_data[port]);
          got.last = grant_last[port];
          got.fallback = grant_fallback[port];
          if (capture_mode[port]) begin
            captured[port].push_back(got);
          end else if (expected_streams[port].size() == 0) begin
            expect_true(0, $sformatf("port %0d: unexpected grant %p", port, got));
          end else begin
            transfer_t want;
            want = expected_streams[port].pop_front();
            if (got != want) begin
              expect_true(0, $sformatf("port %0d: grant %p, expected %p", port, got, want));
            end else begin
              passed++;
            end
          end
          if (got.last) begin
            lists_received[port]++;
            streamed_lists[port]++;
          end
          if (got.fallback) fallback_grants[port]++;
          last_transfer[port] = cycle;
        end
      end
    end
  end

  // ===========================================================================
  // Burst supervisor reads
  // ===========================================================================

  always @(negedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (supervisor_check[port]) begin
        if (supervisor_entry[port] !== supervisor_expected[port]) begin
          expect_true(0, $sformatf(
                      "port %0d supervisor %p, expected %p",
                      port,
                      supervisor_entry[port],
                      supervisor_expected[port]
                      ));
        end else begin
          passed++;
          supervisor_checks++;
        end
      end
      supervisor_read[port]     <= 1'b0;
      supervisor_previous[port] <= 1'($urandom_range(1, 0));
      supervisor_index[port]    <= ENTRY_W'($urandom);
      if (rst_n && ($urandom_range(99, 0) < supervisor_percent)) begin
        supervisor_read[port] <= 1'b1;
      end
    end

    // A read of entry 3 in the cycle after the first corrected lane, which
    // is the cycle of that scrub read's write-back
    if (drop_armed && drop_next) begin
      supervisor_read[drop_port]     <= 1'b1;
      supervisor_previous[drop_port] <= 1'b0;
      supervisor_index[drop_port]    <= ENTRY_W'(3);
      drop_next                      <= 1'b0;
      drop_armed                     <= 1'b0;
      drop_done                      <= 1'b1;
    end else if (drop_armed && (ecc_corrected != 0)) begin
      drop_next <= 1'b1;
    end
  end

  // ===========================================================================
  // Solver and placer stand-in
  // ===========================================================================

  int          jobs              [    $];
  bit          solving_on;
  bit          worker_busy;
  int unsigned miss_percent;
  int unsigned long_list_percent;
  bit          abandon_seen      [PORTS];

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && frame_status[port].cutoff && solving_on) jobs.push_back(port);
      if (abandon[port]) abandon_seen[port] = 1;
    end
    if (!rst_n) jobs.delete();
  end

  function automatic list_entry_t random_entry();
    list_entry_t entry;
    entry = list_entry_t'({$urandom, $urandom, $urandom, $urandom});
    entry.grant.reserved = 1'b0;
    entry.grant.fallback = 1'b0;
    entry.placeholder = ($urandom_range(4, 0) == 0);
    entry.period_log2 = PERIOD_W'($urandom_range(2, 0));
    entry.phase = PHASE_W'($urandom_range((1 << entry.period_log2) - 1, 0));
    entry.grant.onu = ONU_W'($urandom_range(15, 0));
    entry.rx_position = WORD_W'($urandom_range(38000, 0));
    if ($urandom_range(9, 0) == 0) entry.grant.size = '0;
    case ($urandom_range(
        9, 0
    ))
      0: entry.grant.kind = GRANT_SERIAL;
      1: entry.grant.kind = GRANT_RANGING;
      2, 3, 4, 5: entry.grant.kind = GRANT_WINDOW;
      default: entry.grant.kind = GRANT_DYNAMIC;
    endcase
    return entry;
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // Builds one list, or misses its deadline
  task automatic build_list(int port);
    int entries;
    int mode;
    abandon_seen[port] = 0;
    mode = $urandom_range(99, 0);
    entries = ($urandom_range(99, 0) < long_list_percent) ? $urandom_range(LIST_ENTRIES, 150) :
        $urandom_range(40, 0);
    if (mode < miss_percent / 2) return;
    step($urandom_range(20, 0));
    if (abandon_seen[port]) return;
    solve_start = 1'b1;
    solve_port  = PORT_W'(port);
    step();
    solve_start = 1'b0;
    for (int index = 0; index < entries; index++) begin
      while ($urandom_range(3, 0) == 0) step();
      if (abandon_seen[port]) return;
      list_write       = 1'b1;
      list_write_port  = PORT_W'(port);
      list_write_index = ENTRY_W'(index);
      list_write_entry = random_entry();
      do @(posedge clk); while (!list_write_ready);
      step();
      list_write = 1'b0;
      if (abandon_seen[port]) return;
    end
    if (mode < miss_percent) begin
      while (!abandon_seen[port]) step();
      return;
    end
    list_done       = 1'b1;
    list_done_port  = PORT_W'(port);
    list_done_count = COUNT_W'(entries);
    step();
    list_done = 1'b0;
  endtask

  initial begin
    forever begin
      step();
      while ((jobs.size() > 0) && rst_n) begin
        int port;
        worker_busy = 1;
        port = jobs.pop_front();
        build_list(port);
        worker_busy = 0;
      end
    end
  end

  // ===========================================================================
  // Unit enable as the power coordinator drives it
  // ===========================================================================

  bit enable_follows;

  always @(posedge clk) begin
    logic any_deadline;
    any_deadline = 1'b0;
    for (int port = 0; port < PORTS; port++) any_deadline |= frame_status[port].deadline;
    enable <= !enable_follows || any_deadline || busy;
  end

  // ===========================================================================
  // ONU state changes, only while no stream is in flight
  // ===========================================================================

  function automatic void random_onus(int port);
    for (int onu = 0; onu < ONUS; onu++) begin
      onu_table[port][onu] = onu_entry_t'($urandom);
      onu_table[port][onu].enable = ($urandom_range(5, 0) != 0);
      onu_table[port][onu].wake_log2 = 4'($urandom_range(2, 0));
      onu_table[port][onu].wake_phase = 8'($urandom_range(3, 0));
      live_table[port][onu] = onu_live_t'($urandom);
      live_table[port][onu].ranged = ($urandom_range(5, 0) != 0);
      live_table[port][onu].eqd = EQD_W'($urandom_range(int'(port_cfg[port].eqd_max), 0));
    end
  endfunction

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (rst_n && frame_status[port].cutoff && stream_settled(
              port
          ) && ($urandom_range(
              2, 0
          ) == 0)) begin
        random_onus(port);
      end
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  task automatic wait_frames(int frames);
    step(frames * FRAME_LENGTH);
  endtask

  task automatic start_timing();
    for (int port = 0; port < PORTS; port++) begin
      position[port] = $urandom_range(FRAME_LENGTH - 1, 0);
      port_in_sync[port] = 1;
    end
    timing_on = 1;
  endtask

  // Ready held high: the last entry is offered within e + 8 cycles.
  task automatic latency_case();
    int port;
    int previous_goods;
    port = 0;
    miss_percent = 0;
    long_list_percent = 100;
    supervisor_percent = 0;
    ready_percent[port] = 100;
    wait_frames(3);
    previous_goods = goods[port];
    while (goods[port] == previous_goods) step();
    step(LIST_ENTRIES + 20);
    expect_true(last_transfer[port] - deadline_cycle[port] <= good_count[port] + 8, $sformatf(
                "stream of %0d entries ended %0d cycles after the deadline",
                good_count[port],
                last_transfer[port] - deadline_cycle[port]
                ));
  endtask

  // A framer that stalls past the next deadline gets both lists in order.
  task automatic late_case();
    int port;
    port = 1;
    miss_percent = 0;
    long_list_percent = 0;
    ready_percent[port] = 100;
    while (!frame_status[port].deadline) step();
    ready_hold[port] = 1;
    step(FRAME_LENGTH + 100);
    expect_true(lists_expected[port] >= lists_received[port] + 1, "lists wait for the framer");
    ready_hold[port] = 0;
    step(2 * LIST_ENTRIES);
    expect_true(lists_expected[port] == lists_received[port], "late lists delivered in order");
  endtask

  // Builds one list of dynamic entries by hand, from the next cutoff
  task automatic build_by_hand(int port, int entries, bit complete);
    while (!frame_status[port].cutoff) step();
    step(2);
    solve_start = 1'b1;
    solve_port  = PORT_W'(port);
    step();
    solve_start = 1'b0;
    for (int index = 0; index < entries; index++) begin
      list_entry_t entry;
      entry             = random_entry();
      entry.grant.kind  = GRANT_DYNAMIC;
      entry.placeholder = 1'b0;
      list_write        = 1'b1;
      list_write_port   = PORT_W'(port);
      list_write_index  = ENTRY_W'(index);
      list_write_entry  = entry;
      do @(posedge clk); while (!list_write_ready);
      step();
      list_write = 1'b0;
    end
    if (complete) begin
      list_done       = 1'b1;
      list_done_port  = PORT_W'(port);
      list_done_count = COUNT_W'(entries);
      step();
      list_done = 1'b0;
    end
  endtask

  // A build that opens on the buffer still being streamed stops that stream
  // after at most eight fetched entries, and the list behind it follows whole.
  task automatic stop_case();
    int        port;
    transfer_t first_list [$];
    transfer_t second_list[$];
    int        delivered;
    bit        ok;
    port = 0;
    solving_on = 0;
    while (worker_busy || (jobs.size() > 0)) step();
    supervisor_percent  = 0;
    ready_percent[port] = 100;
    while (busy) step();

    build_by_hand(port, 100, 1);
    ready_hold[port] = 1;
    while (!frame_status[port].deadline) step();
    step(2);
    first_list = expected_streams[port];
    build_by_hand(port, 50, 1);
    while (!frame_status[port].deadline) step();
    step(2);
    for (int i = first_list.size(); i < expected_streams[port].size(); i++) begin
      second_list.push_back(expected_streams[port][i]);
    end
    capture_mode[port] = 1;
    build_by_hand(port, 0, 0);
    ready_hold[port] = 0;
    step(400);

    delivered = captured[port].size() - second_list.size();
    $display("stop case: %0d of %0d entries delivered, then %0d", delivered, first_list.size(),
             captured[port].size() - delivered);
    ok = (delivered >= 0) && (delivered <= 8);
    for (int i = 0; ok && (i < delivered); i++) begin
      ok = (captured[port][i] == first_list[i]) && !captured[port][i].last;
    end
    for (int i = 0; ok && (i < second_list.size()); i++) begin
      ok = (captured[port][delivered+i] == second_list[i]);
    end
    expect_true(ok && (first_list.size() == 100) && (second_list.size() == 50), $sformatf(
                "stopped stream gave %0d entries, then the next list", delivered));
    capture_mode[port] = 0;
    captured[port].delete();
    expected_streams[port].delete();
    lists_received[port] = lists_expected[port];
    supervisor_percent = 30;
    solving_on = 1;
  endtask

  // Offers one entry write whatever the state of the port's build
  task automatic stray_write(int port, int index);
    list_entry_t entry;
    entry             = random_entry();
    entry.grant.kind  = GRANT_DYNAMIC;
    entry.placeholder = 1'b0;
    list_write        = 1'b1;
    list_write_port   = PORT_W'(port);
    list_write_index  = ENTRY_W'(index);
    list_write_entry  = entry;
    do @(posedge clk); while (!list_write_ready);
    step();
    list_write = 1'b0;
  endtask

  // Entry writes are ignored while the build is closed, so neither a write
  // after the completion nor one after the deadline reaches the list that
  // the deadline publishes.
  task automatic closed_write_case();
    int port;
    int lists_before;
    port = 1;
    solving_on = 0;
    while (worker_busy || (jobs.size() > 0)) step();
    supervisor_percent  = 0;
    ready_percent[port] = 100;
    while (busy) step();

    build_by_hand(port, 40, 1);
    stray_write(port, 3);
    lists_before = lists_expected[port];
    while (!frame_status[port].deadline) step();
    step();
    stray_write(port, 39);
    step(LIST_ENTRIES + 20);
    expect_true((lists_expected[port] == lists_before + 1)
                && (lists_received[port] == lists_expected[port]),
                "list published and streamed after closed writes");

    supervisor_percent = 30;
    solving_on = 1;
  endtask

  // A live-state write that lands while a fallback streams switches the
  // entries of its ONU from the old to the new value once, in index order.
  // Entries streamed up to the cycle of the write keep the old value, and at
  // most eight entries streamed after it do, since no more are evaluated
  // ahead of the stream. With hold_ready the framer takes nothing until after
  // the write.
  task automatic live_write_case(int port, bit hold_ready);
    localparam int unsigned ENTRIES = 60;
    localparam int unsigned ONU = 5;
    int unsigned rx_position     [ENTRIES];
    int unsigned old_eqd;
    int unsigned new_eqd;
    int unsigned streamed_before;
    int unsigned old_count;
    bit          switched;
    bit          ok;

    solving_on = 0;
    while (worker_busy || (jobs.size() > 0)) step();
    supervisor_percent  = 0;
    ready_percent[port] = 100;
    while (busy || !stream_settled(port)) step();
    if (port_cfg[port].eqd_max < 2) port_cfg[port].eqd_max = EQD_W'(1000);
    old_eqd = 0;
    new_eqd = int'(port_cfg[port].eqd_max);

    // Good list of window entries of one ONU
    while (!frame_status[port].cutoff) step();
    step(2);
    solve_start = 1'b1;
    solve_port  = PORT_W'(port);
    step();
    solve_start = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      list_entry_t entry;
      entry              = random_entry();
      entry.grant.kind   = GRANT_WINDOW;
      entry.grant.onu    = ONU_W'(ONU);
      entry.grant.size   = WORD_W'($urandom_range(500, 1));
      entry.placeholder  = 1'b0;
      entry.period_log2  = '0;
      entry.phase        = '0;
      rx_position[index] = int'(entry.rx_position);
      list_write         = 1'b1;
      list_write_port    = PORT_W'(port);
      list_write_index   = ENTRY_W'(index);
      list_write_entry   = entry;
      do @(posedge clk); while (!list_write_ready);
      step();
      list_write = 1'b0;
    end
    list_done       = 1'b1;
    list_done_port  = PORT_W'(port);
    list_done_count = COUNT_W'(ENTRIES);
    step();
    list_done = 1'b0;

    // Missed deadline in the next frame, with the ONU eligible
    build_by_hand(port, 0, 0);
    while (!stream_settled(port)) step();
    onu_table[port][ONU].enable  = 1'b1;
    live_table[port][ONU].ranged = 1'b1;
    live_table[port][ONU].power  = POWER_ACTIVE;
    live_table[port][ONU].eqd    = EQD_W'(old_eqd);
    capture_mode[port]           = 1;
    ready_hold[port]             = hold_ready;
    ready_percent[port]          = 50;
    while (!frame_status[port].deadline) step();
    if (hold_ready) begin
      step(40);
    end else begin
      while (captured[port].size() < 12) step();
    end

    // The write lands in this cycle, and the read at its end sees it
    live_table[port][ONU].eqd = EQD_W'(new_eqd);
    step();
    streamed_before  = captured[port].size();
    ready_hold[port] = 0;
    while (captured[port].size() < ENTRIES) step();
    step(20);

    ok        = (captured[port].size() == ENTRIES);
    switched  = 0;
    old_count = 0;
    for (int index = 0; ok && (index < ENTRIES); index++) begin
      int unsigned start;
      start = int'(captured[port][index].grant.start);
      if (!switched && (start == int'(START_W'(rx_position[index] + int'(port_cfg[port].eqd_max)
                                                 - old_eqd)))) begin
        old_count++;
      end else if (start == int'(START_W'(rx_position[index] + int'(port_cfg[port].eqd_max)
                                          - new_eqd))) begin
        switched = 1;
      end else begin
        ok = 0;
      end
    end
    $display("live write case: %0d entries streamed before the write, %0d with the old value",
             streamed_before, old_count);
    expect_true(ok && (old_count >= streamed_before) && (old_count <= streamed_before + 8),
                $sformatf(
                "live write during a fallback: %0d before, %0d old, consistent %0b",
                streamed_before,
                old_count,
                ok
                ));

    capture_mode[port] = 0;
    captured[port].delete();
    expected_streams[port].delete();
    lists_received[port] = lists_expected[port];
    ready_percent[port]  = 70;
    supervisor_percent   = 30;
    solving_on           = 1;
  endtask

  // One injection into a list buffer, made in the first slot in which the
  // buffer reads. The write reaches the array two cycles after the slot
  // starts. A data bit of an uncorrectable lane reads as stored.
  task automatic inject(int port, int buffer, int index, int lane, int first, int second, bit two);
    int unsigned dones_before;
    bit          made;
    inject_valid    = 1'b1;
    inject_instance = 7'(84 + 2 * port + buffer);
    inject_word     = 12'(index);
    inject_lane     = 2'(lane);
    inject_first    = 7'(first);
    inject_second   = 7'(second);
    inject_two      = two;
    dones_before    = inject_dones;
    made            = 0;
    for (int attempt = 0; (attempt < 8) && !made; attempt++) begin
      slot_requests++;
      step(8);
      made = (inject_dones == dones_before + 1);
    end
    expect_true(made && (inject_done_cycle == slot_cycle + 2), $sformatf(
                "injection into entry %0d made two cycles after its slot started", index));
    inject_valid = 1'b0;
    if (two) begin
      model_bad[port][buffer][index] = 1;
      if (first < 49 - lane) model_flips[port][buffer][index][49*lane+first] ^= 1'b1;
      if (second < 49 - lane) model_flips[port][buffer][index][49*lane+second] ^= 1'b1;
    end
  endtask

  // A good list with bad first, middle and last entries of bursts, two bad
  // entries in a row, a bad window and a corrected entry, then a fallback
  // from it and two scrub passes over the buffers.
  task automatic ecc_case(int port);
    localparam int ENTRIES = 19;
    // kind (0 dynamic, 1 window), first, last, bad lane (-1 clean, 2 single)
    int kind[ENTRIES] = '{0, 0, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 1, 0, 0, 1, 0};
    bit first[ENTRIES] = '{1, 0, 0, 1, 0, 0, 0, 1, 1, 0, 1, 0, 0, 0, 1, 1, 0, 1, 1};
    bit last[ENTRIES] = '{0, 0, 1, 0, 0, 0, 1, 1, 0, 1, 0, 0, 0, 1, 1, 0, 1, 1, 1};
    int fault[ENTRIES] = '{0, -1, -1, -1, -1, 1, -1, 0, 2, -1, -1, 1, 0, -1, -1, -1, 1, -1, 0};
    int buffer;
    int corrected_before;
    int uncorrectable_before;
    int writes_before;
    int bad_count;
    transfer_t expected_list[$];
    transfer_t want;
    bit ok;
    int streamed_index[8] = '{3, 4, 8, 9, 10, 14, 15, 17};

    solving_on   = 0;
    random_slots = 0;
    while (worker_busy || (jobs.size() > 0)) step();
    supervisor_percent  = 0;
    ready_percent[port] = 100;
    while (busy || !stream_settled(port)) step();
    step(20);
    expect_true((total_corrected == 0) && (total_uncorrectable == 0) && (total_scrub_writes == 0),
                $sformatf(
                "random slots on clean buffers: %0d, %0d, %0d counted",
                total_corrected,
                total_uncorrectable,
                total_scrub_writes
                ));

    // Build by hand, then flip bits before the deadline
    while (!frame_status[port].cutoff) step();
    step(2);
    buffer = good_valid[port] ? !good_buffer[port] : 0;
    solve_start = 1'b1;
    solve_port = PORT_W'(port);
    step();
    solve_start = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      list_entry_t entry;
      entry                      = random_entry();
      entry.grant.kind           = (kind[index] == 1) ? GRANT_WINDOW : GRANT_DYNAMIC;
      entry.grant.first_of_burst = first[index];
      entry.grant.last_of_burst  = last[index];
      entry.grant.onu            = ONU_W'((index == 17) ? 9 : 8);
      entry.grant.size           = WORD_W'($urandom_range(500, 1));
      entry.placeholder          = 1'b0;
      entry.period_log2          = '0;
      entry.phase                = '0;
      list_write                 = 1'b1;
      list_write_port            = PORT_W'(port);
      list_write_index           = ENTRY_W'(index);
      list_write_entry           = entry;
      do @(posedge clk); while (!list_write_ready);
      step();
      list_write = 1'b0;
    end
    list_done       = 1'b1;
    list_done_port  = PORT_W'(port);
    list_done_count = COUNT_W'(ENTRIES);
    step();
    list_done = 1'b0;
    bad_count = 0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (fault[index] == 2) begin
        inject(port, buffer, index, 1, 10, 0, 1'b0);
      end else if (fault[index] >= 0) begin
        inject(port, buffer, index, fault[index], 2, 50, 1'b1);
        bad_count++;
      end
    end
    expect_true(build_complete[port] && (build_buffer[port] == buffer),
                "injections made before the deadline");

    // The good list as the stream must give it
    corrected_before     = total_corrected;
    uncorrectable_before = total_uncorrectable;
    first_words          = {};
    while (!frame_status[port].deadline) step();
    step();
    expected_list = expected_streams[port];
    while (!stream_settled(port)) step();
    step(10);
    ok = (expected_list.size() == 8);
    for (int i = 0; ok && (i < 8); i++) begin
      int index;
      index = streamed_index[i];
      want = expected_list[i];
      ok = (want.grant.alloc == model_buffer[port][buffer][index].grant.alloc)
          && (want.grant.last_of_burst == ((index == 4) || (index == 9) || (index == 10)
                                           || (index == 14) || (index == 15) || (index == 17)))
          && (want.last == (index == 17));
    end
    expect_true(ok, "model list is the prefixes of the placed bursts");
    expect_true(
        (total_uncorrectable - uncorrectable_before == bad_count)
                && (total_corrected - corrected_before == 1),
        $sformatf(
        "stream counted %0d uncorrectable and %0d corrected lanes",
        total_uncorrectable - uncorrectable_before,
        total_corrected - corrected_before
        ));
    ok = (first_words.size() == bad_count);
    foreach (first_words[i]) begin
      int unsigned word;
      word = first_words[i];
      ok &= ((word >> (ENTRY_W + 2)) == 84 + 2 * port + buffer)
          && (fault[word[ENTRY_W-1:0]] == int'(word[ENTRY_W+:2]));
    end
    expect_true(ok, "first error instance, word and lane of every bad read");

    // Supervisor reads of the governed list, with bad entries as placeholders
    while (!frame_status[port].frame_start) step();
    step(2);
    supervisor_percent = 100;
    step(300);
    supervisor_percent = 0;

    // Missed deadline: the fallback skips the bad window and the window of
    // the ONU whose fallback entry is bad
    build_by_hand(port, 0, 0);
    while (!stream_settled(port)) step();
    onu_table[port][8].enable  = 1'b1;
    onu_table[port][9].enable  = 1'b1;
    live_table[port][8].ranged = 1'b1;
    live_table[port][9].ranged = 1'b1;
    live_table[port][8].power  = POWER_ACTIVE;
    live_table[port][9].power  = POWER_ACTIVE;
    onu_bad_table[port][9]     = 1;
    while (!frame_status[port].deadline) step();
    step();
    expect_true(
        (expected_streams[port].size() == 1)
                && (expected_streams[port][0].grant.alloc
                    == model_buffer[port][buffer][14].grant.alloc),
        $sformatf(
        "fallback of %0d entries from the list with bad entries", expected_streams[port].size()));
    while (!stream_settled(port)) step();
    while (!frame_status[port].frame_start) step();
    step(2);
    supervisor_percent = 100;
    step(300);
    supervisor_percent = 0;
    onu_bad_table[port][9] = 0;

    // Every port out of sync, so nothing else reads. The scrub write of the
    // corrected entry is dropped when a supervisor read of the buffer falls
    // in its cycle, two cycles after the slot starts.
    for (int other = 0; other < PORTS; other++) port_in_sync[other] = 0;
    step(20);
    while (busy) step();
    writes_before = total_scrub_writes;
    drop_port     = port;
    drop_done     = 0;
    drop_armed    = 1;
    for (int slot = 0; (slot < LIST_ENTRIES) && !drop_done; slot++) begin
      slot_requests++;
      step(6);
    end
    step(6);
    expect_true(drop_done && (total_scrub_writes == writes_before),
                "scrub write dropped by a supervisor read in its cycle");
    drop_armed = 0;

    // Two passes: the first rewrites the corrected entry only, the second
    // writes nothing
    for (int pass = 0; pass < 2; pass++) begin
      step(20);
      while (busy) step();
      corrected_before     = total_corrected;
      uncorrectable_before = total_uncorrectable;
      writes_before        = total_scrub_writes;
      for (int slot = 0; slot < LIST_ENTRIES; slot++) begin
        slot_requests++;
        step(6);
      end
      step(10);
      expect_true(
          (total_corrected - corrected_before == ((pass == 0) ? 1 : 0))
                  && (total_uncorrectable - uncorrectable_before == bad_count)
                  && (total_scrub_writes - writes_before == ((pass == 0) ? 1 : 0)),
          $sformatf(
          "scrub pass %0d: %0d corrected, %0d uncorrectable, %0d writes",
          pass,
          total_corrected - corrected_before,
          total_uncorrectable - uncorrectable_before,
          total_scrub_writes - writes_before
          ));
    end
    for (int other = 0; other < PORTS; other++) begin
      port_in_sync[other] = 1;
    end
    wait_frames(2);

    ready_percent[port] = 70;
    supervisor_percent  = 30;
    solving_on          = 1;
    random_slots        = 1;
  endtask

  // Sync loss with a build open abandons it, and the port publishes nothing
  // until a new frame governs.
  task automatic sync_case();
    int port;
    int lists_before;
    port = 2;
    miss_percent = 0;
    while (!(solve_start && (solve_port == PORT_W'(port)))) step();
    step(2);
    port_in_sync[port] = 0;
    step(2 * FRAME_LENGTH);
    expect_true(!current_view[port].valid || (lists_expected[port] == lists_received[port]),
                "nothing published out of sync");
    lists_before = lists_expected[port];
    port_in_sync[port] = 1;
    position[port] = FRAME_LENGTH - 1;
    wait_frames(3);
    expect_true(lists_expected[port] > lists_before, "lists resume after sync");
  endtask

  task automatic reset_case();
    wait_frames(1);
    step($urandom_range(FRAME_LENGTH, 0));
    solving_on = 0;
    while (worker_busy || (jobs.size() > 0)) step();
    rst_n = 1'b0;
    step(3);
    expect_true((grant_valid == '0) && !busy, "reset empties the streams");
    rst_n = 1'b1;
    solve_start = 1'b1;
    solve_port = PORT_W'(3);
    step();
    solve_start = 1'b0;
    expect_true((current_view[0].valid == 1'b0) && (grant_valid == '0), "no list after reset");
    solving_on = 1;
    wait_frames(4);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    supervisor_checks = 0;
    rst_n = 1'b0;
    list_sleep = 1'b0;
    scrub_slot = 1'b0;
    scrub_start = 1'b0;
    inject_valid = 1'b0;
    inject_instance = '0;
    inject_word = '0;
    inject_lane = '0;
    inject_first = '0;
    inject_second = '0;
    inject_two = 1'b0;
    random_slots = 1;
    slot_requests = 0;
    slots_granted = 0;
    inject_dones = 0;
    total_corrected = 0;
    total_uncorrectable = 0;
    total_scrub_writes = 0;
    timing_on = 0;
    solving_on = 1;
    worker_busy = 0;
    enable_follows = 0;
    solve_start = 1'b0;
    solve_port = '0;
    list_write = 1'b0;
    list_write_port = '0;
    list_write_index = '0;
    list_write_entry = '0;
    list_done = 1'b0;
    list_done_port = '0;
    list_done_count = '0;
    miss_percent = 20;
    long_list_percent = 10;
    supervisor_percent = 30;
    frame_status = '0;
    for (int port = 0; port < PORTS; port++) begin
      port_cfg[port] = '0;
      port_cfg[port].eqd_max = EQD_W'($urandom_range(3000, 0));
      random_onus(port);
      ready_percent[port] = 70;
      ready_hold[port] = 0;
      capture_mode[port] = 0;
      position[port] = 0;
      port_in_sync[port] = 0;
      fallbacks[port] = 0;
      goods[port] = 0;
      streamed_lists[port] = 0;
      fallback_grants[port] = 0;
      abandon_seen[port] = 0;
    end
    model_reset();

    step(3);
    rst_n = 1'b1;
    step(2);
    start_timing();

    wait_frames(40);
    enable_follows = 1;
    wait_frames(40);
    latency_case();
    miss_percent = 20;
    long_list_percent = 10;
    supervisor_percent = 30;
    late_case();
    sync_case();
    stop_case();
    closed_write_case();
    live_write_case(3, 1);
    live_write_case(3, 0);
    ecc_case(2);
    miss_percent = 30;
    for (int port = 0; port < PORTS; port++) ready_percent[port] = 40;
    wait_frames(30);
    reset_case();
    solving_on = 0;
    wait_frames(2);
    timing_on = 0;
    for (int wait_cycles = 0; (wait_cycles < 4000) && busy; wait_cycles++) step();
    step(4);

    for (int port = 0; port < PORTS; port++) begin
      expect_true(expected_streams[port].size() == 0, $sformatf(
                  "port %0d: %0d grants never streamed", port, expected_streams[port].size()));
      $display("port %0d: %0d good lists, %0d fallbacks, %0d lists streamed, %0d fallback grants",
               port, goods[port], fallbacks[port], streamed_lists[port], fallback_grants[port]);
      expect_true((goods[port] > 20) && (fallbacks[port] > 5) && (fallback_grants[port] > 20),
                  "port saw good lists, misses and fallback grants");
    end

    $display("supervisor reads checked: %0d", supervisor_checks);
    expect_true(supervisor_checks > 1000, "supervisor reads checked");
    $display("tb_grant_output: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_grant_output: failures");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("tb_grant_output: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_grant_output: watchdog time-out");
  end

endmodule
