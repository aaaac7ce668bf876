// =============================================================================
// tb_traffic_monitor.sv : traffic monitor unit test against a reference model
// =============================================================================

// =============================================================================
// Reference model
// =============================================================================

class estimate_model;

  int unsigned num_ports;
  int unsigned allocs;

  int unsigned estimate  [] [];
  int unsigned snapshot  [] [];
  bit          monitored [] [];
  bit          activation[] [];  // a qualifying event since the last check
  int unsigned errors    [];

  function new(int unsigned num_ports, int unsigned allocs);
    this.num_ports = num_ports;
    this.allocs    = allocs;
    estimate       = new[num_ports];
    snapshot       = new[num_ports];
    monitored      = new[num_ports];
    activation     = new[num_ports];
    errors         = new[num_ports];
    for (int port = 0; port < num_ports; port++) begin
      estimate[port]   = new[allocs];
      snapshot[port]   = new[allocs];
      monitored[port]  = new[allocs];
      activation[port] = new[allocs];
    end
    reset();
  endfunction

  function void reset();
    for (int port = 0; port < num_ports; port++) begin
      errors[port] = 0;
      for (int alloc = 0; alloc < allocs; alloc++) begin
        estimate[port][alloc]   = 0;
        snapshot[port][alloc]   = 0;
        monitored[port][alloc]  = 0;
        activation[port][alloc] = 0;
      end
    end
  endfunction

  // Section 12.2 arithmetic
  static function int unsigned update(int unsigned old_value, int unsigned granted,
                                      int unsigned used);
    bit          full_use;
    int unsigned target;
    int unsigned shift;
    int unsigned step;
    full_use = (used == granted);
    target   = full_use ? 32 * granted : 16 * used;
    shift    = full_use ? 1 : 2;
    if (target > old_value) begin
      step = (target - old_value) >> shift;
      return old_value + step;
    end
    if ((target < old_value) && !full_use) begin
      step = (old_value - target) >> shift;
      return old_value - step;
    end
    return old_value;
  endfunction

  function void usage(int unsigned port, int unsigned alloc, int unsigned granted,
                      int unsigned used);
    if ((granted == 0) || (used > granted) || (alloc >= allocs)) begin
      errors[port]++;
      return;
    end
    if (!monitored[port][alloc]) begin
      return;
    end
    estimate[port][alloc] = update(estimate[port][alloc], granted, used);
    if ((estimate[port][alloc] >> 4) > 0) begin
      activation[port][alloc] = 1;
    end
  endfunction

  function void cutoff(int unsigned port);
    for (int alloc = 0; alloc < allocs; alloc++) begin
      snapshot[port][alloc] = estimate[port][alloc];
    end
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

