// =============================================================================
// tb_ingress.sv : report ingress against a list and occupancy model
// =============================================================================

module tb_ingress;

  import gdb_pkg::*;

  localparam int unsigned PORTS = 4;
  localparam int unsigned ALLOCS = 128;
  localparam int unsigned ONUS = 16;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned INIT_CYCLES = 2 * GRANTS_PER_LIST;
  localparam int unsigned FRAME_BASE = 2600;
  localparam int unsigned DEFAULT_FRAMES = 120;
  localparam int unsigned REPORT_LIMIT = 20;

  localparam int EVENT_REPORT = 0;
  localparam int EVENT_ACTIVATION = 1;
  localparam int EVENT_SWEEP = 2;

  typedef struct {
    int kind;
    int alloc;
    int occupancy;
    int tag;
    int stamp;
    int reserved;
  } event_t;

  typedef struct {
    int alloc;
    int onu;
    int onu_first;
    int onu_last;
    int last;
    int demand;
    int poll;
  } expect_t;

  typedef struct {
    int alloc;
    int words;
    int poll_done;
    int tag;
  } writeback_item_t;

  typedef struct {
    int onu;
    int occupancy;
  } written_t;

  // ===========================================================================
  // Clock, reset and counters
  // ===========================================================================

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned frames;
  int unsigned reset_cycle;
  int unsigned random_start;
  logic        quiet       [PORTS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("tb_ingress: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  frame_status_t  [  PORTS-1:0]             frame_status;
  port_cfg_t      [  PORTS-1:0]             port_cfg;
  logic           [  PORTS-1:0]             busy;
  logic           [  PORTS-1:0][ALLOCS-1:0] alloc_enable;
  logic           [  PORTS-1:0][ALLOCS-1:0] alloc_assured;
  logic           [  PORTS-1:0]             report_valid;
  logic           [  PORTS-1:0]             report_ready;
  report_t        [  PORTS-1:0]             report_data;
  logic                                     hint_valid;
  logic                                     hint_ready;
  hint_t                                    hint_data;
  logic                                     activate_valid;
  logic                                     activate_ready;
  logic           [ PORT_W-1:0]             activate_port;
  logic           [ALLOC_W-1:0]             activate_alloc;
  logic           [  PORTS-1:0]             bank_swap;
  logic                                     sla_copy_valid;
  logic           [ PORT_W-1:0]             sla_copy_port;
  logic           [ALLOC_W-1:0]             sla_copy_alloc;
  logic                                     sla_copy_reporting;
  logic           [  ONU_W-1:0]             sla_copy_onu;
  logic                                     lc_copy_valid;
  logic           [ PORT_W-1:0]             lc_copy_port;
  logic           [ALLOC_W-1:0]             lc_copy_alloc;
  logic                                     walk_start;
  logic           [ PORT_W-1:0]             walk_start_port;
  logic                                     walk_valid;
  walk_entry_t                              walk_entry;
  logic                                     walk_empty;
  logic           [  PORTS-1:0]             cut_applied;
  logic                                     decision_valid;
  walk_decision_t                           decision;
  logic                                     writeback_valid;
  logic                                     writeback_ready;
  logic           [ PORT_W-1:0]             writeback_port;
  writeback_t                               writeback;
  logic                                     rotation_valid;
  logic                                     rotation_ready;
  logic           [ PORT_W-1:0]             rotation_port;
  logic                                     rotation_left_out;
  logic           [  ONU_W-1:0]             rotation_onu;
  logic           [ALLOC_W-1:0]             rotation_alloc;
  logic                                     hint_read_valid;
  logic           [ PORT_W-1:0]             hint_read_port;
  logic           [ALLOC_W-1:0]             hint_read_alloc;
  logic           [ WORD_W-1:0]             hint_read_words;
  logic                                     host_read_valid;
  logic           [ PORT_W-1:0]             host_read_port;
  logic           [ALLOC_W-1:0]             host_read_alloc;
  logic                                     host_read_word;
  logic                                     host_read_done;
  logic           [       63:0]             host_read_data;
  logic           [  PORTS-1:0]             written_valid;
  logic           [  PORTS-1:0][ ONU_W-1:0] written_onu;
  logic           [  PORTS-1:0][ OCC_W-1:0] written_occupancy;
  logic           [  PORTS-1:0]             report_malformed;
  logic                                     hint_malformed;
  logic           [  PORTS-1:0]             hint_dropped;
  logic                                     active;
  logic                                     ram_active;
  logic                                     init_done;
  logic                                     sleep_occupancy;
  logic                                     host_read_error;
  logic                                     scrub_slot;
  logic                                     scrub_start;
  logic                                     inject_valid;
  logic           [                    6:0] inject_instance;
  logic           [                   11:0] inject_word;
  logic           [                    1:0] inject_lane;
  logic           [                    6:0] inject_first;
  logic           [                    6:0] inject_second;
  logic                                     inject_two;
  logic                                     inject_done;
  logic           [                    4:0] ecc_corrected;
  logic           [                    4:0] ecc_uncorrectable;
  logic                                     ecc_first_valid;
  logic           [                    6:0] ecc_first_instance;
  logic           [                   11:0] ecc_first_word;
  logic           [                    1:0] ecc_first_lane;
  logic           [                    4:0] scrub_writes;

  gdb_report_ingress #(
      .PORTS      (PORTS),
      .ALLOCS     (ALLOCS),
      .ONUS       (ONUS),
      .INIT_CYCLES(INIT_CYCLES)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_sleep_occupancy   (sleep_occupancy),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_busy              (busy),
      .i_alloc_enable      (alloc_enable),
      .i_alloc_assured     (alloc_assured),
      .i_report_valid      (report_valid),
      .o_report_ready      (report_ready),
      .i_report_data       (report_data),
      .i_hint_valid        (hint_valid),
      .o_hint_ready        (hint_ready),
      .i_hint_data         (hint_data),
      .i_activate_valid    (activate_valid),
      .o_activate_ready    (activate_ready),
      .i_activate_port     (activate_port),
      .i_activate_alloc    (activate_alloc),
      .i_bank_swap         (bank_swap),
      .i_sla_copy_valid    (sla_copy_valid),
      .i_sla_copy_port     (sla_copy_port),
      .i_sla_copy_alloc    (sla_copy_alloc),
      .i_sla_copy_reporting(sla_copy_reporting),
      .i_sla_copy_onu      (sla_copy_onu),
      .i_lc_copy_valid     (lc_copy_valid),
      .i_lc_copy_port      (lc_copy_port),
      .i_lc_copy_alloc     (lc_copy_alloc),
      .i_walk_start        (walk_start),
      .i_walk_start_port   (walk_start_port),
      .o_walk_valid        (walk_valid),
      .o_walk_entry        (walk_entry),
      .o_walk_empty        (walk_empty),
      .o_cut_applied       (cut_applied),
      .i_decision_valid    (decision_valid),
      .i_decision          (decision),
      .i_writeback_valid   (writeback_valid),
      .o_writeback_ready   (writeback_ready),
      .i_writeback_port    (writeback_port),
      .i_writeback         (writeback),
      .i_rotation_valid    (rotation_valid),
      .o_rotation_ready    (rotation_ready),
      .i_rotation_port     (rotation_port),
      .i_rotation_left_out (rotation_left_out),
      .i_rotation_onu      (rotation_onu),
      .i_rotation_alloc    (rotation_alloc),
      .i_hint_read_valid   (hint_read_valid),
      .i_hint_read_port    (hint_read_port),
      .i_hint_read_alloc   (hint_read_alloc),
      .o_hint_read_words   (hint_read_words),
      .i_host_read_valid   (host_read_valid),
      .i_host_read_port    (host_read_port),
      .i_host_read_alloc   (host_read_alloc),
      .i_host_read_word    (host_read_word),
      .o_host_read_done    (host_read_done),
      .o_host_read_data    (host_read_data),
      .o_written_valid     (written_valid),
      .o_written_onu       (written_onu),
      .o_written_occupancy (written_occupancy),
      .o_report_malformed  (report_malformed),
      .o_hint_malformed    (hint_malformed),
      .o_hint_dropped      (hint_dropped),
      .o_active            (active),
      .o_ram_active        (ram_active),
      .o_init_done         (init_done),
      .o_host_read_error   (host_read_error),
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

  // SECDED checks at the product's sizes, on an instance of their own
  logic ecc_done;
  int   ecc_passed;
  int   ecc_failed;

  tb_ingress_ecc u_ecc (
      .i_clk   (clk),
      .o_done  (ecc_done),
      .o_passed(ecc_passed),
      .o_failed(ecc_failed)
  );

  // Window checks of hints around a copy, on an instance of their own
  logic hints_done;
  int   hints_passed;
  int   hints_failed;

  tb_ingress_hints u_hints (
      .i_clk   (clk),
      .o_done  (hints_done),
      .o_passed(hints_passed),
      .o_failed(hints_failed)
  );

  // The reduced sizes hold the flight, link, kept entry and hint RAMs in
  // flops, so this instance has no slot and no command, and counts nothing
  assign scrub_slot      = 1'b0;
  assign scrub_start     = 1'b0;
  assign inject_valid    = 1'b0;
  assign inject_instance = '0;
  assign inject_word     = '0;
  assign inject_lane     = '0;
  assign inject_first    = '0;
  assign inject_second   = '0;
  assign inject_two      = 1'b0;

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      check((ecc_corrected == '0) && (ecc_uncorrectable == '0) && !ecc_first_valid
            && (scrub_writes == '0) && !inject_done, "error report without a slot or command");
      if (host_read_done) begin
        check(!host_read_error, "host read error without a command");
      end
    end
  end

  // ===========================================================================
  // Power coordinator and activity checks
  // ===========================================================================

  // The occupancy group is kept awake by the RAM activity of the ingress
  // alone, which is stricter than the power coordinator, where a running
  // solve also keeps it awake. An access while asleep fails in the RAM
  // wrappers.
  localparam int unsigned IDLE_CYCLES = 200;

  int unsigned             sweep_count;
  int unsigned             last_work;
  logic                    hint_taken_r;
  logic        [PORTS-1:0] busy_r;
  int                      seen_asleep;
  int                      seen_idle;
  bit                      pause;

  always_comb begin
    sleep_occupancy = !(!rst_n || (sweep_count < INIT_CYCLES) || ram_active);
  end

  // Every take, strobe, copy word, walk step and waiting host read of the
  // cycle that ends at this edge
  function automatic bit cycle_has_work();
    bit work;
    work = ((report_valid & report_ready) != '0) || (activate_valid && activate_ready)
        || (hint_valid && hint_ready) || hint_taken_r || hint_read_valid || (bank_swap != '0)
        || sla_copy_valid || lc_copy_valid || host_read_valid || walk_start || walk_valid
        || walk_empty || decision_valid || (writeback_valid && writeback_ready)
        || (rotation_valid && rotation_ready);
    for (int port = 0; port < PORTS; port++) begin
      work = work || frame_status[port].frame_start || frame_status[port].cutoff;
    end
    return work;
  endfunction

  always @(posedge clk) begin
    bit work;
    if (!rst_n) begin
      sweep_count  <= 0;
      hint_taken_r <= 1'b0;
      last_work    <= cycle;
    end else begin
      if (sweep_count < INIT_CYCLES) begin
        sweep_count <= sweep_count + 1;
      end
      hint_taken_r <= hint_valid && hint_ready;

      // Work must raise the active output in its own cycle
      work = cycle_has_work();
      if (work || !init_done) begin
        check(active, "inactive in a cycle with work");
      end
      if (ram_active) begin
        check(active, "RAM access in an inactive cycle");
      end

      // Long after the last work and the last solver busy change, the unit
      // has nothing left to apply and its RAMs sleep
      if (work || (busy != busy_r)) begin
        last_work <= cycle;
      end else if (init_done && (cycle > last_work + IDLE_CYCLES)) begin
        check(!active, "active with no work left");
        seen_idle++;
      end
      seen_asleep += sleep_occupancy;
      busy_r <= busy;
    end
  end

  // Used only to wait for a port to settle before a configuration copy
  logic port_busy[PORTS];
  for (genvar port = 0; port < PORTS; port++) begin : g_peek
    assign port_busy[port] = dut.g_port[port].u_port.o_active || dut.g_port[port].u_port.fifo_valid;
  end

  // Poll sweep cycles without a visit, whose bound the sweep asserts
  int seen_sweep_idle[PORTS];
  for (genvar port = 0; port < PORTS; port++) begin : g_sweep_idle
    always @(posedge clk) begin
      if (rst_n && dut.g_port[port].u_port.u_poll.idle_cycle) begin
        seen_sweep_idle[port] <= seen_sweep_idle[port] + 1;
      end
    end
  end

  // ===========================================================================
  // Cut applied
  // ===========================================================================

  // The freeze runs from the cycle after a cutoff through the first cycle in
  // which busy is low again. The level is low outside it, stays up once
  // risen, and never meets a written report, so every wake of a word before
  // the cutoff comes first. The model's check that those reports are all
  // written sits with its written-report queue.
  logic [ PORTS-1:0] cut_frozen_r;
  logic [ PORTS-1:0] cut_busy_seen_r;
  logic [ PORTS-1:0] cut_applied_r;
  logic [PORT_W-1:0] cut_walk_port_r;
  int                seen_cut_rises;

  always @(posedge clk) begin
    if (!rst_n) begin
      cut_frozen_r    <= '0;
      cut_busy_seen_r <= '0;
      cut_applied_r   <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (!cut_frozen_r[port]) begin
          check(!cut_applied[port], $sformatf("port %0d cut applied outside a freeze", port));
        end else if (cut_applied_r[port]) begin
          check(cut_applied[port], $sformatf("port %0d cut applied fell in the freeze", port));
        end
        if (written_valid[port]) begin
          check(!cut_applied[port], $sformatf("port %0d report written after its cut", port));
        end
        seen_cut_rises += (cut_applied[port] && !cut_applied_r[port]);

        if (frame_status[port].cutoff) begin
          cut_frozen_r[port]    <= 1'b1;
          cut_busy_seen_r[port] <= busy[port];
        end else if (cut_frozen_r[port] && cut_busy_seen_r[port] && !busy[port]) begin
          cut_frozen_r[port]    <= 1'b0;
          cut_busy_seen_r[port] <= 1'b0;
        end else if (cut_frozen_r[port] && busy[port]) begin
          cut_busy_seen_r[port] <= 1'b1;
        end
      end
      if (walk_valid || walk_empty) begin
        check(cut_applied[cut_walk_port_r], $sformatf(
              "port %0d walks before its cut is applied", cut_walk_port_r));
      end
      cut_applied_r <= cut_applied;
    end
    if (walk_start) begin
      cut_walk_port_r <= walk_start_port;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Cases reached, printed at the end
  int       seen_entries;
  int       seen_unlinks;
  int       seen_rotations;
  int       seen_advances;
  int       seen_head_removed;
  int       seen_stale;
  int       seen_subtract;
  int       seen_polls;
  int       seen_mismatch;
  int       seen_abandon;
  int       seen_empty;
  int       seen_hints;
  int       seen_hint_copy;
  int       seen_hint_swap;
  int       seen_hint_in_copy;
  int       seen_hint_after_cutoff;

  // Copied configuration
  bit       copy_enable           [PORTS] [ALLOCS];
  bit       copy_reporting        [PORTS] [ALLOCS];
  bit       copy_assured          [PORTS] [ALLOCS];
  int       copy_onu              [PORTS] [ALLOCS];
  bit       copy_lc               [PORTS] [ALLOCS];

  // Allocation state
  int       demand                [PORTS] [ALLOCS];
  int       stamp                 [PORTS] [ALLOCS];
  int       flight_words          [PORTS] [ALLOCS];
  int       flight_tag            [PORTS] [ALLOCS];
  bit       linked                [PORTS] [ALLOCS];
  bit       poll                  [PORTS] [ALLOCS];
  int       list_onu              [PORTS] [ALLOCS];

  // Lists, front is the head
  int       ring                  [PORTS] [     $];
  int       onu_list              [PORTS] [  ONUS] [$];

  // Ordering
  event_t   held                  [PORTS] [     $];
  bit       frozen                [PORTS];
  int       cut_count             [PORTS];
  written_t written_expect        [PORTS] [     $];
  int       malformed_expect      [PORTS];
  int       malformed_seen        [PORTS];
  int       hint_malformed_expect;
  int       hint_malformed_seen;
  int       hint_dropped_expect   [PORTS];
  int       hint_dropped_seen     [PORTS];

  // Hints by the count of the cutoff they belong to
  int       hint_pending          [PORTS] [int]    [int];
  int       hint_latched          [PORTS] [int];
  bit       cutoff_in_frame       [PORTS];

  // Hint taken in the cycle before, checked in this one
  bit       check_valid;
  hint_t    check_hint;
  bit       check_next;
  int       check_key;

  // Copy of a port, from the cycle after its swap through its last SLA word
  bit       copy_wait             [PORTS];

  function automatic void model_reset();
    for (int port = 0; port < PORTS; port++) begin
      for (int alloc = 0; alloc < ALLOCS; alloc++) begin
        copy_enable[port][alloc]    = 0;
        copy_reporting[port][alloc] = 0;
        copy_assured[port][alloc]   = 0;
        copy_onu[port][alloc]       = 0;
        copy_lc[port][alloc]        = 0;
        demand[port][alloc]         = 0;
        stamp[port][alloc]          = 0;
        flight_words[port][alloc]   = 0;
        flight_tag[port][alloc]     = 0;
        linked[port][alloc]         = 0;
        poll[port][alloc]           = 0;
        list_onu[port][alloc]       = 0;
      end
      ring[port].delete();
      for (int onu = 0; onu < ONUS; onu++) begin
        onu_list[port][onu].delete();
      end
      held[port].delete();
      written_expect[port].delete();
      hint_pending[port].delete();
      hint_latched[port].delete();
      frozen[port]          = 0;
      cut_count[port]       = 0;
      cutoff_in_frame[port] = 0;
      copy_wait[port]       = 0;
    end
    check_valid = 0;
  endfunction

  function automatic void link(int port, int alloc, bit with_poll);
    int onu;
    onu                   = copy_onu[port][alloc];
    linked[port][alloc]   = 1;
    poll[port][alloc]     = with_poll;
    list_onu[port][alloc] = onu;
    if (onu_list[port][onu].size() == 0) begin
      ring[port].push_back(onu);
    end
    onu_list[port][onu].push_back(alloc);
  endfunction

  function automatic void unlink(int port, int alloc);
    int onu;
    onu = list_onu[port][alloc];
    for (int i = 0; i < onu_list[port][onu].size(); i++) begin
      if (onu_list[port][onu][i] == alloc) begin
        onu_list[port][onu].delete(i);
        break;
      end
    end
    if (onu_list[port][onu].size() == 0) begin
      for (int i = 0; i < ring[port].size(); i++) begin
        if (ring[port][i] == onu) begin
          ring[port].delete(i);
          break;
        end
      end
    end
    linked[port][alloc] = 0;
    poll[port][alloc]   = 0;
  endfunction

  function automatic void apply_event(int port, event_t word);
    int distance;
    int mask_normal;
    int mask_assured;
    int shift;
    case (word.kind)
      EVENT_REPORT: begin
        if (word.reserved != 0) begin
          malformed_expect[port]++;
        end else if (copy_enable[port][word.alloc]) begin
          distance = (flight_tag[port][word.alloc] - word.tag) & 15;
          if ((distance >= 1) && (distance <= 7)) begin
            seen_subtract += (flight_words[port][word.alloc] != 0);
            demand[port][word.alloc] = (word.occupancy > flight_words[port][word.alloc]) ?
                word.occupancy - flight_words[port][word.alloc] : 0;
          end else begin
            demand[port][word.alloc]       = word.occupancy;
            flight_words[port][word.alloc] = 0;
          end
          stamp[port][word.alloc] = word.stamp;
          if (copy_reporting[port][word.alloc]) begin
            written_expect[port].push_back('{onu: copy_onu[port][word.alloc],
                                           occupancy: word.occupancy});
          end
          if ((demand[port][word.alloc] != 0) && !linked[port][word.alloc]) begin
            link(port, word.alloc, 0);
          end
        end
      end
      EVENT_ACTIVATION: begin
        if (copy_enable[port][word.alloc] && !copy_reporting[port][word.alloc]
            && !linked[port][word.alloc]) begin
          link(port, word.alloc, 0);
        end
      end
      default: begin
        mask_normal  = (1 << port_cfg[port].poll_log2) - 1;
        mask_assured = (1 << port_cfg[port].assured_poll_log2) - 1;
        for (int alloc = 0; alloc < ALLOCS; alloc++) begin
          if ((((alloc ^ word.stamp) & mask_normal) == 0)
              || (copy_assured[port][alloc] && (((alloc ^ word.stamp) & mask_assured) == 0))) begin
            if (copy_enable[port][alloc] && !linked[port][alloc]) begin
              seen_polls++;
              link(port, alloc, 1);
            end
          end
        end
        shift = 0;
      end
    endcase
  endfunction

  function automatic void accept_event(int port, event_t word);
    if (frozen[port]) begin
      held[port].push_back(word);
    end else begin
      apply_event(port, word);
    end
  endfunction

  function automatic void release_port(int port);
    frozen[port] = 0;
    while (held[port].size() != 0) begin
      apply_event(port, held[port].pop_front());
    end
  endfunction

  function automatic bit is_stale(int port, int alloc);
    return ((cut_count[port] - stamp[port][alloc]) & 16'hffff) > port_cfg[port].stale_frames;
  endfunction

  // ===========================================================================
  // Frame timers
  // ===========================================================================

  int frame_length[PORTS];
  int cutoff_position[PORTS];
  int position[PORTS];
  int count[PORTS];

  // Ports have no frame timing until the sweep ends, as after a reset. The
  // directed case gives its own strobes.
  bit               directed;
  logic [PORTS-1:0] forced_start;
  logic [PORTS-1:0] forced_cutoff;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      frame_status[port]             = '0;
      frame_status[port].frame_start = init_done && (directed ? forced_start[port] :
                                                                (position[port] == 0));
      frame_status[port].cutoff      = init_done && (directed ? forced_cutoff[port] :
                                                                (position[port] == cutoff_position[port]));
      frame_status[port].in_sync     = 1'b1;
      frame_status[port].position    = 16'(position[port]);
      frame_status[port].count       = 16'(count[port]);
    end
  end

  // ===========================================================================
  // Solver model
  // ===========================================================================

  // Walk engine
  int              solve_queue       [    $];
  bit              walking;
  int              walk_port;
  int              walk_delay;
  expect_t         walk_expect       [    $];
  int              walk_index;
  bit              flush_walk;
  int              walk_pending;
  bit              decision_due_valid[int];
  walk_decision_t  decision_due      [int];

  // Write-back engine, one solve at a time
  int              done_queue        [    $];
  writeback_item_t done_items        [PORTS] [$];
  int              done_kept         [PORTS] [$];
  int              done_onu          [PORTS] [$];
  int              done_head         [PORTS];
  bit              done_abandon      [PORTS];
  localparam int WRITE_IDLE = 0;
  localparam int WRITE_WORDS = 1;
  localparam int WRITE_ROTATION = 2;
  localparam int WRITE_END = 3;

  int write_state;
  bit late_release;
  int write_port;
  int write_delay;

  // Stimulus state
  int hint_weight;
  int commit_port;
  int commit_phase;
  int commit_index;
  int host_reads_left;
  int copy_alloc;
  int host_port_r;
  int host_alloc_r;

  function automatic walk_decision_t make_decision(int port, expect_t entry);
    walk_decision_t result;
    result       = '0;
    result.alloc = ALLOC_W'(entry.alloc);
    if (flush_walk) begin
      result.unlink = 1'b1;
    end else if (!copy_enable[port][entry.alloc] || (copy_onu[port][entry.alloc] != entry.onu)) begin
      result.unlink = 1'b1;
      result.clear  = 1'b1;
      seen_mismatch++;
    end else if ((entry.demand == 0) && !entry.poll) begin
      result.unlink = ($urandom_range(0, 99) < 80);
    end else begin
      result.unlink = ($urandom_range(0, 99) < 10);
      result.clear  = ($urandom_range(0, 99) < 5);
    end
    return result;
  endfunction

  function automatic void model_decision(int port, walk_decision_t choice, expect_t entry,
                                         bit stale);
    if (choice.unlink || choice.clear || stale) begin
      demand[port][entry.alloc] = 0;
    end
    if (choice.clear) begin
      flight_words[port][entry.alloc] = 0;
    end
    if (choice.unlink) begin
      unlink(port, entry.alloc);
    end
  endfunction

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================

  // The model takes a copy word in the cycle the ingress sees it
  function automatic void send_copy(int port, int alloc);
    sla_copy_valid     <= 1'b1;
    sla_copy_port      <= PORT_W'(port);
    sla_copy_alloc     <= ALLOC_W'(alloc);
    sla_copy_reporting <= ($urandom_range(0, 99) < 80);
    sla_copy_onu       <= ONU_W'($urandom_range(0, ONUS - 1));
  endfunction

  int frame_limit;
  int end_wait;
  int hot_base;

  assign hot_base = ((frames / 3) * 37) % ALLOCS;

  // A copy and its host reads stay clear of the sweep and the cutoff
  function automatic bit copy_window(int port);
    int start;
    start = position[port];
    return ((start > 200) && (start + 500 < cutoff_position[port]))
        || ((start > cutoff_position[port] + 100) && (start + 500 < frame_length[port]));
  endfunction

  initial begin
    if (!$value$plusargs("FRAMES=%d", frame_limit)) begin
      frame_limit = DEFAULT_FRAMES;
    end
  end

  always @(posedge clk) begin
    int             port;
    event_t         word;
    expect_t        entry;
    bit             stale;
    int             expected_words;
    logic    [63:0] expected_data;

    cycle <= cycle + 1;

    // -------------------------------------------------------------------------
    // Reset, at the start and once in mid-traffic
    // -------------------------------------------------------------------------
    if (directed) begin
      directed_cycle();
    end else if ((cycle < random_start + 4)
                 || ((cycle >= reset_cycle) && (cycle < reset_cycle + 3))) begin
      rst_n <= 1'b0;
      model_reset();
      solve_queue.delete();
      done_queue.delete();
      decision_due_valid.delete();
      walking         = 0;
      write_state     = WRITE_IDLE;
      commit_phase    = 0;
      host_reads_left = 0;
      busy            <= '0;
      report_valid    <= '0;
      hint_valid      <= 1'b0;
      activate_valid  <= 1'b0;
      bank_swap       <= '0;
      sla_copy_valid  <= 1'b0;
      lc_copy_valid   <= 1'b0;
      walk_start      <= 1'b0;
      decision_valid  <= 1'b0;
      writeback_valid <= 1'b0;
      rotation_valid  <= 1'b0;
      hint_read_valid <= 1'b0;
      host_read_valid <= 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        done_items[p].delete();
        done_kept[p].delete();
        done_onu[p].delete();
        quiet[p]               = 1;
        malformed_seen[p]      = 0;
        malformed_expect[p]    = 0;
        hint_dropped_seen[p]   = 0;
        hint_dropped_expect[p] = 0;
      end
      hint_malformed_seen   = 0;
      hint_malformed_expect = 0;
      commit_index          = 0;
    end else begin
      rst_n <= 1'b1;

      // Readies stay low while the sweep runs
      if (rst_n && !init_done) begin
        check(
            (report_ready == '0) && !hint_ready && !activate_ready && !writeback_ready
              && !rotation_ready,
            "ready high during the initialization sweep");
      end

      // -----------------------------------------------------------------------
      // Hint check
      // -----------------------------------------------------------------------

      // The window bits are still those at the start of this cycle. A hint of
      // the next cutoff, or one checked while its port's copy runs, is stored
      // unchecked.
      if (check_valid) begin
        port = check_hint.port;
        if ((check_hint.reserved_high != 0) || (check_hint.reserved_low != 0)
            || (port >= PORTS) || (check_hint.alloc >= ALLOCS)) begin
          hint_malformed_expect++;
        end else if (check_next || bank_swap[port] || copy_wait[port]
                     || copy_lc[port][check_hint.alloc]) begin
          if (!copy_lc[port][check_hint.alloc]) begin
            seen_hint_after_cutoff += check_next;
            seen_hint_in_copy += !check_next;
          end
          hint_pending[port][check_key][check_hint.alloc] = check_hint.words;
        end else begin
          hint_dropped_expect[port]++;
        end
        check_valid = 0;
      end

      // -----------------------------------------------------------------------
      // Frame timing
      // -----------------------------------------------------------------------
      for (port = 0; port < PORTS; port++) begin
        if (frame_status[port].frame_start) begin
          if (!cutoff_in_frame[port]) begin
            hint_pending[port].delete();
          end
          cutoff_in_frame[port] = 0;
          word = '{
              kind: EVENT_SWEEP,
              alloc: 0,
              occupancy: 0,
              tag: 0,
              stamp: count[port],
              reserved: 0
          };
          accept_event(port, word);
          if (port == 0) begin
            frames++;
          end
        end
        if (frame_status[port].cutoff) begin
          frozen[port]    = 1;
          cut_count[port] = count[port];
          busy[port] <= 1'b1;
          solve_queue.push_back(port);
          cutoff_in_frame[port] = 1;
          hint_latched[port].delete();
          if (hint_pending[port].exists(count[port])) begin
            hint_latched[port] = hint_pending[port][count[port]];
            hint_pending[port].delete(count[port]);
          end
        end
        position[port] <= (position[port] == frame_length[port] - 1) ? 0 : position[port] + 1;
        if (position[port] == frame_length[port] - 1) begin
          count[port] <= (count[port] + 1) & 16'hffff;
        end
      end

      // -----------------------------------------------------------------------
      // Accepted words
      // -----------------------------------------------------------------------
      for (port = 0; port < PORTS; port++) begin
        if (report_valid[port] && report_ready[port]) begin
          word = '{
              kind: EVENT_REPORT,
              alloc: report_data[port].alloc,
              occupancy: report_data[port].occupancy,
              tag: report_data[port].rx_tag,
              stamp: count[port],
              reserved: report_data[port].reserved
          };
          accept_event(port, word);
        end
        if (report_malformed[port]) begin
          malformed_seen[port]++;
        end
        if (hint_dropped[port]) begin
          hint_dropped_seen[port]++;
        end
        if (written_valid[port]) begin
          if (written_expect[port].size() == 0) begin
            check(0, $sformatf("port %0d wrote a report the model did not", port));
          end else begin
            check(
                (written_expect[port][0].onu == written_onu[port])
                  && (written_expect[port][0].occupancy == written_occupancy[port]),
                $sformatf(
                "port %0d written report ONU %0d occupancy %0d, expected %0d %0d",
                port,
                written_onu[port],
                written_occupancy[port],
                written_expect[port][0].onu,
                written_expect[port][0].occupancy
                ));
            void'(written_expect[port].pop_front());
          end
        end
        // Reports accepted before the cutoff are all written once its cut is
        // applied
        if (frozen[port] && cut_applied[port]) begin
          check(written_expect[port].size() == 0, $sformatf(
                "port %0d cut applied with %0d reports before the cutoff unwritten",
                port,
                written_expect[port].size()
                ));
        end
      end
      if (activate_valid && activate_ready) begin
        word = '{
            kind: EVENT_ACTIVATION,
            alloc: activate_alloc,
            occupancy: 0,
            tag: 0,
            stamp: count[activate_port],
            reserved: 0
        };
        accept_event(activate_port, word);
      end
      if (hint_malformed) begin
        hint_malformed_seen++;
      end

      // Configuration copy as the ingress sees it, after this cycle's words
      for (port = 0; port < PORTS; port++) begin
        if (bank_swap[port]) begin
          copy_wait[port] = 1;
          for (int alloc = 0; alloc < ALLOCS; alloc++) begin
            copy_lc[port][alloc] = 0;
          end
        end else if (sla_copy_valid && (sla_copy_port == port)
                     && (sla_copy_alloc == ALLOCS - 1)) begin
          copy_wait[port] = 0;
        end
      end
      for (port = 0; port < PORTS; port++) begin
        for (int alloc = 0; alloc < ALLOCS; alloc++) begin
          copy_enable[port][alloc]  = alloc_enable[port][alloc];
          copy_assured[port][alloc] = alloc_assured[port][alloc];
        end
      end
      if (sla_copy_valid) begin
        copy_reporting[sla_copy_port][sla_copy_alloc] = sla_copy_reporting;
        copy_onu[sla_copy_port][sla_copy_alloc]       = sla_copy_onu;
      end
      if (lc_copy_valid) begin
        copy_lc[lc_copy_port][lc_copy_alloc] = 1;
      end

      // Hints, after the cutoffs of this cycle, checked in the next cycle
      if (hint_valid && hint_ready) begin
        seen_hint_copy += (lc_copy_valid && (lc_copy_port == hint_data.port)
                           && ((lc_copy_alloc ^ hint_data.alloc) < 16));
        seen_hint_swap += bank_swap[hint_data.port];
        check_valid = 1;
        check_hint  = hint_data;
        check_next  = cutoff_in_frame[hint_data.port];
        check_key   = check_next ? (count[hint_data.port] + 1) & 16'hffff : count[hint_data.port];
      end

      // -----------------------------------------------------------------------
      // Walk
      // -----------------------------------------------------------------------
      if (walk_valid) begin
        if (!walking || (walk_index >= walk_expect.size())) begin
          check(0, "walk entry that the model did not expect");
        end else begin
          entry = walk_expect[walk_index];
          check(
              (walk_entry.alloc == entry.alloc) && (walk_entry.onu == entry.onu)
                && (walk_entry.onu_first == entry.onu_first)
                && (walk_entry.onu_last == entry.onu_last) && (walk_entry.last == entry.last)
                && (walk_entry.demand == entry.demand) && (walk_entry.poll == entry.poll),
              $sformatf(
              {
                "port %0d walk %0d: alloc %0d onu %0d f%0d l%0d e%0d demand %0d ",
                "poll %0d, expected %0d %0d f%0d l%0d e%0d %0d %0d"
              },
              walk_port,
              walk_index,
              walk_entry.alloc,
              walk_entry.onu,
              walk_entry.onu_first,
              walk_entry.onu_last,
              walk_entry.last,
              walk_entry.demand,
              walk_entry.poll,
              entry.alloc,
              entry.onu,
              entry.onu_first,
              entry.onu_last,
              entry.last,
              entry.demand,
              entry.poll
              ));
          decision_due[cycle+LATENCY] = make_decision(walk_port, entry);
          decision_due_valid[cycle+LATENCY] = 1;
          stale = is_stale(walk_port, entry.alloc);
          seen_entries++;
          seen_stale += (stale && (demand[walk_port][entry.alloc] != 0));
          seen_unlinks += decision_due[cycle+LATENCY].unlink;
          model_decision(walk_port, decision_due[cycle+LATENCY], entry, stale);
          if (!decision_due[cycle+LATENCY].unlink) begin
            done_kept[walk_port].push_back(entry.alloc);
            done_onu[walk_port].push_back(entry.onu);
          end
          if ($urandom_range(0, 99) < 70) begin
            done_items[walk_port].push_back('{alloc: entry.alloc, words: $urandom_range(0, 3000),
                                            poll_done: entry.poll && ($urandom_range(0, 1) == 1),
                                            tag: (cut_count[walk_port] + 1) & 15});
            // A second word for the same allocation tests the RAM bypass
            if ($urandom_range(0, 99) < 10) begin
              done_items[walk_port].push_back('{alloc: entry.alloc,
                                              words: $urandom_range(0, 3000), poll_done: 0,
                                              tag: (cut_count[walk_port] + 1) & 15});
            end
          end
          walk_index++;
          walk_pending = LATENCY + 1;
        end
      end
      if (walk_empty) begin
        check(walking && (walk_expect.size() == 0), "walk-empty pulse the model did not expect");
        walk_pending = 1;
        seen_empty++;
      end

      // Decisions exactly LATENCY cycles after their entries
      decision_valid <= decision_due_valid.exists(cycle + 1);
      if (decision_due_valid.exists(cycle + 1)) begin
        decision <= decision_due[cycle+1];
        decision_due_valid.delete(cycle + 1);
        decision_due.delete(cycle + 1);
      end

      walk_start <= 1'b0;
      if (walking) begin
        if ((walk_pending > 0) && (walk_index == walk_expect.size())) begin
          walk_pending--;
          if (walk_pending == 0) begin
            walking = 0;
            done_abandon[walk_port] = ($urandom_range(0, 99) < 15);
            done_queue.push_back(walk_port);
          end
        end
      end else if ((solve_queue.size() != 0) && !((write_state != WRITE_IDLE) && (write_port == solve_queue[0]))) begin
        if (walk_delay > 0) begin
          walk_delay--;
        end else begin
          walk_port  = solve_queue.pop_front();
          walk_delay = $urandom_range(1, 20);
          walking    = 1;
          walk_index = 0;
          walk_pending = 0;
          walk_expect.delete();
          done_items[walk_port].delete();
          done_kept[walk_port].delete();
          done_onu[walk_port].delete();
          done_head[walk_port] = (ring[walk_port].size() != 0) ? ring[walk_port][0] : -1;
          for (int r = 0; r < ring[walk_port].size(); r++) begin
            int onu;
            onu = ring[walk_port][r];
            for (int i = 0; i < onu_list[walk_port][onu].size(); i++) begin
              int alloc;
              alloc           = onu_list[walk_port][onu][i];
              entry.alloc     = alloc;
              entry.onu       = onu;
              entry.onu_first = (i == 0);
              entry.onu_last  = (i == onu_list[walk_port][onu].size() - 1);
              entry.last      = entry.onu_last && (r == ring[walk_port].size() - 1);
              entry.demand    = is_stale(walk_port, alloc) ? 0 : demand[walk_port][alloc];
              entry.poll      = poll[walk_port][alloc];
              walk_expect.push_back(entry);
            end
          end
          // Now and then a walk unlinks everything and empties the ring
          flush_walk = ($urandom_range(0, 99) < 4);
          walk_start      <= 1'b1;
          walk_start_port <= PORT_W'(walk_port);
        end
      end

      // -----------------------------------------------------------------------
      // Write-back and rotation
      // -----------------------------------------------------------------------
      if (writeback_valid && writeback_ready) begin
        flight_words[write_port][writeback.alloc] = writeback.words;
        flight_tag[write_port][writeback.alloc] = writeback.tag;
        demand[write_port][writeback.alloc] =
            (demand[write_port][writeback.alloc] > writeback.words) ?
            demand[write_port][writeback.alloc] - writeback.words : 0;
        if (writeback.poll_done) begin
          poll[write_port][writeback.alloc] = 0;
        end
        writeback_valid <= 1'b0;
      end
      if (rotation_valid && rotation_ready) begin
        if (rotation_left_out && linked[write_port][rotation_alloc]) begin
          int onu;
          onu = list_onu[write_port][rotation_alloc];
          while (ring[write_port][0] != onu) begin
            ring[write_port].push_back(ring[write_port].pop_front());
          end
          seen_rotations++;
          while (onu_list[write_port][onu][0] != rotation_alloc) begin
            onu_list[write_port][onu].push_back(onu_list[write_port][onu].pop_front());
          end
        end else if ((ring[write_port].size() >= 2)
                     && (ring[write_port][0] == done_head[write_port])) begin
          // The old head ONU stayed, so the next one after it becomes the head
          seen_advances++;
          ring[write_port].push_back(ring[write_port].pop_front());
        end else if ((ring[write_port].size() != 0)
                     && (ring[write_port][0] != done_head[write_port])) begin
          // The walk removed the old head ONU, and the first that stayed is the head
          seen_head_removed++;
        end
        rotation_valid <= 1'b0;
      end

      case (write_state)
        WRITE_IDLE: begin
          if ((done_queue.size() != 0) && !rotation_valid && !writeback_valid) begin
            write_port  = done_queue.pop_front();
            write_state = done_abandon[write_port] ? WRITE_END : WRITE_WORDS;
            seen_abandon += done_abandon[write_port];
            write_delay = $urandom_range(0, 10);
          end
        end
        WRITE_WORDS: begin
          if (write_delay > 0) begin
            write_delay--;
          end else if (writeback_valid && !writeback_ready) begin
            // held until taken
          end else if (done_items[write_port].size() != 0) begin
            if ($urandom_range(0, 3) != 0) begin
              writeback_item_t item;
              item = done_items[write_port].pop_front();
              writeback_valid     <= 1'b1;
              writeback_port      <= PORT_W'(write_port);
              writeback.alloc     <= ALLOC_W'(item.alloc);
              writeback.words     <= WORD_W'(item.words);
              writeback.poll_done <= item.poll_done[0];
              writeback.tag       <= TAG_W'(item.tag);
            end
          end else if (!writeback_valid || writeback_ready) begin
            int pick;
            rotation_valid <= 1'b1;
            rotation_port  <= PORT_W'(write_port);
            if ((done_kept[write_port].size() != 0) && ($urandom_range(0, 99) < 60)) begin
              pick = $urandom_range(0, done_kept[write_port].size() - 1);
              rotation_left_out <= 1'b1;
              rotation_alloc    <= ALLOC_W'(done_kept[write_port][pick]);
              rotation_onu      <= ONU_W'(done_onu[write_port][pick]);
            end else begin
              pick = $urandom_range(0, ALLOCS - 1);
              rotation_left_out <= ($urandom_range(0, 99) < 20);
              rotation_alloc    <= ALLOC_W'(pick);
              rotation_onu      <= ONU_W'(list_onu[write_port][pick]);
            end
            write_state = WRITE_ROTATION;
          end
        end
        WRITE_ROTATION: begin
          if (rotation_valid && rotation_ready) begin
            write_state = WRITE_END;
            write_delay = $urandom_range(0, 6);
          end
        end
        default: begin
          if (write_delay > 0) begin
            write_delay--;
          end else if ((write_port == 3) && ($urandom_range(0, 1) == 0)) begin
            // Port 3 sometimes stays frozen until just before its next frame
            // start, so held words meet the sweep and the early cutoff
            late_release = 1;
            write_state  = WRITE_IDLE;
          end else begin
            // The solve ends, and the freeze with it
            busy[write_port] <= 1'b0;
            release_port(write_port);
            write_state = WRITE_IDLE;
          end
        end
      endcase

      if (late_release && (position[3] == frame_length[3] - 4)) begin
        busy[3] <= 1'b0;
        release_port(3);
        late_release = 0;
      end

      // -----------------------------------------------------------------------
      // Report, activation and hint streams
      // -----------------------------------------------------------------------

      // The streams pause now and then for a stretch of idle cycles
      if ($urandom_range(0, 9999) < (pause ? 20 : 8)) begin
        pause = !pause;
      end
      for (port = 0; port < PORTS; port++) begin
        if (!report_valid[port] || report_ready[port]) begin
          report_valid[port] <= init_done && !quiet[port] && (end_wait == 0) && !pause && ($urandom_range(
              0, 99
          ) < ((position[port] < 200) ? 90 : 35));
          // The busy set moves every few frames, so the allocations it leaves
          // keep their demand until it goes stale
          // Repeats put two reports of one allocation back to back
          if ($urandom_range(0, 99) >= 15) begin
            report_data[port].alloc <= ALLOC_W
                '($urandom_range(0, 99) < 85 ? (hot_base + $urandom_range(0, ALLOCS / 4)) % ALLOCS :
                  $urandom_range(0, ALLOCS - 1));
          end
          report_data[port].occupancy <= OCC_W'(($urandom_range(
              0, 99
          ) < 30) ? 0 : $urandom_range(
              1, 5000
          ));
          report_data[port].reserved <= ($urandom_range(0, 99) < 2) ? 3'd5 : 3'd0;
          case ($urandom_range(
              0, 3
          ))
            0: report_data[port].rx_tag <= TAG_W'(count[port] - 1);
            1: report_data[port].rx_tag <= TAG_W'(count[port]);
            2: report_data[port].rx_tag <= TAG_W'(count[port] + 1);
            default: report_data[port].rx_tag <= TAG_W'($urandom_range(0, 15));
          endcase
        end
      end

      if (!activate_valid || activate_ready) begin
        port = $urandom_range(0, PORTS - 1);
        activate_valid <= init_done && !quiet[port] && (end_wait == 0) && !pause && ($urandom_range(
            0, 99
        ) < 5);
        activate_port <= PORT_W'(port);
        activate_alloc <= ALLOC_W'($urandom_range(0, ALLOCS - 1));
      end

      if (!hint_valid || hint_ready) begin
        hint_valid <= init_done && (end_wait == 0) && !pause && ($urandom_range(0, 99) < 20);
        hint_data <= '0;
        hint_data.port <= PORT_W'($urandom_range(0, PORTS - 1));
        hint_data.alloc <= ALLOC_W'(($urandom_range(
            0, 99
        ) < 3) ? $urandom_range(
            ALLOCS, 511
        ) : $urandom_range(
            0, ALLOCS - 1
        ));
        hint_data.words <= WORD_W'($urandom_range(0, 900));
        hint_data.reserved_low <= ($urandom_range(0, 99) < 2) ? 5'd1 : 5'd0;
      end

      // Placer reads while a port's solve runs
      hint_read_valid <= 1'b0;
      port = $urandom_range(0, PORTS - 1);
      if (busy[port] && !pause && ($urandom_range(0, 99) < 30)) begin
        hint_read_valid <= 1'b1;
        hint_read_port  <= PORT_W'(port);
        hint_read_alloc <= ALLOC_W'($urandom_range(0, ALLOCS - 1));
      end

      // -----------------------------------------------------------------------
      // Configuration copies and host reads on a quiet port
      // -----------------------------------------------------------------------
      sla_copy_valid <= 1'b0;
      lc_copy_valid  <= 1'b0;
      bank_swap      <= '0;
      case (commit_phase)
        0: begin
          if (init_done && (cycle > 600) && ($urandom_range(
                  0, 999
              ) < 2 || commit_index < PORTS)) begin
            commit_port = (commit_index < PORTS) ? commit_index : $urandom_range(0, PORTS - 1);
            commit_phase = 1;
            quiet[commit_port] = 1;
          end else if (commit_index >= PORTS) begin
            for (int p = 0; p < PORTS; p++) begin
              quiet[p] = 0;
            end
          end
        end
        1: begin
          // Wait until nothing of the port is in flight
          if (!frozen[commit_port] && !report_valid[commit_port] && !port_busy[commit_port]
              && !(activate_valid && (activate_port == commit_port)) && !busy[commit_port]
              && copy_window(
                  commit_port
              )) begin
            commit_phase = 2;
            commit_index++;
            host_reads_left = 12;
            bank_swap[commit_port] <= 1'b1;
            for (int alloc = 0; alloc < ALLOCS; alloc++) begin
              alloc_enable[commit_port][alloc]  <= ($urandom_range(0, 99) < 85);
              alloc_assured[commit_port][alloc] <= ($urandom_range(0, 99) < 30);
            end
          end
        end
        2: begin
          // Host reads of the settled port
          if (host_read_valid && host_read_done) begin
            expected_data = {
              16'(stamp[host_port_r][host_alloc_r]),
              16'(flight_words[host_port_r][host_alloc_r]),
              1'b0,
              linked[host_port_r][host_alloc_r],
              poll[host_port_r][host_alloc_r],
              1'b0,
              4'(flight_tag[host_port_r][host_alloc_r]),
              24'(demand[host_port_r][host_alloc_r])
            };
            check(host_read_data == (host_read_word ? expected_data[63:32] : expected_data[31:0]),
                  $sformatf(
                  "host read port %0d alloc %0d: %h, expected %h",
                  host_port_r,
                  host_alloc_r,
                  host_read_data,
                  expected_data
                  ));
            host_read_valid <= 1'b0;
            host_reads_left--;
          end else if (!host_read_valid && (host_reads_left > 0)) begin
            host_port_r  = commit_port;
            host_alloc_r = $urandom_range(0, ALLOCS - 1);
            host_read_valid <= 1'b1;
            host_read_port  <= PORT_W'(host_port_r);
            host_read_alloc <= ALLOC_W'(host_alloc_r);
            host_read_word  <= $urandom_range(0, 1);
          end else if (!host_read_valid) begin
            commit_phase = 3;
            copy_alloc   = 0;
          end
        end
        3: begin
          send_copy(commit_port, copy_alloc);
          if (($urandom_range(0, 99) < 12)) begin
            lc_copy_valid <= 1'b1;
            lc_copy_port  <= PORT_W'(commit_port);
            lc_copy_alloc <= ALLOC_W'(copy_alloc);
            // A hint of the same allocation in the same cycle must see the
            // new window bit
            if ((!hint_valid || hint_ready) && ($urandom_range(0, 99) < 30)) begin
              hint_valid      <= 1'b1;
              hint_data       <= '0;
              hint_data.port  <= PORT_W'(commit_port);
              hint_data.alloc <= ALLOC_W'(copy_alloc);
              hint_data.words <= WORD_W'($urandom_range(1, 900));
            end
          end
          copy_alloc++;
          if (copy_alloc == ALLOCS) begin
            commit_phase = 0;
            quiet[commit_port] = 0;
          end
        end
        default: commit_phase = 0;
      endcase

      // -----------------------------------------------------------------------
      // End of run
      // -----------------------------------------------------------------------
      // The streams stop a few cycles early, so the last words are applied and
      // their count pulses are in before the counts are compared.
      if ((frames >= frame_limit) && (end_wait == 0)) begin
        end_wait = 300;
      end else if (end_wait > 1) begin
        end_wait--;
      end
      if ((end_wait == 1) || (cycle > 400000)) begin
        check(frames >= frame_limit, "watchdog: the run did not reach its frames");
        for (int p = 0; p < PORTS; p++) begin
          check(malformed_seen[p] == malformed_expect[p], $sformatf(
                "port %0d malformed reports %0d, expected %0d",
                p,
                malformed_seen[p],
                malformed_expect[p]
                ));
          check(hint_dropped_seen[p] == hint_dropped_expect[p], $sformatf(
                "port %0d dropped hints %0d, expected %0d",
                p,
                hint_dropped_seen[p],
                hint_dropped_expect[p]
                ));
        end
        check(hint_malformed_seen == hint_malformed_expect, $sformatf(
              "malformed hints %0d, expected %0d", hint_malformed_seen, hint_malformed_expect));
        check((seen_hint_in_copy != 0) && (seen_hint_after_cutoff != 0), $sformatf(
              "%0d hints without a window stored during a copy and %0d after a cutoff",
              seen_hint_in_copy, seen_hint_after_cutoff));
        $display(
            "tb_ingress: reached %0d entries, %0d unlinks, %0d rotations, %0d advances, %0d advances after a removed head, %0d stale, %0d in-flight subtractions, %0d poll links, %0d ONU mismatches, %0d abandons, %0d empty walks, %0d latched hints, %0d hints meeting a copy word and %0d a bank swap, %0d hints without a window stored during a copy and %0d after a cutoff, %0d idle and %0d asleep cycles, %0d poll sweep cycles without a visit",
            seen_entries, seen_unlinks, seen_rotations, seen_advances, seen_head_removed,
            seen_stale, seen_subtract, seen_polls, seen_mismatch, seen_abandon, seen_empty,
            seen_hints, seen_hint_copy, seen_hint_swap, seen_hint_in_copy, seen_hint_after_cutoff,
            seen_idle, seen_asleep,
            seen_sweep_idle.sum());
        check(seen_cut_rises != 0, "no cut applied rose");
        $display("tb_ingress: cut applied rose %0d times", seen_cut_rises);
        check(ecc_done, "SECDED checks did not finish");
        passed += ecc_passed;
        failed += ecc_failed;
        check(hints_done, "hint window checks did not finish");
        passed += hints_passed;
        failed += hints_failed;
        $display("tb_ingress: %0d passed, %0d failed", passed, failed);
        if (failed != 0) begin
          $fatal(1, "tb_ingress: %0d checks failed", failed);
        end
        $finish;
      end
    end
  end

  // ===========================================================================
  // Directed case: bank swap at a frame start
  // ===========================================================================

  // The frame start of the swap port comes during its freeze with reports
  // ahead of it, the swap follows while the solver's busy is still high, and
  // the port's SLA copy waits behind another port's copy and has gaps, as
  // datapath reads give. A cutoff comes during the copy. No word may leave
  // the FIFO and no poll link may be made before the last copy word, so
  // every word and poll link takes the new ONU, and the walk follows the
  // words and the sweep that came before the cutoff. The case runs from the
  // main process, one step per cycle, so every input keeps a single driver.
  localparam int SWAP_PORT = 1;
  localparam int OTHER_PORT = 2;
  localparam int SWAP_COUNT = 5;
  localparam int AHEAD_WORDS = 4;
  localparam int AFTER_WORDS = 20;
  localparam int LONG_GAP = 40;
  localparam int CUTOFF_WORD = 60;
  localparam int WALK_LIMIT = 2000;

  typedef enum int {
    STEP_RESET,
    STEP_INIT,
    STEP_OLD_COPY,
    STEP_CUTOFF,
    STEP_WALK_START,
    STEP_WALK_EMPTY,
    STEP_AHEAD,
    STEP_FRAME_START,
    STEP_SWAP,
    STEP_RELEASE,
    STEP_OTHER_COPY,
    STEP_SWAP_COPY,
    STEP_FIRST_WALK,
    STEP_DRAIN,
    STEP_CHECK,
    STEP_FINAL_WALK_START,
    STEP_FINAL_WALK,
    STEP_END
  } step_e;

  step_e       step;
  bit          walk_waits_copy;
  int          seen_walk_wait;
  int          step_wait;
  int          copy_index;
  int          tick_count;
  int          frame_start_tick;
  int          cutoff_tick;
  int          first_walk_end_tick;
  int          walk_start_tick;
  int          pop_ticks           [$];
  int          link_ticks          [$];
  int          copy_first_tick;
  int          copy_last_tick;
  bit          ready_at_copy_end;
  event_t      accepted_words      [$];
  int          accepted_ticks      [$];
  report_t     report_queue        [$];
  int          activation_queue    [$];
  expect_t     directed_entries    [$];
  bit          directed_due_valid  [int];
  int          directed_due_alloc  [int];
  int          old_onu             [ALLOCS];
  int          new_onu             [ALLOCS];
  bit          new_enable          [ALLOCS];
  bit          new_assured         [ALLOCS];
  port_cfg_t   saved_cfg;
  int          sweep_links;

  function automatic void send_bank_word(int port, int alloc, int onu);
    sla_copy_valid     <= 1'b1;
    sla_copy_port      <= PORT_W'(port);
    sla_copy_alloc     <= ALLOC_W'(alloc);
    sla_copy_reporting <= 1'b0;
    sla_copy_onu       <= ONU_W'(onu);
  endfunction

  // Model of the case up to the walk of the cutoff during the copy, in the
  // order of section 7.5 with every word and the sweep after the copy, and
  // the checks of the link and FIFO timing
  task automatic directed_model_first();
    int before_cutoff;

    for (int index = 0; index < ALLOCS; index++) begin
      copy_enable[SWAP_PORT][index]  = new_enable[index];
      copy_assured[SWAP_PORT][index] = new_assured[index];
      copy_onu[SWAP_PORT][index]     = new_onu[index];
    end
    foreach (accepted_words[index]) begin
      if (accepted_ticks[index] < frame_start_tick) begin
        apply_event(SWAP_PORT, accepted_words[index]);
      end
    end
    sweep_links = seen_polls;
    apply_event(SWAP_PORT, '{kind: EVENT_SWEEP, alloc: 0, occupancy: 0, tag: 0,
                             stamp: SWAP_COUNT, reserved: 0});
    sweep_links = seen_polls - sweep_links;
    before_cutoff = 0;
    foreach (accepted_words[index]) begin
      if (accepted_ticks[index] < cutoff_tick) begin
        before_cutoff++;
        if (accepted_ticks[index] >= frame_start_tick) begin
          apply_event(SWAP_PORT, accepted_words[index]);
        end
      end
    end

    check(link_ticks.size() == sweep_links,
          $sformatf("directed: %0d poll links, expected %0d", link_ticks.size(), sweep_links));
    check(!ready_at_copy_end, "directed: report ready high at the end of the copy");
    check(pop_ticks.size() == before_cutoff, $sformatf(
          "directed: %0d words applied before the walk, %0d accepted before the cutoff",
          pop_ticks.size(), before_cutoff));
    check((pop_ticks.size() > AHEAD_WORDS) && (pop_ticks[0] == copy_last_tick + 1)
            && (pop_ticks[AHEAD_WORDS-1] == copy_last_tick + AHEAD_WORDS),
          $sformatf("directed: first words applied from cycle %0d, last copy word in cycle %0d",
                    (pop_ticks.size() != 0) ? pop_ticks[0] : -1, copy_last_tick));
    if ((link_ticks.size() != 0) && (pop_ticks.size() > AHEAD_WORDS)) begin
      check(link_ticks[0] == pop_ticks[AHEAD_WORDS-1] + 2, $sformatf(
            "directed: first poll link in cycle %0d, last word ahead of it applied in cycle %0d",
            link_ticks[0], pop_ticks[AHEAD_WORDS-1]));
      for (int index = AHEAD_WORDS; index < pop_ticks.size(); index++) begin
        check(pop_ticks[index] > link_ticks[link_ticks.size()-1], $sformatf(
              "directed: word %0d behind the sweep applied in cycle %0d, before the sweep ended",
              index, pop_ticks[index]));
      end
    end
  endtask

  // Words held by the freeze of the cutoff during the copy
  task automatic directed_model_rest();
    check(accepted_words.size() == AHEAD_WORDS + AFTER_WORDS + 1,
          $sformatf("directed: %0d words accepted", accepted_words.size()));
    check(pop_ticks.size() == accepted_words.size(), $sformatf(
          "directed: %0d words applied, %0d accepted", pop_ticks.size(), accepted_words.size()));
    foreach (accepted_words[index]) begin
      if (accepted_ticks[index] >= cutoff_tick) begin
        apply_event(SWAP_PORT, accepted_words[index]);
        check((index >= pop_ticks.size()) || (pop_ticks[index] > first_walk_end_tick), $sformatf(
              "directed: word %0d from after the cutoff applied in cycle %0d, walk ended in cycle %0d",
              index, (index < pop_ticks.size()) ? pop_ticks[index] : -1, first_walk_end_tick));
      end
    end
  endtask

  // Expected walk of everything linked
  function automatic void directed_walk_expect();
    expect_t entry;
    cut_count[SWAP_PORT] = SWAP_COUNT;
    walk_expect.delete();
    for (int r = 0; r < ring[SWAP_PORT].size(); r++) begin
      int onu;
      onu = ring[SWAP_PORT][r];
      for (int i = 0; i < onu_list[SWAP_PORT][onu].size(); i++) begin
        int alloc;
        alloc           = onu_list[SWAP_PORT][onu][i];
        entry.alloc     = alloc;
        entry.onu       = onu;
        entry.onu_first = (i == 0);
        entry.onu_last  = (i == onu_list[SWAP_PORT][onu].size() - 1);
        entry.last      = entry.onu_last && (r == ring[SWAP_PORT].size() - 1);
        entry.demand    = is_stale(SWAP_PORT, alloc) ? 0 : demand[SWAP_PORT][alloc];
        entry.poll      = poll[SWAP_PORT][alloc];
        walk_expect.push_back(entry);
      end
    end
  endfunction

  task automatic directed_walk_check(input string name, input int polls);
    int poll_entries;
    poll_entries = 0;
    foreach (walk_expect[index]) begin
      if (index < directed_entries.size()) begin
        check(directed_entries[index] == walk_expect[index], $sformatf(
              "directed %s walk %0d: alloc %0d onu %0d poll %0d demand %0d, expected %0d %0d %0d %0d",
              name, index, directed_entries[index].alloc, directed_entries[index].onu,
              directed_entries[index].poll, directed_entries[index].demand,
              walk_expect[index].alloc, walk_expect[index].onu, walk_expect[index].poll,
              walk_expect[index].demand));
        if (directed_entries[index].poll != 0) begin
          poll_entries++;
          check(directed_entries[index].onu == new_onu[directed_entries[index].alloc],
                $sformatf("directed: allocation %0d polled under ONU %0d, new ONU %0d",
                          directed_entries[index].alloc, directed_entries[index].onu,
                          new_onu[directed_entries[index].alloc]));
        end
      end
    end
    check(directed_entries.size() == walk_expect.size(), $sformatf(
          "directed %s walk: %0d entries, expected %0d", name, directed_entries.size(),
          walk_expect.size()));
    check(poll_entries == polls, $sformatf(
          "directed %s walk: %0d polled entries, expected %0d", name, poll_entries, polls));
    $display("tb_ingress: directed swap, %s walk: %0d entries, %0d polled", name,
             directed_entries.size(), poll_entries);
    directed_entries.delete();
  endtask

  // One cycle of the directed case
  task automatic directed_cycle();
    tick_count++;

    // What the unit did in the cycle that ended
    if (dut.g_port[SWAP_PORT].u_port.fifo_pop) begin
      pop_ticks.push_back(tick_count);
    end
    if (dut.g_port[SWAP_PORT].u_port.sweep_link) begin
      link_ticks.push_back(tick_count);
    end
    if (sla_copy_valid && (sla_copy_port == SWAP_PORT) && (step > STEP_OLD_COPY)) begin
      if (sla_copy_alloc == 0) begin
        copy_first_tick = tick_count;
      end
      if (sla_copy_alloc == ALLOC_W'(ALLOCS - 1)) begin
        copy_last_tick    = tick_count;
        ready_at_copy_end = report_ready[SWAP_PORT];
      end
    end

    // Report and activation streams of the swap port
    if (report_valid[SWAP_PORT] && report_ready[SWAP_PORT]) begin
      accepted_words.push_back('{kind: EVENT_REPORT, alloc: report_data[SWAP_PORT].alloc,
                                 occupancy: report_data[SWAP_PORT].occupancy,
                                 tag: report_data[SWAP_PORT].rx_tag, stamp: count[SWAP_PORT],
                                 reserved: 0});
      accepted_ticks.push_back(tick_count);
    end
    if (activate_valid && activate_ready) begin
      accepted_words.push_back('{kind: EVENT_ACTIVATION, alloc: activate_alloc, occupancy: 0,
                                 tag: 0, stamp: count[SWAP_PORT], reserved: 0});
      accepted_ticks.push_back(tick_count);
    end
    if (!report_valid[SWAP_PORT] || report_ready[SWAP_PORT]) begin
      report_valid[SWAP_PORT] <= (report_queue.size() != 0);
      if (report_queue.size() != 0) begin
        report_data[SWAP_PORT] <= report_queue.pop_front();
      end
    end
    if (!activate_valid || activate_ready) begin
      activate_valid <= (activation_queue.size() != 0) && (report_queue.size() == 0)
                        && !report_valid[SWAP_PORT];
      activate_port  <= PORT_W'(SWAP_PORT);
      if ((activation_queue.size() != 0) && (report_queue.size() == 0)
          && !report_valid[SWAP_PORT]) begin
        activate_alloc <= ALLOC_W'(activation_queue.pop_front());
      end
    end

    // Walk entries and their decisions, LATENCY cycles later
    if (walk_valid) begin
      directed_entries.push_back('{alloc: walk_entry.alloc, onu: walk_entry.onu,
                                   onu_first: walk_entry.onu_first,
                                   onu_last: walk_entry.onu_last, last: walk_entry.last,
                                   demand: walk_entry.demand, poll: walk_entry.poll});
      directed_due_valid[tick_count+LATENCY] = 1;
      directed_due_alloc[tick_count+LATENCY] = walk_entry.alloc;
    end
    decision_valid <= directed_due_valid.exists(tick_count + 1);
    decision       <= '0;
    if (directed_due_valid.exists(tick_count + 1)) begin
      decision.alloc <= ALLOC_W'(directed_due_alloc[tick_count+1]);
      directed_due_valid.delete(tick_count + 1);
    end

    // Pulses last one cycle
    bank_swap      <= '0;
    sla_copy_valid <= 1'b0;
    forced_start   <= '0;
    forced_cutoff  <= '0;
    walk_start     <= 1'b0;
    if (step_wait > 0) begin
      step_wait--;
      return;
    end

    case (step)
      STEP_RESET: begin
        busy            <= '0;
        report_valid    <= '0;
        report_data     <= '0;
        hint_valid      <= 1'b0;
        activate_valid  <= 1'b0;
        lc_copy_valid   <= 1'b0;
        writeback_valid <= 1'b0;
        rotation_valid  <= 1'b0;
        hint_read_valid <= 1'b0;
        host_read_valid <= 1'b0;
        alloc_enable    <= '0;
        alloc_assured   <= '0;
        model_reset();
        if (tick_count >= 4) begin
          rst_n <= 1'b1;
          step = STEP_INIT;
        end
      end

      // Old bank: every allocation enabled, ONU a mod ONUS. The new bank
      // moves every allocation to another ONU, disables allocation 17, which
      // is due, and sets the assured bit of allocation 2, which is then due
      // in every frame.
      STEP_INIT: begin
        if (init_done) begin
          bank_swap[SWAP_PORT]    <= 1'b1;
          alloc_enable[SWAP_PORT] <= '1;
          copy_index = 0;
          step_wait  = 3;
          saved_cfg                             = port_cfg[SWAP_PORT];
          port_cfg[SWAP_PORT]                   = '0;
          port_cfg[SWAP_PORT].enable            = 1'b1;
          port_cfg[SWAP_PORT].poll_log2         = 4'd2;
          port_cfg[SWAP_PORT].assured_poll_log2 = 4'd0;
          port_cfg[SWAP_PORT].stale_frames      = 8'd3;
          for (int alloc = 0; alloc < ALLOCS; alloc++) begin
            old_onu[alloc]     = alloc % ONUS;
            new_onu[alloc]     = (alloc + 1 + alloc / ONUS) % ONUS;
            new_enable[alloc]  = (alloc != 17);
            new_assured[alloc] = (alloc == 2);
          end
          count[SWAP_PORT] <= SWAP_COUNT - 1;
          step = STEP_OLD_COPY;
        end
      end
      STEP_OLD_COPY: begin
        send_bank_word(SWAP_PORT, copy_index, old_onu[copy_index]);
        copy_index++;
        if (copy_index == ALLOCS) begin
          step_wait = 10;
          step      = STEP_CUTOFF;
        end
      end

      // Cutoff on an empty ring, so the walk ends at once and the solver's
      // busy stays high past the next frame start
      STEP_CUTOFF: begin
        forced_cutoff[SWAP_PORT] <= 1'b1;
        busy[SWAP_PORT]          <= 1'b1;
        step_wait = 3;
        step      = STEP_WALK_START;
      end
      STEP_WALK_START: begin
        walk_start      <= 1'b1;
        walk_start_port <= PORT_W'(SWAP_PORT);
        step = STEP_WALK_EMPTY;
      end

      // Reports held by the freeze, ahead of the frame start: two link, one
      // has no demand and one links a due allocation before the sweep
      STEP_WALK_EMPTY: begin
        if (walk_empty) begin
          report_queue.push_back('{alloc: 9'd3, reserved: 3'd0, rx_tag: 4'd0, occupancy: 24'd100});
          report_queue.push_back('{alloc: 9'd7, reserved: 3'd0, rx_tag: 4'd0, occupancy: 24'd0});
          report_queue.push_back('{alloc: 9'd13, reserved: 3'd0, rx_tag: 4'd0, occupancy: 24'd200});
          report_queue.push_back('{alloc: 9'd10, reserved: 3'd0, rx_tag: 4'd0, occupancy: 24'd300});
          step = STEP_AHEAD;
        end
      end
      STEP_AHEAD: begin
        if ((report_queue.size() == 0) && !report_valid[SWAP_PORT]) begin
          step_wait = 5;
          step      = STEP_FRAME_START;
        end
      end

      // Frame start during the freeze, and from it on a stream of reports
      // that fills the FIFO
      STEP_FRAME_START: begin
        for (int word = 0; word < AFTER_WORDS; word++) begin
          report_queue.push_back('{alloc: 9'((word * 7 + 2) % ALLOCS), reserved: 3'd0,
                                   rx_tag: 4'd0,
                                   occupancy: 24'(((word % 5) == 4) ? 0 : 100 + word)});
        end
        activation_queue.push_back(6);
        forced_start[SWAP_PORT] <= 1'b1;
        count[SWAP_PORT]        <= SWAP_COUNT;
        frame_start_tick = tick_count + 1;
        step             = STEP_SWAP;
      end

      // Swap of this port and of another, whose copy goes first
      STEP_SWAP: begin
        bank_swap[SWAP_PORT]  <= 1'b1;
        bank_swap[OTHER_PORT] <= 1'b1;
        for (int alloc = 0; alloc < ALLOCS; alloc++) begin
          alloc_enable[SWAP_PORT][alloc]  <= new_enable[alloc];
          alloc_assured[SWAP_PORT][alloc] <= new_assured[alloc];
        end
        step = STEP_RELEASE;
      end

      // The freeze ends before this port's copy starts
      STEP_RELEASE: begin
        busy[SWAP_PORT] <= 1'b0;
        copy_index = 0;
        step_wait  = 2;
        step       = STEP_OTHER_COPY;
      end
      STEP_OTHER_COPY: begin
        send_bank_word(OTHER_PORT, copy_index, copy_index % ONUS);
        copy_index++;
        if (copy_index == ALLOCS) begin
          copy_index = 0;
          step_wait  = 2;
          step       = STEP_SWAP_COPY;
        end
      end

      // Datapath reads delay the words that follow
      STEP_SWAP_COPY: begin
        send_bank_word(SWAP_PORT, copy_index, new_onu[copy_index]);
        if (copy_index == CUTOFF_WORD) begin
          forced_cutoff[SWAP_PORT] <= 1'b1;
          busy[SWAP_PORT]          <= 1'b1;
          cutoff_tick = tick_count + 1;
        end
        if (copy_index == CUTOFF_WORD + 3) begin
          walk_start      <= 1'b1;
          walk_start_port <= PORT_W'(SWAP_PORT);
          walk_start_tick = tick_count + 1;
        end
        if ((copy_index == 40) || (copy_index == CUTOFF_WORD + 20)) begin
          step_wait = LONG_GAP;
        end else if ((copy_index % 23) == 7) begin
          step_wait = 1;
        end
        copy_index++;
        if (copy_index == ALLOCS) begin
          step = STEP_FIRST_WALK;
        end
      end

      // Walk of the cutoff during the copy, after the copy, the words ahead
      // of the frame start, the sweep and the words before the cutoff
      STEP_FIRST_WALK: begin
        if (((directed_entries.size() != 0) && (directed_entries[$].last != 0)
             && (directed_due_valid.size() == 0) && !decision_valid)
            || (tick_count > walk_start_tick + WALK_LIMIT)) begin
          check(tick_count <= walk_start_tick + WALK_LIMIT, "directed: watchdog in the first walk");
          check(seen_walk_wait >= LONG_GAP, $sformatf(
                "directed: %0d idle cycles of the walk request waiting for the copy",
                seen_walk_wait));
          first_walk_end_tick = tick_count;
          directed_model_first();
          directed_walk_expect();
          directed_walk_check("first", sweep_links);
          busy[SWAP_PORT] <= 1'b0;
          step = STEP_DRAIN;
        end
      end

      // The words held by the freeze
      STEP_DRAIN: begin
        if ((report_queue.size() == 0) && !report_valid[SWAP_PORT]
            && (activation_queue.size() == 0) && !activate_valid
            && !dut.g_port[SWAP_PORT].u_port.fifo_valid
            && !dut.g_port[SWAP_PORT].u_port.sweep_running) begin
          step_wait = 10;
          step      = STEP_CHECK;
        end
      end
      STEP_CHECK: begin
        directed_model_rest();
        directed_walk_expect();
        forced_cutoff[SWAP_PORT] <= 1'b1;
        busy[SWAP_PORT]          <= 1'b1;
        step_wait = 3;
        step      = STEP_FINAL_WALK_START;
      end
      STEP_FINAL_WALK_START: begin
        walk_start      <= 1'b1;
        walk_start_port <= PORT_W'(SWAP_PORT);
        walk_start_tick = tick_count;
        step            = STEP_FINAL_WALK;
      end
      STEP_FINAL_WALK: begin
        if (((directed_entries.size() >= walk_expect.size()) && (directed_due_valid.size() == 0)
             && !decision_valid) || (tick_count > walk_start_tick + WALK_LIMIT)) begin
          check(tick_count <= walk_start_tick + WALK_LIMIT, "directed: watchdog in the final walk");
          directed_walk_check("final", sweep_links);
          busy[SWAP_PORT] <= 1'b0;
          step_wait = 5;
          step      = STEP_END;
        end
      end

      // The random part follows from a reset
      default: begin
        port_cfg[SWAP_PORT] = saved_cfg;
        count[SWAP_PORT]   <= 3 * SWAP_PORT;
        alloc_enable       <= '0;
        alloc_assured      <= '0;
        decision_valid     <= 1'b0;
        report_valid       <= '0;
        activate_valid     <= 1'b0;
        random_start        = cycle;
        directed            = 0;
      end
    endcase
  endtask

  // A walk request that waits for the SLA copy of its port, behind the words
  // and the sweep the copy holds, is no work. The directed case sends the
  // walk start during the copy, and the gaps of the copy after it must be
  // idle.
  always @(posedge clk) begin
    if (!directed || (step != STEP_SWAP_COPY)) begin
      walk_waits_copy <= 1'b0;
    end else begin
      if (walk_start && (walk_start_port == PORT_W'(SWAP_PORT))) begin
        walk_waits_copy <= 1'b1;
      end
      if (walk_waits_copy && !cycle_has_work()) begin
        check(!active, "active while a walk request waits for the SLA copy");
        seen_walk_wait++;
      end
    end
  end

  // Placer read answers come one cycle after the read
  logic hint_check_r;
  int   hint_expect_r;
  always @(posedge clk) begin
    if (hint_check_r && rst_n) begin
      seen_hints += (hint_expect_r != 0);
      check(hint_read_words == WORD_W'(hint_expect_r), $sformatf(
            "latched hint %0d, expected %0d", hint_read_words, hint_expect_r));
    end
    hint_check_r <= hint_read_valid && rst_n && init_done;
    hint_expect_r <= hint_latched[hint_read_port].exists(
        hint_read_alloc
    ) ? hint_latched[hint_read_port][hint_read_alloc] : 0;
  end

  initial begin
    cycle       = 0;
    passed      = 0;
    failed      = 0;
    frames      = 0;
    end_wait    = 0;
    pause       = 0;
    reset_cycle = 150000 + $urandom_range(0, 3000);
    rst_n       = 1'b0;
    directed    = 1;
    for (int port = 0; port < PORTS; port++) begin
      frame_length[port] = FRAME_BASE + 97 * port;
      // Port 3 cuts off while its frame-start sweep is still pending or
      // running, and the solve of port 2 runs over its next frame start
      case (port)
        2:       cutoff_position[port] = frame_length[port] - 70;
        3:       cutoff_position[port] = 6;
        default: cutoff_position[port] = 900 + 211 * port;
      endcase
      position[port]                   = 13 * port;
      count[port]                      = 3 * port;
      port_cfg[port]                   = '0;
      port_cfg[port].enable            = 1'b1;
      port_cfg[port].poll_log2         = 4'($urandom_range(1, 4));
      port_cfg[port].assured_poll_log2 = 4'($urandom_range(0, 1));
      port_cfg[port].stale_frames      = 8'($urandom_range(1, 3));
    end
    step        = STEP_RESET;
  end

endmodule
