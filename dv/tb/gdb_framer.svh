// =============================================================================
// gdb_framer.svh : framer model of one port
// =============================================================================

class gdb_framer;

  int unsigned port;
  virtual gdb_port_if bus;
  virtual gdb_sys_if sys;
  gdb_onu_population population;

  // Frame sync
  int unsigned frame_words = FRAME_WORDS;
  longint phase;  // tick of the first frame start
  bit sync_on = 1;
  longint frame_start_tick;  // latest frame start driven
  longint frames_started;
  int unsigned pulse_cycles = 1;  // high cycles of every frame pulse
  longint extra_pulses[$];  // ticks of pulses outside the frame starts, ascending

  // Grant sink
  int unsigned backpressure_pct = 0;
  int unsigned stall_cycles = 0;  // ready held low for a run of cycles

  // Report source
  int unsigned report_gap_pct = 0;
  int unsigned report_latency = 8;
  report_t report_queue[$];
  longint report_due[$];
  longint report_last[$];  // last tick at which a word may be taken
  longint reports_sent;
  longint reports_dropped;
  longint report_stall_cycles;

  function new(int unsigned port_index, virtual gdb_port_if port_bus, virtual gdb_sys_if sys_bus,
               gdb_onu_population onus);
    port       = port_index;
    bus        = port_bus;
    sys        = sys_bus;
    population = onus;
  endfunction

  function longint tick();
    return sys.edges_total;
  endfunction

  // Start tick of the frame that holds the given tick
  function longint frame_of(longint at_tick);
    if (at_tick < phase) return phase;
    return phase + ((at_tick - phase) / frame_words) * frame_words;
  endfunction

  // Word position that the block samples at the given tick
  function longint position_at(longint at_tick);
    return at_tick - frame_of(at_tick - 1) - 1;
  endfunction

  function void queue_report(int unsigned alloc, logic [OCC_W-1:0] occupancy, logic [TAG_W-1:0] tag,
                             longint due_tick);
    report_t word;
    word           = '0;
    word.alloc     = ALLOC_W'(alloc);
    word.rx_tag    = tag;
    word.occupancy = occupancy;
    queue_report_word(word, due_tick);
  endfunction

  // Any word, malformed ones included
  function void queue_report_word(report_t word, longint due_tick,
                                  longint last_tick = longint'(64'h7FFF_FFFF_FFFF_FFFF));
    report_queue.push_back(word);
    report_due.push_back(due_tick);
    report_last.push_back(last_tick);
  endfunction

  // A word that is dropped unsent when it could only be taken after
  // last_tick. A word already offered is held until it is taken.
  function void queue_report_until(int unsigned alloc, logic [OCC_W-1:0] occupancy,
                                   logic [TAG_W-1:0] tag, longint due_tick, longint last_tick);
    report_t word;
    word           = '0;
    word.alloc     = ALLOC_W'(alloc);
    word.rx_tag    = tag;
    word.occupancy = occupancy;
    queue_report_word(word, due_tick, last_tick);
  endfunction

  function void clear_reports();
    report_queue.delete();
    report_due.delete();
    report_last.delete();
  endfunction

  task run();
    fork
      drive_sync();
      drive_grant_ready();
      drive_reports();
    join_none
  endtask

  // ===========================================================================
  // Frame sync
  // ===========================================================================

  // The pulse is driven one edge ahead, so the block samples it at the edge
  // whose tick is the frame start.
  task drive_sync();
    int unsigned pulse_left;
    pulse_left = 0;
    forever begin
      longint next_tick;
      @(posedge bus.i_clk);
      next_tick = tick() + 1;
      while (extra_pulses.size() != 0 && extra_pulses[0] < next_tick) void'(extra_pulses.pop_front());
      if (sync_on && next_tick >= phase && ((next_tick - phase) % frame_words) == 0) begin
        frame_start_tick = next_tick;
        frames_started++;
        pulse_left = pulse_cycles > 1 ? pulse_cycles - 1 : 0;
        bus.frame_sync <= 1'b1;
        population.frame_arrivals();
      end else if (pulse_left != 0) begin
        pulse_left--;
        bus.frame_sync <= 1'b1;
      end else if (extra_pulses.size() != 0 && extra_pulses[0] == next_tick) begin
        void'(extra_pulses.pop_front());
        bus.frame_sync <= 1'b1;
      end else begin
        bus.frame_sync <= 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Grant sink
  // ===========================================================================

  task drive_grant_ready();
    int unsigned stall_left;
    forever begin
      @(posedge bus.i_clk);
      if (stall_left != 0) begin
        stall_left--;
        bus.grant_ready <= 1'b0;
      end else if (stall_cycles != 0 && backpressure_pct != 0 && $urandom_range(999) < 2) begin
        stall_left = $urandom_range(stall_cycles);
        bus.grant_ready <= 1'b0;
      end else begin
        bus.grant_ready <= $urandom_range(99) >= backpressure_pct;
      end
    end
  endtask

  // ===========================================================================
  // Report source
  // ===========================================================================

  // Words stay offered through a reset, so the block must hold its ready low
  // until its initialization sweep ends.
  task drive_reports();
    forever begin
      @(posedge bus.i_clk);
      if (bus.report_valid && !bus.report_ready && sys.rst_n) report_stall_cycles++;
      if (bus.report_valid && bus.report_ready && sys.rst_n) begin
        void'(report_queue.pop_front());
        void'(report_due.pop_front());
        void'(report_last.pop_front());
        reports_sent++;
        bus.report_valid <= 1'b0;
      end
      if (!bus.report_valid || (bus.report_ready && sys.rst_n)) begin
        while (report_queue.size() != 0 && report_last[0] < tick() + 1) begin
          void'(report_queue.pop_front());
          void'(report_due.pop_front());
          void'(report_last.pop_front());
          reports_dropped++;
        end
        if (report_queue.size() != 0 && report_due[0] <= tick() + 1 && $urandom_range(
                99
            ) >= report_gap_pct) begin
          bus.report_valid <= 1'b1;
          bus.report_data  <= report_queue[0];
        end else begin
          bus.report_valid <= 1'b0;
        end
      end
    end
  endtask

endclass