module tb_traffic_monitor;

  import gdb_pkg::*;

  localparam int unsigned P = 4;
  localparam int unsigned A = 512;
  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned SWEEP_CYCLES = 512;
  localparam int unsigned SETTLE_LIMIT = FIFO_DEPTH + 4;
  localparam int unsigned HOST_LIMIT = 8000;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic                                      clk;
  logic                                      rst_n;
  logic                                      enable;
  logic                                      extra_enable;
  logic                                      active;
  frame_status_t [      P-1:0]               frame_status;
  logic          [      P-1:0]               gather_busy_r;
  logic          [      P-1:0]               cutoff;
  logic          [      P-1:0]               deadline;
  logic          [      P-1:0]               hold;
  logic          [      P-1:0]               settled;
  logic          [      P-1:0]               usage_valid;
  logic          [      P-1:0]               usage_ready;
  logic          [      P-1:0][STREAM_W-1:0] usage_event;
  logic          [      P-1:0]               usage_error;
  logic                                      copy_valid;
  logic          [ PORT_W-1:0]               copy_port;
  logic          [ALLOC_W-1:0]               copy_alloc;
  logic                                      copy_enable;
  logic                                      copy_reporting;
  logic                                      lookup_valid;
  logic          [ PORT_W-1:0]               lookup_port;
  logic          [ALLOC_W-1:0]               lookup_alloc;
  logic          [  OCC_W-1:0]               lookup_estimate;
  logic                                      activate_valid;
  logic                                      activate_ready;
  logic          [ PORT_W-1:0]               activate_port;
  logic          [ALLOC_W-1:0]               activate_alloc;
  logic                                      host_valid;
  logic          [ PORT_W-1:0]               host_port;
  logic          [ALLOC_W-1:0]               host_alloc;
  logic                                      host_done;
  logic          [       63:0]               host_data;
  logic                                      host_error;
  logic                                      scrub_slot;
  logic                                      scrub_start;
  logic                                      lookup_used;
  logic                                      inject_valid;
  logic          [        6:0]               inject_instance;
  logic          [       11:0]               inject_word;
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

  estimate_model                             model;
  int unsigned                               passed;
  int unsigned                               failed;
  int unsigned                               cycle;
  int unsigned                               cycles_since_reset;
  bit                                        traffic_on;
  int unsigned                               traffic_rate;
  int unsigned                               malformed_rate;
  int unsigned                               hot_allocs;
  int unsigned                               activate_rate;
  bit            [      P-1:0]               took;
  int unsigned                               seen_errors        [P];
  int unsigned                               activations_seen;
  bit                                        lookup_check;
  int unsigned                               lookup_expected;
  bit                                        host_check_on;
  int unsigned                               host_expected;
  int unsigned                               host_answer_count;
  int unsigned                               settle_wait        [P];
  int unsigned                               settle_most;
  int unsigned                               full_cycles;
  bit                                        activated          [P] [A];
  logic          [      P-1:0]               held_before;
  bit                                        offer_before;
  bit                                        host_bad_expected;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  assign enable = active || extra_enable;

  always_comb begin
    for (int port = 0; port < P; port++) begin
      frame_status[port]          = '0;
      frame_status[port].cutoff   = cutoff[port];
      frame_status[port].deadline = deadline[port];
      frame_status[port].in_sync  = 1'b1;
    end
  end

  gdb_traffic_monitor u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable),
      .i_sleep             (!enable),
      .o_active            (active),
      .i_frame_status      (frame_status),
      .i_gather_busy       (gather_busy_r | cutoff),
      .o_settled           (settled),
      .i_usage_valid       (usage_valid),
      .o_usage_ready       (usage_ready),
      .i_usage_event       (usage_event),
      .o_usage_error       (usage_error),
      .i_sla_copy_valid    (copy_valid),
      .i_sla_copy_port     (copy_port),
      .i_sla_copy_alloc    (copy_alloc),
      .i_sla_copy_enable   (copy_enable),
      .i_sla_copy_reporting(copy_reporting),
      .i_lookup_valid      (lookup_valid),
      .i_lookup_port       (lookup_port),
      .i_lookup_alloc      (lookup_alloc),
      .o_lookup_estimate   (lookup_estimate),
      .i_lookup_used       (lookup_used),
      .o_activate_valid    (activate_valid),
      .i_activate_ready    (activate_ready),
      .o_activate_port     (activate_port),
      .o_activate_alloc    (activate_alloc),
      .i_host_read_valid   (host_valid),
      .i_host_read_port    (host_port),
      .i_host_read_alloc   (host_alloc),
      .o_host_read_done    (host_done),
      .o_host_read_data    (host_data),
      .o_host_read_error   (host_error),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (2'd0),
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

  // ===========================================================================
  // Scrub slots and error report
  // ===========================================================================

  // Slots come at a fixed interval while slots_on is set. Until the first
  // injection every word is clean, so nothing may be counted or written.
  localparam int unsigned SCRUB_INTERVAL = 61;
  localparam int unsigned ESTIMATE_INSTANCE = 79;

  bit          slots_on;
  bit          injected;
  int unsigned slot_timer;
  bit          manual_slot;
  int unsigned corrected_total;
  int unsigned uncorrectable_total;
  int unsigned scrub_write_total;
  int unsigned inject_done_total;
  int unsigned first_seen;

  always @(posedge clk) begin
    if (!rst_n || !slots_on) slot_timer <= 0;
    else slot_timer <= (slot_timer == SCRUB_INTERVAL - 1) ? 0 : slot_timer + 1;
  end

  assign scrub_slot = manual_slot || (slots_on && (slot_timer >= SCRUB_INTERVAL - 4));

  // Slot starts as the power coordinator sends them, every fourth cycle
  // while slots follow each other
  logic [1:0] slot_cycle;

  always @(posedge clk) begin
    slot_cycle <= scrub_slot ? slot_cycle + 1'b1 : 2'd0;
  end

  assign scrub_start = scrub_slot && (slot_cycle == 2'd0);

  // The solver tells four cycles after a lookup whether it takes the
  // estimate, which it does for an enabled allocation that does not report
  bit         lookup_use = 1'b1;
  logic [3:0] lookup_use_delay;

  always @(posedge clk) begin
    lookup_use_delay <= {lookup_use_delay[2:0], lookup_valid && lookup_use};
  end

  assign lookup_used = lookup_use_delay[3];

  always @(posedge clk) begin
    if (rst_n) begin
      if (!injected) begin
        check(
            ({ecc_corrected, ecc_uncorrectable, ecc_first_valid, scrub_writes, inject_done}
               === '0) && !(host_done && (host_error !== 1'b0)),
            "error, scrub write or host error on clean words");
      end
      corrected_total     <= corrected_total + ecc_corrected;
      uncorrectable_total <= uncorrectable_total + ecc_uncorrectable;
      scrub_write_total   <= scrub_write_total + scrub_writes;
      inject_done_total   <= inject_done_total + inject_done;
      if (ecc_first_valid) first_seen <= {ecc_first_instance, ecc_first_word, ecc_first_lane};
    end
  end

  // One injection in the next slots that take it
  task automatic inject(int unsigned port, int unsigned alloc, int unsigned first,
                        int unsigned second, bit two);
    int unsigned done_before;
    int unsigned slots;
    injected    = 1;
    done_before = inject_done_total;
    slots       = 0;
    @(negedge clk);
    inject_valid    = 1'b1;
    inject_instance = 7'(ESTIMATE_INSTANCE + port);
    inject_word     = 12'(alloc);
    inject_first    = 7'(first);
    inject_second   = 7'(second);
    inject_two      = two;
    while ((inject_done_total == done_before) && (slots < 8)) begin
      manual_slot = 1'b1;
      for (int t = 0; t < 4; t++) begin
        @(posedge clk);
        if (inject_done) begin
          @(negedge clk);
          inject_valid = 1'b0;
        end else begin
          @(negedge clk);
        end
      end
      manual_slot = 1'b0;
      slots++;
    end
    inject_valid = 1'b0;
    check(inject_done_total == done_before + 1, $sformatf(
          "injection into estimate %0d.%0d made once", port, alloc));
    repeat (2) @(negedge clk);
  endtask

  // Counts leave the monitor three cycles after the read data
  task automatic check_counts(int unsigned corrected, int unsigned uncorrectable, string what);
    repeat (3) @(negedge clk);
    check((corrected_total == corrected) && (uncorrectable_total == uncorrectable), $sformatf(
          "%s: %0d corrected and %0d uncorrectable lanes counted, expected %0d and %0d",
          what,
          corrected_total,
          uncorrectable_total,
          corrected,
          uncorrectable
          ));
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_traffic_monitor: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_traffic_monitor: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_traffic_monitor: watchdog expired");
    end
  end

  // ===========================================================================
  // Model and scoreboard, sampled at the rising edge
  // ===========================================================================

  always @(posedge clk) begin
    burst_event_t word;
    if (!rst_n) begin
      model.reset();
      cycles_since_reset = 0;
      took = '0;
      lookup_check = 0;
      offer_before = 0;
      held_before = '0;
      hold = '0;
      for (int port = 0; port < P; port++) begin
        seen_errors[port] = 0;
      end
    end else begin
      cycles_since_reset++;

      // Ready during and after the initialization sweep
      for (int port = 0; port < P; port++) begin
        if (cycles_since_reset <= SWEEP_CYCLES) begin
          if (usage_ready[port]) begin
            check(0, $sformatf("port %0d ready during the sweep", port));
          end
        end
      end

      // Lookup answer of the previous cycle
      if (lookup_check) begin
        check(lookup_estimate == OCC_W'(lookup_expected), $sformatf(
              "lookup gave %0d, model %0d", lookup_estimate, lookup_expected));
        lookup_check = 0;
      end
      if (lookup_valid) begin
        check(settled[lookup_port], "lookup issued before the port settled");
        lookup_check    = 1;
        lookup_expected = model.snapshot[lookup_port][lookup_alloc];
      end

      // Cutoffs take the snapshot before this cycle's events
      for (int port = 0; port < P; port++) begin
        if (cutoff[port]) begin
          model.cutoff(port);
        end
      end

      // Usage events
      for (int port = 0; port < P; port++) begin
        took[port] = usage_valid[port] && usage_ready[port];
        if (usage_valid[port] && !usage_ready[port] && (cycles_since_reset > SWEEP_CYCLES)) begin
          full_cycles++;
        end
        if (took[port]) begin
          word = burst_event_t'(usage_event[port]);
          model.usage(port, word.alloc, word.value_a, word.value_b);
        end
        if (usage_error[port]) begin
          seen_errors[port]++;
        end
      end

      // Activations. An offer is made only for a port that was outside the
      // hold from its cutoff through its deadline in the cycle before, and
      // may then wait through a freeze. The solver's busy plays no part.
      if (activate_valid && !offer_before) begin
        check(!held_before[activate_port], $sformatf(
              "activation of port %0d offered while it is held", activate_port));
      end
      offer_before = activate_valid && !activate_ready;
      held_before  = cutoff | hold;
      hold         = (hold | cutoff) & ~deadline;
      if (activate_valid && activate_ready) begin
        activations_seen++;
        activated[activate_port][activate_alloc] = 1;
        check(model.activation[activate_port][activate_alloc], $sformatf(
              "activation of %0d.%0d without a qualifying event", activate_port, activate_alloc));
      end

      // Host answers
      if (host_done) begin
        host_answer_count++;
        if (host_bad_expected) begin
          check(host_error && (host_data == '0), $sformatf(
                "host read %0d.%0d of a bad estimate gave %h, error %0b",
                host_port,
                host_alloc,
                host_data,
                host_error
                ));
        end else if (host_done && injected) begin
          check(!host_error, "host read error on a readable estimate");
        end
        if (host_check_on) begin
          check(host_data[23:0] == 24'(host_expected), $sformatf(
                "host read %0d.%0d gave %0d, model %0d",
                host_port,
                host_alloc,
                host_data[23:0],
                host_expected
                ));
          check(host_data[63:32] == 32'(host_expected >> 4), "host word 1 is not E / 16");
          check(host_data[31:24] == '0, "host word 0 has bits above the estimate");
        end
      end

      // Configuration copy
      if (copy_valid) begin
        model.monitored[copy_port][copy_alloc] = copy_enable && !copy_reporting;
      end
    end
  end

  // ===========================================================================
  // Usage sources, one per port
  // ===========================================================================

  function automatic logic [STREAM_W-1:0] make_event(int unsigned port);
    burst_event_t word;
    int unsigned  granted;
    int unsigned  used;
    int unsigned  pick;
    word = '0;
    word.kind = EVENT_USAGE;
    word.onu = ONU_W'($urandom_range(0, 127));
    word.alloc =
        ALLOC_W'((hot_allocs != 0) ? $urandom_range(0, hot_allocs - 1) : $urandom_range(0, A - 1));
    pick = $urandom_range(0, 99);
    granted = (pick < 10) ?
        $urandom_range(1, 3) : (pick < 20) ? $urandom_range(60000, 65535) : $urandom_range(1, 400);
    pick = $urandom_range(0, 99);
    used = (pick < 45) ? granted : $urandom_range(0, granted);
    if ($urandom_range(0, 99) < malformed_rate) begin
      if ($urandom_range(0, 1) == 0) begin
        granted = 0;
        used    = $urandom_range(0, 5);
      end else begin
        used = granted + $urandom_range(1, 1000);
      end
    end
    word.value_a = WORD_W'(granted);
    word.value_b = 24'(used);
    return word;
  endfunction

  for (genvar port = 0; port < P; port++) begin : g_source
    initial begin
      usage_valid[port] = 1'b0;
      usage_event[port] = '0;
      forever begin
        @(negedge clk);
        if (!rst_n) begin
          usage_valid[port] = 1'b0;
        end else if (!usage_valid[port] || took[port]) begin
          if (traffic_on && ($urandom_range(0, 99) < traffic_rate)) begin
            usage_valid[port] = 1'b1;
            usage_event[port] = make_event(port);
          end else begin
            usage_valid[port] = 1'b0;
          end
        end
      end
    end
  end

  // Ingress readiness for activations
  initial begin
    activate_ready = 1'b0;
    forever begin
      @(negedge clk);
      activate_ready = ($urandom_range(0, 99) < activate_rate);
    end
  end

  // Extra enables, which must do no harm
  initial begin
    extra_enable = 1'b0;
    forever begin
      @(negedge clk);
      extra_enable = ($urandom_range(0, 99) < 10);
    end
  end

  // ===========================================================================
  // Solver and ingress freeze
  // ===========================================================================

  // Cutoff of a set of ports, then their solves one after another
  task automatic run_solve(logic [P-1:0] ports, int unsigned lookups);
    @(negedge clk);
    cutoff        = ports;
    gather_busy_r = gather_busy_r | ports;
    @(negedge clk);
    cutoff = '0;
    for (int port = 0; port < P; port++) begin
      if (ports[port]) begin
        settle_wait[port] = 1;
        while (!settled[port]) begin
          @(negedge clk);
          settle_wait[port]++;
        end
        settle_most = (settle_wait[port] > settle_most) ? settle_wait[port] : settle_most;
        if (settle_wait[port] > SETTLE_LIMIT) begin
          check(0, $sformatf("port %0d settled %0d cycles after its cutoff", port, settle_wait[port]
                ));
        end
        for (int index = 0; index < lookups; index++) begin
          lookup_valid = 1'b1;
          lookup_port  = PORT_W'(port);
          lookup_alloc = ALLOC_W'((index < hot_allocs) ? index : $urandom_range(0, A - 1));
          @(negedge clk);
          lookup_valid = 1'b0;
          if ($urandom_range(0, 3) == 0) begin
            @(negedge clk);
          end
        end
        repeat (($urandom_range(0, 3) == 0) ? $urandom_range(0, 300) : 0) @(negedge clk);

        // The deadline mostly follows the Gather phase, and sometimes comes
        // first, when a solve abandoned in Gather walks on past it
        if ($urandom_range(0, 3) == 0) begin
          pulse_deadline(port);
          repeat ($urandom_range(0, 40)) @(negedge clk);
          gather_busy_r[port] = 1'b0;
        end else begin
          gather_busy_r[port] = 1'b0;
          repeat ($urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 500)) @(negedge clk);
          pulse_deadline(port);
        end
      end
    end
  endtask

  task automatic pulse_deadline(int unsigned port);
    deadline[port] = 1'b1;
    @(negedge clk);
    deadline[port] = 1'b0;
  endtask

  // ===========================================================================
  // Host reads
  // ===========================================================================

  task automatic host_read(int unsigned port, int unsigned alloc, bit compare);
    int unsigned waited;
    @(negedge clk);
    host_valid    = 1'b1;
    host_port     = PORT_W'(port);
    host_alloc    = ALLOC_W'(alloc);
    host_check_on = compare;
    host_expected = model.estimate[port][alloc];
    waited        = 0;
    @(posedge clk);
    while (!host_done) begin
      waited++;
      if (waited > HOST_LIMIT) begin
        check(0, "host read not answered in time");
        break;
      end
      @(posedge clk);
    end
    @(negedge clk);
    host_valid    = 1'b0;
    host_check_on = 0;
  endtask

  // ===========================================================================
  // Release at the deadline
  // ===========================================================================

  task automatic send_usage(int unsigned port, int unsigned alloc);
    burst_event_t word;
    word         = '0;
    word.kind    = EVENT_USAGE;
    word.alloc   = ALLOC_W'(alloc);
    word.value_a = 16'd400;
    word.value_b = 24'd400;
    @(negedge clk);
    usage_valid[port] = 1'b1;
    usage_event[port] = word;
    @(posedge clk);
    while (!took[port]) @(posedge clk);
    @(negedge clk);
    usage_valid[port] = 1'b0;
  endtask

  // Marks of a port held through its cutoff are offered two cycles after its
  // deadline, while its solve is still busy. With in_gather the Gather phase
  // of an abandoned solve also runs past the deadline, and the marks come
  // from before the cutoff, held back by an ingress that takes no offer, so
  // allocation 0 is taken in the hold and allocation 1 waits. Otherwise both
  // are marked after the Gather phase, during the write-back.
  task automatic late_release(int unsigned port, bit in_gather);
    int unsigned waited;
    bit          offered;
    drain();
    if (in_gather) begin
      activate_rate = 0;
      @(negedge clk);
      send_usage(port, 0);
      send_usage(port, 1);
      repeat (20) @(negedge clk);
      check(activate_valid && (activate_port == PORT_W'(port)),
            "an offer waits for the ingress before the cutoff");
    end
    @(negedge clk);
    cutoff        = P'(1) << port;
    gather_busy_r = cutoff;
    @(negedge clk);
    cutoff        = '0;
    activate_rate = 100;
    waited        = 0;
    while (!settled[port] && (waited < SETTLE_LIMIT)) begin
      @(negedge clk);
      waited++;
    end
    if (!in_gather) begin
      gather_busy_r[port] = 1'b0;
      send_usage(port, 0);
      send_usage(port, 1);
    end
    repeat (40) @(negedge clk);
    check(!activate_valid, $sformatf("port %0d offered in its hold", port));

    // Deadline sampled at the next rising edge, offer two edges later
    pulse_deadline(port);
    check(!activate_valid, "offer in the cycle after the deadline");
    @(negedge clk);
    offered = activate_valid && (activate_port == PORT_W'(port));
    check(offered && (activate_alloc == ALLOC_W'(in_gather)), $sformatf(
          "port %0d: no offer two cycles after the deadline", port));
    // The ingress takes every offer at once here, so the next follows
    if (!in_gather) begin
      @(negedge clk);
      check(activate_valid && (activate_alloc == ALLOC_W'(1)), $sformatf(
            "port %0d: allocation 1 not offered next", port));
    end
    repeat (50) @(negedge clk);
    gather_busy_r = '0;
    drain();
    check_activations();
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic load_copy(int unsigned monitored_percent);
    for (int port = 0; port < P; port++) begin
      for (int alloc = 0; alloc < A; alloc++) begin
        @(negedge clk);
        copy_valid     = 1'b1;
        copy_port      = PORT_W'(port);
        copy_alloc     = ALLOC_W'(alloc);
        copy_enable    = ($urandom_range(0, 99) < monitored_percent) || (alloc < 2);
        copy_reporting = (alloc >= 2) && ($urandom_range(0, 9) == 0);
      end
    end
    @(negedge clk);
    copy_valid = 1'b0;
  endtask

  task automatic drain();
    int unsigned idle_cycles;
    traffic_on    = 0;
    activate_rate = 100;
    idle_cycles   = 0;
    while (idle_cycles < 40) begin
      @(negedge clk);
      idle_cycles = (active || (usage_valid != '0)) ? 0 : idle_cycles + 1;
    end
  endtask

  // Every allocation with a qualifying event got an activation since the
  // last check.
  task automatic check_activations();
    int unsigned missing;
    missing = 0;
    for (int port = 0; port < P; port++) begin
      for (int alloc = 0; alloc < A; alloc++) begin
        if (model.activation[port][alloc] && !activated[port][alloc]) begin
          missing++;
        end
        model.activation[port][alloc] = 0;
        activated[port][alloc]        = 0;
      end
    end
    check(missing == 0, $sformatf("%0d qualifying allocations got no activation", missing));
  endtask

  task automatic compare_all(int unsigned allocs);
    for (int port = 0; port < P; port++) begin
      for (int alloc = 0; alloc < allocs; alloc++) begin
        host_read(port, alloc, 1);
      end
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic random_phase(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      logic [P-1:0] ports;
      traffic_on    = 1;
      traffic_rate  = $urandom_range(20, 100);
      activate_rate = $urandom_range(10, 100);
      repeat ($urandom_range(50, 400)) @(negedge clk);
      ports = P'($urandom_range(1, (1 << P) - 1));
      run_solve(ports, $urandom_range(8, 40));
    end
  endtask

  initial begin
    model               = new(P, A);
    passed              = 0;
    failed              = 0;
    cycle               = 0;
    rst_n               = 1'b0;
    traffic_on          = 0;
    traffic_rate        = 50;
    malformed_rate      = 0;
    hot_allocs          = 0;
    activate_rate       = 100;
    cutoff              = '0;
    deadline            = '0;
    gather_busy_r       = '0;
    copy_valid          = 1'b0;
    copy_port           = '0;
    copy_alloc          = '0;
    copy_enable         = 1'b0;
    copy_reporting      = 1'b0;
    lookup_valid        = 1'b0;
    lookup_port         = '0;
    lookup_alloc        = '0;
    host_valid          = 1'b0;
    host_port           = '0;
    host_alloc          = '0;
    host_check_on       = 0;
    activations_seen    = 0;
    host_answer_count   = 0;
    host_bad_expected   = 0;
    slots_on            = 0;
    injected            = 0;
    manual_slot         = 1'b0;
    inject_valid        = 1'b0;
    inject_instance     = '0;
    inject_word         = '0;
    inject_first        = '0;
    inject_second       = '0;
    inject_two          = 1'b0;
    corrected_total     = 0;
    uncorrectable_total = 0;
    scrub_write_total   = 0;
    inject_done_total   = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // An event offered in the first cycle after the sweep
    hot_allocs = 4;
    traffic_on = 1;
    traffic_rate = 100;
    while (cycles_since_reset < SWEEP_CYCLES) @(negedge clk);
    @(posedge clk);
    check(usage_ready == '1, "ready in the first cycle after the sweep");
    drain();

    // Monitored bits for every allocation
    slots_on = 1;
    load_copy(80);

    // Section 12.2 example on port 0, allocation 0
    check_activations();
    begin
      burst_event_t word;
      word = '0;
      word.kind = EVENT_USAGE;
      word.alloc = '0;
      word.value_a = 16'd8;
      word.value_b = 24'd8;
      for (int step = 0; step < 3; step++) begin
        if (step == 2) begin
          word.value_a = 16'd12;
          word.value_b = 24'd2;
        end
        @(negedge clk);
        usage_valid[0] = 1'b1;
        usage_event[0] = word;
        @(posedge clk);
        while (!took[0]) @(posedge clk);
        @(negedge clk);
        usage_valid[0] = 1'b0;
      end
    end
    drain();
    host_read(0, 0, 1);
    check(model.estimate[0][0] == 152, "model follows the example of section 12.2");

    // Random traffic, hot allocations for hazards
    hot_allocs     = 6;
    malformed_rate = 5;
    random_phase(25);
    drain();
    compare_all(6);
    check_activations();

    // Wide allocation range, long holds
    hot_allocs = 0;
    random_phase(25);
    drain();
    for (int index = 0; index < 60; index++) begin
      host_read($urandom_range(0, P - 1), $urandom_range(0, A - 1), 1);
    end
    check_activations();

    // A cutoff that finds the FIFO full, right after a long hold
    hot_allocs   = 5;
    traffic_on   = 1;
    traffic_rate = 100;
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      cutoff        = 4'b0001 << (round % P);
      gather_busy_r = cutoff;
      @(negedge clk);
      cutoff = '0;
      repeat (150) @(negedge clk);
      gather_busy_r = '0;
      pulse_deadline(round % P);
      run_solve(4'b0001 << (round % P), 10);
    end
    check(settle_most >= FIFO_DEPTH, "a cutoff found the FIFO full");
    drain();
    compare_all(5);
    check_activations();

    // Release while the solve is still busy after the deadline
    hot_allocs = 0;
    for (int port = 0; port < P; port++) begin
      late_release(port, port[0]);
    end

    // Host reads under traffic, checked only for the answer bound
    hot_allocs   = 8;
    traffic_on   = 1;
    traffic_rate = 100;
    for (int index = 0; index < 40; index++) begin
      host_read($urandom_range(0, P - 1), $urandom_range(0, A - 1), 0);
    end
    drain();

    // Reset in mid-traffic, then everything reads zero again
    hot_allocs   = 8;
    traffic_on   = 1;
    traffic_rate = 100;
    repeat (300) @(negedge clk);
    cutoff        = 4'b0010;
    gather_busy_r = 4'b0010;
    @(negedge clk);
    cutoff = '0;
    repeat (200) @(negedge clk);
    do_reset(3);
    cutoff        = '0;
    deadline      = '0;
    gather_busy_r = '0;
    lookup_valid  = 1'b0;
    host_valid    = 1'b0;
    traffic_on    = 1;
    while (cycles_since_reset < SWEEP_CYCLES + 20) @(negedge clk);
    drain();
    compare_all(8);
    load_copy(70);
    random_phase(10);
    drain();
    compare_all(8);

    // Uncorrectable and corrected estimates, made by injection
    slots_on = 0;
    drain();
    send_usage(1, 1);
    send_usage(2, 1);
    drain();
    corrected_total     = 0;
    uncorrectable_total = 0;
    scrub_write_total   = 0;

    // A host read of a bad estimate ends with the error and reads 0
    inject(1, 1, 3, 17, 1);
    check_counts(0, 0, "injection counts nothing");
    host_bad_expected = 1;
    host_read(1, 1, 0);
    host_bad_expected = 0;
    check_counts(0, 1, "host read of a bad estimate");
    check(first_seen == {7'(ESTIMATE_INSTANCE + 1), 12'd1, 2'd0}, "first error names 80, word 1");

    // An event takes a bad estimate as 0 and writes its new estimate whole
    model.estimate[1][1] = 0;
    send_usage(1, 1);
    drain();
    check_counts(0, 2, "event read of a bad estimate");
    host_read(1, 1, 1);
    check(model.estimate[1][1] == estimate_model::update(0, 400, 400),
          "event on a bad estimate starts from 0");
    check_counts(0, 2, "rewritten estimate reads clean");

    // Two events of one allocation back to back: the first reads the bad
    // estimate as 0, and the second takes the first's estimate through the
    // pass-on, so its RAM read counts nothing
    inject(1, 1, 4, 27, 1);
    @(negedge clk);
    cutoff        = 4'b0010;
    gather_busy_r = 4'b0010;
    @(negedge clk);
    cutoff = '0;
    model.estimate[1][1] = 0;
    send_usage(1, 1);
    send_usage(1, 1);
    repeat (4) @(negedge clk);
    gather_busy_r = '0;
    pulse_deadline(1);
    drain();
    check_counts(0, 3, "second event served by the pass-on");
    host_read(1, 1, 1);
    check(model.estimate[1][1] == estimate_model::update(
          estimate_model::update(0, 400, 400), 400, 400), "two events on a bad estimate");

    // The solver's lookup of a bad estimate gives 0
    inject(1, 1, 25, 29, 1);
    @(negedge clk);
    cutoff        = 4'b0010;
    gather_busy_r = 4'b0010;
    @(negedge clk);
    cutoff = '0;
    while (!settled[1]) @(negedge clk);
    model.snapshot[1][1] = 0;
    lookup_valid = 1'b1;
    lookup_port = PORT_W'(1);
    lookup_alloc = ALLOC_W'(1);
    @(negedge clk);
    lookup_valid = 1'b0;
    repeat (2) @(negedge clk);
    gather_busy_r = '0;
    pulse_deadline(1);
    check_counts(0, 4, "solver lookup of a bad estimate");

    // A lookup whose estimate the solver does not take counts nothing
    @(negedge clk);
    cutoff        = 4'b0010;
    gather_busy_r = 4'b0010;
    @(negedge clk);
    cutoff = '0;
    while (!settled[1]) @(negedge clk);
    model.snapshot[1][1] = 0;
    lookup_use = 1'b0;
    lookup_valid = 1'b1;
    lookup_port = PORT_W'(1);
    lookup_alloc = ALLOC_W'(1);
    @(negedge clk);
    lookup_valid = 1'b0;
    repeat (5) @(negedge clk);
    lookup_use    = 1'b1;
    gather_busy_r = '0;
    pulse_deadline(1);
    check_counts(0, 4, "lookup of a bad estimate for a reporting allocation");

    // One flip is corrected on every read, and a scrub pass writes it back
    inject(2, 1, 9, 0, 0);
    host_read(2, 1, 1);
    host_read(2, 1, 1);
    check_counts(2, 4, "host reads of a corrected estimate");
    scrub_write_total = 0;
    manual_slot = 1'b1;
    repeat (4 * A) @(negedge clk);
    manual_slot = 1'b0;
    repeat (4) @(negedge clk);
    check_counts(3, 5, "one scrub pass of every estimate RAM");
    check(scrub_write_total == 1, $sformatf(
          "one scrub pass writes %0d words, expected 1", scrub_write_total));
    host_read(2, 1, 1);
    host_bad_expected = 1;
    host_read(1, 1, 0);
    host_bad_expected = 0;
    check_counts(3, 6, "scrubbed estimate reads clean, bad one stays");

    // Events of another allocation just ahead of an event on the bad
    // estimate serve none of its read, so that read counts its error
    @(negedge clk);
    cutoff        = 4'b0010;
    gather_busy_r = 4'b0010;
    @(negedge clk);
    cutoff = '0;
    model.estimate[1][1] = 0;
    send_usage(1, 0);
    send_usage(1, 0);
    send_usage(1, 1);
    repeat (4) @(negedge clk);
    gather_busy_r = '0;
    pulse_deadline(1);
    drain();
    check_counts(3, 7, "event read of a bad estimate behind other allocations");
    host_read(1, 0, 1);
    host_read(1, 1, 1);
    check_counts(3, 7, "estimates behind other allocations read clean");

    check(model.errors[0] + model.errors[1] + model.errors[2] + model.errors[3] > 0,
          "malformed events were offered");
    for (int port = 0; port < P; port++) begin
      check(seen_errors[port] == model.errors[port], $sformatf(
            "port %0d counted %0d malformed events, model %0d",
            port,
            seen_errors[port],
            model.errors[port]
            ));
    end
    check(activations_seen > 0, "activations were sent");
    check(full_cycles > 0, "a usage FIFO filled up");
    $display("tb_traffic_monitor: %0d activations, longest settle %0d cycles, %0d full cycles",
             activations_seen, settle_most, full_cycles);

    $display("tb_traffic_monitor: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_traffic_monitor: failures");
    end
    $finish;
  end

endmodule
