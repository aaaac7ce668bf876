// =============================================================================
// tb_credit.sv : credit engine against a token bucket model
// =============================================================================

module tb_credit;

  import gdb_pkg::*;

  localparam int unsigned PORTS = 4;
  // Deep enough that the credit RAMs are macros with check bits
  localparam int unsigned ALLOCS = 128;
  localparam int unsigned SCRUB_INTERVAL = 53;
  localparam int unsigned INIT_CYCLES = 2 * GRANTS_PER_LIST;
  localparam int unsigned DEFAULT_CYCLES = 60000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned LATENCY = 3;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle_limit;
  int unsigned reset_cycle;
  bit          ecc_finished;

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
        $display("tb_credit: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  frame_status_t [  PORTS-1:0] frame_status;
  logic                        lookup_valid;
  logic          [ PORT_W-1:0] lookup_port;
  logic          [ALLOC_W-1:0] lookup_alloc;
  logic                        entitle_valid;
  logic          [ PORT_W-1:0] entitle_port;
  logic          [ALLOC_W-1:0] entitle_alloc;
  entitlement_t                entitle;
  logic                        debit_valid;
  logic                        debit_ready;
  logic          [ PORT_W-1:0] debit_port;
  debit_t                      debit;
  logic                        sla_read;
  logic          [ PORT_W-1:0] sla_read_port;
  logic          [ALLOC_W-1:0] sla_read_alloc;
  sla_entry_t                  sla_read_entry;
  logic                        host_read_valid;
  logic          [ PORT_W-1:0] host_read_port;
  logic          [ALLOC_W-1:0] host_read_alloc;
  logic                        host_read_word;
  logic                        host_read_done;
  logic          [       31:0] host_read_data;
  logic                        active;
  logic                        init_done;
  logic                        enable;
  logic                        sleep_credit;
  logic                        entitle_bad;
  logic                        host_read_error;
  logic                        scrub_slot;
  logic                        scrub_start;
  logic                        inject_done;
  logic          [        4:0] ecc_corrected;
  logic          [        4:0] ecc_uncorrectable;
  logic                        ecc_first_valid;
  logic          [        6:0] ecc_first_instance;
  logic          [       11:0] ecc_first_word;
  logic          [        1:0] ecc_first_lane;
  logic          [        4:0] scrub_writes;

  gdb_credit_engine #(
      .PORTS      (PORTS),
      .ALLOCS     (ALLOCS),
      .INIT_CYCLES(INIT_CYCLES)
  ) dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable),
      .i_sleep_credit      (sleep_credit),
      .i_frame_status      (frame_status),
      .i_lookup_valid      (lookup_valid),
      .i_lookup_port       (lookup_port),
      .i_lookup_alloc      (lookup_alloc),
      .o_entitle_valid     (entitle_valid),
      .o_entitle_port      (entitle_port),
      .o_entitle_alloc     (entitle_alloc),
      .o_entitle           (entitle),
      .o_entitle_bad       (entitle_bad),
      .i_debit_valid       (debit_valid),
      .o_debit_ready       (debit_ready),
      .i_debit_port        (debit_port),
      .i_debit             (debit),
      .o_sla_read          (sla_read),
      .o_sla_read_port     (sla_read_port),
      .o_sla_read_alloc    (sla_read_alloc),
      .i_sla_read_entry    (sla_read_entry),
      .i_sla_read_bad      (1'b0),
      .i_host_read_valid   (host_read_valid),
      .i_host_read_port    (host_read_port),
      .i_host_read_alloc   (host_read_alloc),
      .i_host_read_word    (host_read_word),
      .o_host_read_done    (host_read_done),
      .o_host_read_data    (host_read_data),
      .o_host_read_error   (host_read_error),
      .o_active            (active),
      .o_init_done         (init_done),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (1'b0),
      .i_inject_instance   ('0),
      .i_inject_word       ('0),
      .i_inject_lane       ('0),
      .i_inject_first      ('0),
      .i_inject_second     ('0),
      .i_inject_two        (1'b0),
      .o_inject_done       (inject_done),
      .o_ecc_corrected     (ecc_corrected),
      .o_ecc_uncorrectable (ecc_uncorrectable),
      .o_ecc_first_valid   (ecc_first_valid),
      .o_ecc_first_instance(ecc_first_instance),
      .o_ecc_first_word    (ecc_first_word),
      .o_ecc_first_lane    (ecc_first_lane),
      .o_scrub_writes      (scrub_writes)
  );

  // Scrub slots in random traffic find only clean words, so they write
  // nothing and count nothing
  int unsigned slot_timer;

  always @(posedge clk) begin
    if (!rst_n || !init_done) begin
      slot_timer <= 0;
    end else begin
      slot_timer <= (slot_timer == SCRUB_INTERVAL - 1) ? 0 : slot_timer + 1;
    end
  end

  assign scrub_slot  = init_done && (slot_timer >= SCRUB_INTERVAL - 4);
  assign scrub_start = init_done && (slot_timer == SCRUB_INTERVAL - 4);

  // Scrub reads made and slots skipped for another access, seen inside the
  // engine, so the random traffic is known to meet the scrub
  int unsigned scrub_reads;
  int unsigned scrub_skips;

  for (genvar port = 0; port < PORTS; port++) begin : g_scrub_seen
    always @(posedge clk) begin
      if (rst_n && scrub_start) begin
        if (dut.g_port[port].scrub_read) scrub_reads++;
        else scrub_skips++;
      end
    end
  end

  // ===========================================================================
  // Power coordinator
  // ===========================================================================

  // The engine is enabled during the sweep, while it is active and while a
  // solve keeps the solver enabled. The credit RAMs sleep whenever it is not.
  logic        solver_enabled;
  int unsigned sweep_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_count    <= 0;
      solver_enabled <= 1'b0;
    end else begin
      if (sweep_count < INIT_CYCLES) begin
        sweep_count <= sweep_count + 1;
      end
      if ($urandom_range(0, 99) < 2) begin
        solver_enabled <= !solver_enabled;
      end
    end
  end

  always_comb begin
    enable       = !rst_n || (sweep_count < INIT_CYCLES) || active || solver_enabled;
    sleep_credit = !enable;
  end

  // ===========================================================================
  // SLA table, answered two cycles after each read
  // ===========================================================================

  sla_entry_t table_entry[PORTS][ALLOCS];

  function automatic sla_entry_t random_sla();
    sla_entry_t entry;
    entry             = '0;
    entry.enable      = ($urandom_range(0, 99) < 85);
    entry.reporting   = $urandom_range(0, 1);
    entry.tier        = 2'($urandom_range(0, 2));
    entry.onu         = ONU_W'($urandom_range(0, 127));
    entry.weight      = WEIGHT_W'($urandom_range(1, 255));
    entry.fixed_words = WORD_W'($urandom_range(0, 500));
    entry.ce_words    = 16'($urandom_range(0, 900));
    entry.ce_circuits = 8'($urandom_range(0, 3));
    case ($urandom_range(
        0, 3
    ))
      0: begin
        entry.assured_rate = '0;
      end
      1: begin
        entry.assured_rate = RATE_W'($urandom_range(0, 65535));
      end
      default: begin
        entry.assured_rate = RATE_W'($urandom_range(1, 400));
      end
    endcase
    entry.peak_rate =
        RATE_W'(($urandom_range(0, 9) == 0) ? $urandom_range(0, 65535) : $urandom_range(0, 2000));
    entry.assured_depth =
        DEPTH_W'(($urandom_range(0, 9) == 0) ? 20'hfffff : $urandom_range(0, 20000));
    entry.peak_depth = DEPTH_W'(($urandom_range(0, 9) == 0) ? 20'hfffff : $urandom_range(0, 60000));
    return entry;
  endfunction

  sla_entry_t sla_delay;

  always @(posedge clk) begin
    sla_delay      <= sla_read ? table_entry[sla_read_port][sla_read_alloc] : 'x;
    sla_read_entry <= sla_delay;
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  int         seen_refill_capped;
  int         seen_debit_waits;
  int         seen_fresh;
  int         seen_long;
  int         seen_partial;
  bit         used               [PORTS] [ALLOCS];
  int         stamp              [PORTS] [ALLOCS];
  longint     assured_tokens     [PORTS] [ALLOCS];
  longint     peak_tokens        [PORTS] [ALLOCS];
  int         frame              [PORTS];

  // Expected answers by cycle
  bit         answer_valid       [int];
  int         answer_port        [int];
  int         answer_alloc       [int];
  sla_entry_t answer_sla         [int];
  longint     answer_assured     [int];
  longint     answer_peak        [int];

  // Operations in flight per allocation, by the cycle they were taken
  int         last_taken         [PORTS] [ALLOCS];

  function automatic void model_reset();
    for (int port = 0; port < PORTS; port++) begin
      for (int alloc = 0; alloc < ALLOCS; alloc++) begin
        used[port][alloc]           = 0;
        stamp[port][alloc]          = 0;
        assured_tokens[port][alloc] = 0;
        peak_tokens[port][alloc]    = 0;
        last_taken[port][alloc]     = -100;
      end
      frame[port] = 0;
    end
    answer_valid.delete();
  endfunction

  function automatic longint refill(longint tokens, int rate, int elapsed, int depth);
    longint sum;
    sum = tokens + longint'(rate) * longint'(elapsed);
    return (sum > depth) ? depth : sum;
  endfunction

  function automatic void model_lookup(int port, int alloc, int when);
    sla_entry_t entry;
    int         elapsed;
    longint     assured;
    longint     peak;
    entry = table_entry[port][alloc];
    if (!used[port][alloc]) begin
      assured = entry.assured_depth;
      peak    = entry.peak_depth;
    end else begin
      elapsed = (frame[port] - stamp[port][alloc]) & 16'hffff;
      seen_long += (elapsed >= 1000);
      assured =
          refill(assured_tokens[port][alloc], entry.assured_rate, elapsed, entry.assured_depth);
      peak = refill(peak_tokens[port][alloc], entry.peak_rate, elapsed, entry.peak_depth);
      seen_partial += (assured < entry.assured_depth) && (assured > assured_tokens[port][alloc]);
    end
    answer_valid[when]   = 1;
    answer_port[when]    = port;
    answer_alloc[when]   = alloc;
    answer_sla[when]     = entry;
    answer_assured[when] = assured;
    answer_peak[when]    = peak;
    if (entry.enable) begin
      used[port][alloc]           = 1;
      stamp[port][alloc]          = frame[port];
      assured_tokens[port][alloc] = assured;
      peak_tokens[port][alloc]    = peak;
    end else begin
      used[port][alloc]           = 0;
      stamp[port][alloc]          = 0;
      assured_tokens[port][alloc] = 0;
      peak_tokens[port][alloc]    = 0;
    end
  endfunction

  function automatic void model_debit(int port, int alloc, int assured, int peak);
    if (used[port][alloc]) begin
      assured_tokens[port][alloc] = (assured_tokens[port][alloc] > assured) ?
                                    assured_tokens[port][alloc] - assured : 0;
      peak_tokens[port][alloc]    = (peak_tokens[port][alloc] > peak) ?
                                    peak_tokens[port][alloc] - peak : 0;
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int          count         [  PORTS];
  int          host_port_r;
  int          host_alloc_r;

  // Activity: requests taken in the last three cycles, and the outputs seen
  // in a cycle with the enable low
  bit          taken_history [LATENCY];
  bit          was_disabled;
  logic [63:0] held_outputs;
  int          seen_idle;
  int          seen_disabled;
  bit          traffic_on;

  logic        cutoff        [  PORTS];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      frame_status[port]        = '0;
      frame_status[port].cutoff = cutoff[port];
      frame_status[port].count  = 16'(count[port]);
    end
  end

  always @(posedge clk) begin
    int port;
    int alloc;
    int tries;
    bit host_hold;
    logic [63:0] expected_data;

    cycle <= cycle + 1;
    if ((cycle < 4) || ((cycle >= reset_cycle) && (cycle < reset_cycle + 2))) begin
      rst_n <= 1'b0;
      was_disabled  = 0;
      taken_history = '{default: 0};
      lookup_valid    <= 1'b0;
      debit_valid     <= 1'b0;
      host_read_valid <= 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        cutoff[p] <= 1'b0;
      end
      model_reset();
    end else begin
      rst_n <= 1'b1;

      if (rst_n && !init_done) begin
        check(!debit_ready, "debit ready during the initialization sweep");
      end

      // Active in the sweep, for a request or strobe taken, for the three
      // cycles of each operation in flight and while a host read waits. A
      // host read's error count leaves three cycles after it is taken.
      if (rst_n) begin
        bit expected_active;
        bit taken;
        taken = lookup_valid || (debit_valid && debit_ready) || (dut.host_take != '0);
        expected_active = !init_done || taken || host_read_valid;
        for (port = 0; port < PORTS; port++) begin
          expected_active |= frame_status[port].cutoff;
        end
        expected_active |= scrub_slot;
        check(
            ({ecc_corrected, ecc_uncorrectable, ecc_first_valid, scrub_writes, inject_done} === '0)
              && !(entitle_valid && (entitle_bad !== 1'b0))
              && !(host_read_done && (host_read_error !== 1'b0)),
            "error, scrub write or bad flag on clean words");
        for (int stage = 0; stage < LATENCY; stage++) begin
          expected_active |= taken_history[stage];
        end
        check(active == expected_active, $sformatf(
              "active %0b, expected %0b", active, expected_active));
        seen_idle += !expected_active && !enable;
        for (int stage = LATENCY - 1; stage > 0; stage--) begin
          taken_history[stage] = taken_history[stage-1];
        end
        taken_history[0] = taken;

        // Nothing moves while the enable is low
        if (was_disabled) begin
          check(
              ({entitle_port, entitle_alloc, entitle.assured_tokens, host_read_data}
                 === held_outputs[PORT_W+ALLOC_W+DEPTH_W+31:0]) && !entitle_valid
                && !host_read_done,
              "outputs changed while the enable was low");
          seen_disabled++;
        end
        was_disabled = !enable;
        held_outputs = 64'({entitle_port, entitle_alloc, entitle.assured_tokens, host_read_data});
      end

      // Cutoffs set the frame being scheduled
      for (port = 0; port < PORTS; port++) begin
        if (frame_status[port].cutoff) begin
          frame[port] = (count[port] + 1) & 16'hffff;
        end
      end

      // Answers exactly LATENCY cycles after the request
      if (answer_valid.exists(cycle)) begin
        check(
            entitle_valid && (entitle_port == answer_port[cycle])
              && (entitle_alloc == answer_alloc[cycle])
              && (entitle.sla == answer_sla[cycle])
              && (entitle.assured_tokens == answer_assured[cycle])
              && (entitle.peak_tokens == answer_peak[cycle]),
            $sformatf(
            "answer port %0d alloc %0d tokens %0d %0d, expected %0d %0d %0d %0d",
            entitle_port,
            entitle_alloc,
            entitle.assured_tokens,
            entitle.peak_tokens,
            answer_port[cycle],
            answer_alloc[cycle],
            answer_assured[cycle],
            answer_peak[cycle]
            ));
        seen_refill_capped += (answer_assured[cycle] == answer_sla[cycle].assured_depth);
        answer_valid.delete(cycle);
      end else begin
        check(!entitle_valid, "answer without a lookup");
      end

      // Requests taken in this cycle
      if (lookup_valid) begin
        seen_fresh += !used[lookup_port][lookup_alloc];
        model_lookup(lookup_port, lookup_alloc, cycle + LATENCY);
        last_taken[lookup_port][lookup_alloc] = cycle;
      end
      if (debit_valid && debit_ready) begin
        model_debit(debit_port, debit.alloc, debit.assured_words, debit.peak_words);
        last_taken[debit_port][debit.alloc] = cycle;
        debit_valid <= 1'b0;
      end else if (debit_valid) begin
        seen_debit_waits++;
      end

      // Host reads of the stored entry, of an allocation left alone meanwhile
      if (host_read_valid && host_read_done) begin
        expected_data = {
          12'(stamp[host_port_r][host_alloc_r]),
          20'(peak_tokens[host_port_r][host_alloc_r]),
          used[host_port_r][host_alloc_r],
          11'd0,
          20'(assured_tokens[host_port_r][host_alloc_r])
        };
        check(host_read_data == (host_read_word ? expected_data[63:32] : expected_data[31:0]),
              $sformatf(
              "host read %0d %0d: %h, expected %h",
              host_port_r,
              host_alloc_r,
              host_read_data,
              expected_data
              ));
        host_read_valid <= 1'b0;
      end else if (!host_read_valid && init_done && ($urandom_range(0, 99) < 3)) begin
        host_port_r  = $urandom_range(0, PORTS - 1);
        host_alloc_r = $urandom_range(0, ALLOCS - 1);
      end
      if (!host_read_valid && init_done && (last_taken[host_port_r][host_alloc_r] + 4 < int'(cycle))
          && !(debit_valid && (debit_port == host_port_r) && (debit.alloc == host_alloc_r))
          && ($urandom_range(
              0, 99
          ) < 5)) begin
        host_read_valid <= 1'b1;
        host_read_port  <= PORT_W'(host_port_r);
        host_read_alloc <= ALLOC_W'(host_alloc_r);
        host_read_word  <= $urandom_range(0, 1);
        host_hold = 1;
      end else begin
        host_hold = host_read_valid && !host_read_done;
      end

      // Frame counts, with the odd long gap to reach large elapsed counts
      for (port = 0; port < PORTS; port++) begin
        cutoff[port] <= 1'b0;
        if ($urandom_range(0, 999) < 4) begin
          case ($urandom_range(
              0, 9
          ))
            0: count[port] <= (count[port] + $urandom_range(60000, 65535)) & 16'hffff;
            1: count[port] <= (count[port] + $urandom_range(100, 3000)) & 16'hffff;
            default: count[port] <= (count[port] + $urandom_range(1, 3)) & 16'hffff;
          endcase
          cutoff[port] <= 1'b1;
        end
      end

      // Occasional table changes, as a commit would make them
      if ($urandom_range(0, 99) < 2) begin
        port  = $urandom_range(0, PORTS - 1);
        alloc = $urandom_range(0, ALLOCS - 1);
        if (last_taken[port][alloc] + 2 < int'(cycle)) begin
          table_entry[port][alloc] = random_sla();
        end
      end

      // Lookups: never an allocation taken in the last three cycles
      lookup_valid <= 1'b0;
      // Traffic comes in bursts, so the engine also sees idle stretches
      if ($urandom_range(0, 99) < 1) begin
        traffic_on = !traffic_on;
      end

      if (init_done && traffic_on && ($urandom_range(0, 99) < 70)) begin
        tries = 0;
        do begin
          port  = $urandom_range(0, PORTS - 1);
          alloc = $urandom_range(0, ALLOCS - 1);
          tries++;
        end while ((last_taken[port][alloc] + 3 >= int'(cycle)) && (tries < 8));
        if ((last_taken[port][alloc] + 3 < int'(cycle))
            && !(debit_valid && (debit_port == port) && (debit.alloc == alloc))
            && !(host_hold && (host_port_r == port) && (host_alloc_r == alloc))) begin
          lookup_valid <= 1'b1;
          lookup_port  <= PORT_W'(port);
          lookup_alloc <= ALLOC_W'(alloc);
        end
      end

      // Debits, often of an allocation just looked up, so they must wait
      if (!debit_valid || debit_ready) begin
        if (init_done && traffic_on && ($urandom_range(0, 99) < 50)) begin
          if (lookup_valid && ($urandom_range(0, 1) == 0)) begin
            port  = lookup_port;
            alloc = lookup_alloc;
          end else begin
            port  = $urandom_range(0, PORTS - 1);
            alloc = $urandom_range(0, ALLOCS - 1);
          end
          debit_valid <= !(host_hold && (host_port_r == port) && (host_alloc_r == alloc));
          debit_port <= PORT_W'(port);
          debit.alloc <= ALLOC_W'(alloc);
          debit.assured_words <= DEPTH_W'($urandom_range(0, 3000));
          debit.peak_words <= DEPTH_W'(($urandom_range(
              0, 9
          ) == 0) ? 20'hfffff : $urandom_range(
              0, 6000
          ));
        end
      end

      if ((cycle >= cycle_limit) && ecc_finished) begin
        check((scrub_reads > 100) && (scrub_skips > 10), $sformatf(
              "random traffic made %0d scrub reads and %0d skipped slots", scrub_reads, scrub_skips
              ));
        $display("tb_credit: %0d scrub reads and %0d skipped slots in random traffic", scrub_reads,
                 scrub_skips);
        $display(
            "tb_credit: reached %0d capped and %0d partial refills, %0d debit waits, %0d fresh lookups, %0d elapsed counts of 1000 or more, %0d idle and %0d disabled cycles",
            seen_refill_capped, seen_partial, seen_debit_waits, seen_fresh, seen_long, seen_idle,
            seen_disabled);
        $display("tb_credit: %0d passed, %0d failed", passed, failed);
        if (failed != 0) begin
          $fatal(1, "tb_credit: %0d checks failed", failed);
        end
        $finish;
      end
    end
  end

  // ===========================================================================
  // Error correction, directed on a second engine
  // ===========================================================================

  // Errors are made with the injection command in scrub slots, and every
  // expected value follows the credit and error correction sections of the
  // specification.
  localparam int unsigned CREDIT_INSTANCE = 75;

  frame_status_t [  PORTS-1:0] e_frame_status;
  logic                        e_lookup_valid;
  logic          [ PORT_W-1:0] e_lookup_port;
  logic          [ALLOC_W-1:0] e_lookup_alloc;
  logic                        e_entitle_valid;
  logic          [ PORT_W-1:0] e_entitle_port;
  logic          [ALLOC_W-1:0] e_entitle_alloc;
  entitlement_t                e_entitle;
  logic                        e_entitle_bad;
  logic                        e_debit_valid;
  logic                        e_debit_ready;
  logic          [ PORT_W-1:0] e_debit_port;
  debit_t                      e_debit;
  logic                        e_sla_read;
  logic          [ PORT_W-1:0] e_sla_read_port;
  logic          [ALLOC_W-1:0] e_sla_read_alloc;
  sla_entry_t                  e_sla_entry;
  logic                        e_sla_bad;
  logic                        e_host_valid;
  logic          [ PORT_W-1:0] e_host_port;
  logic          [ALLOC_W-1:0] e_host_alloc;
  logic                        e_host_word;
  logic                        e_host_done;
  logic          [       31:0] e_host_data;
  logic                        e_host_error;
  logic                        e_active;
  logic                        e_init_done;
  logic                        e_scrub_slot;
  logic                        e_scrub_start;
  logic          [        1:0] e_slot_cycle;
  logic                        e_inject_valid;
  logic          [        6:0] e_inject_instance;
  logic          [       11:0] e_inject_word;
  logic          [        6:0] e_inject_first;
  logic          [        6:0] e_inject_second;
  logic                        e_inject_two;
  logic                        e_inject_done;
  logic          [        4:0] e_corrected;
  logic          [        4:0] e_uncorrectable;
  logic                        e_first_valid;
  logic          [        6:0] e_first_instance;
  logic          [       11:0] e_first_word;
  logic          [        1:0] e_first_lane;
  logic          [        4:0] e_scrub_writes;
  logic                        e_rst_n;

  gdb_credit_engine #(
      .PORTS      (PORTS),
      .ALLOCS     (ALLOCS),
      .INIT_CYCLES(ALLOCS)
  ) ecc_dut (
      .i_clk               (clk),
      .i_rst_n             (e_rst_n),
      .i_enable            (1'b1),
      .i_sleep_credit      (1'b0),
      .i_frame_status      (e_frame_status),
      .i_lookup_valid      (e_lookup_valid),
      .i_lookup_port       (e_lookup_port),
      .i_lookup_alloc      (e_lookup_alloc),
      .o_entitle_valid     (e_entitle_valid),
      .o_entitle_port      (e_entitle_port),
      .o_entitle_alloc     (e_entitle_alloc),
      .o_entitle           (e_entitle),
      .o_entitle_bad       (e_entitle_bad),
      .i_debit_valid       (e_debit_valid),
      .o_debit_ready       (e_debit_ready),
      .i_debit_port        (e_debit_port),
      .i_debit             (e_debit),
      .o_sla_read          (e_sla_read),
      .o_sla_read_port     (e_sla_read_port),
      .o_sla_read_alloc    (e_sla_read_alloc),
      .i_sla_read_entry    (e_sla_entry),
      .i_sla_read_bad      (e_sla_bad),
      .i_host_read_valid   (e_host_valid),
      .i_host_read_port    (e_host_port),
      .i_host_read_alloc   (e_host_alloc),
      .i_host_read_word    (e_host_word),
      .o_host_read_done    (e_host_done),
      .o_host_read_data    (e_host_data),
      .o_host_read_error   (e_host_error),
      .o_active            (e_active),
      .o_init_done         (e_init_done),
      .i_scrub_slot        (e_scrub_slot),
      .i_scrub_start       (e_scrub_start),
      .i_inject_valid      (e_inject_valid),
      .i_inject_instance   (e_inject_instance),
      .i_inject_word       (e_inject_word),
      .i_inject_lane       (2'd0),
      .i_inject_first      (e_inject_first),
      .i_inject_second     (e_inject_second),
      .i_inject_two        (e_inject_two),
      .o_inject_done       (e_inject_done),
      .o_ecc_corrected     (e_corrected),
      .o_ecc_uncorrectable (e_uncorrectable),
      .o_ecc_first_valid   (e_first_valid),
      .o_ecc_first_instance(e_first_instance),
      .o_ecc_first_word    (e_first_word),
      .o_ecc_first_lane    (e_first_lane),
      .o_scrub_writes      (e_scrub_writes)
  );

  // Slot starts as the power coordinator sends them, every fourth cycle
  // while slots follow each other
  always @(posedge clk) begin
    e_slot_cycle <= e_scrub_slot ? e_slot_cycle + 1'b1 : 2'd0;
  end

  assign e_scrub_start = e_scrub_slot && (e_slot_cycle == 2'd0);

  // SLA entries of the second engine, with the bad flag of columns 0 to 4
  sla_entry_t e_table     [PORTS][ALLOCS];
  bit         e_table_bad;
  sla_entry_t e_sla_delay;
  logic       e_bad_delay;

  always @(posedge clk) begin
    e_sla_delay <= e_sla_read ? e_table[e_sla_read_port][e_sla_read_alloc] : 'x;
    e_bad_delay <= e_sla_read && e_table_bad;
    e_sla_entry <= e_sla_delay;
    e_sla_bad   <= e_bad_delay;
  end

  // Every cycle's error report and strobes, by cycle
  int unsigned e_cycle;
  int unsigned e_log_corrected    [int];
  int unsigned e_log_uncorrectable[int];
  int unsigned e_log_scrub_writes [int];
  int unsigned e_log_inject_done  [int];
  int unsigned e_log_first        [int];

  always @(posedge clk) begin
    e_log_corrected[e_cycle] = e_corrected;
    e_log_uncorrectable[e_cycle] = e_uncorrectable;
    e_log_scrub_writes[e_cycle] = e_scrub_writes;
    e_log_inject_done[e_cycle] = e_inject_done;
    e_log_first[e_cycle] = e_first_valid ? {e_first_instance, e_first_word, e_first_lane} : 0;
    e_cycle++;
  end

  // Model of the stored words: flips since the word was last written, and
  // each RAM's scrub address. The expected report of every cycle follows.
  int unsigned e_flips            [PORTS] [ALLOCS];
  int unsigned e_scrub_addr       [PORTS];
  int unsigned e_exp_corrected    [int];
  int unsigned e_exp_uncorrectable[int];
  int unsigned e_exp_scrub_writes [int];
  int unsigned e_exp_inject_done  [int];
  int unsigned e_exp_first        [int];

  function automatic void e_add(ref int unsigned log[int], input int unsigned when,
                                input int unsigned value);
    log[when] = (log.exists(when) ? log[when] : 0) + value;
  endfunction

  // A counted read of word w of port p whose data leave the RAM in cycle c.
  // The engine reports it E_COUNT_DELAY cycles later, once a lookup's SLA
  // lanes are judged.
  localparam int unsigned E_COUNT_DELAY = 2;

  function automatic void e_expect_read(int port, int word, int unsigned data_cycle);
    int unsigned first;
    int unsigned when;
    when = data_cycle + E_COUNT_DELAY;
    if (e_flips[port][word] == 1) e_add(e_exp_corrected, when, 1);
    if (e_flips[port][word] >= 2) begin
      e_add(e_exp_uncorrectable, when, 1);
      first = {7'(CREDIT_INSTANCE + port), 12'(word), 2'd0};
      if (!e_exp_first.exists(when) || (first < e_exp_first[when])) e_exp_first[when] = first;
    end
  endfunction

  // A slot read of every RAM but the one named, which takes an injection
  function automatic void e_expect_slot(int unsigned start, int skip_port = -1);
    for (int p = 0; p < PORTS; p++) begin
      if (p == skip_port) continue;
      e_expect_read(p, e_scrub_addr[p], start + 1);
      if (e_flips[p][e_scrub_addr[p]] == 1) begin
        e_add(e_exp_scrub_writes, start + 2, 1);
        e_flips[p][e_scrub_addr[p]] = 0;
      end
      e_scrub_addr[p] = (e_scrub_addr[p] + 1) % ALLOCS;
    end
  endfunction

  function automatic int unsigned e_total(ref int unsigned log[int]);
    int unsigned sum;
    sum = 0;
    foreach (log[c]) sum += log[c];
    return sum;
  endfunction

  task automatic e_tick();
    @(posedge clk);
    #1;
  endtask

  // Each task gives the cycle in which the engine takes its request
  task automatic e_lookup(int port, int alloc, bit bad, output int unsigned taken);
    e_lookup_valid = 1'b1;
    e_lookup_port  = PORT_W'(port);
    e_lookup_alloc = ALLOC_W'(alloc);
    e_table_bad    = bad;
    taken          = e_cycle;
    // A lookup whose SLA word is bad uses nothing of its credit word
    if (!bad) e_expect_read(port, alloc, taken + 1);
    if (!bad) e_flips[port][alloc] = 0;
    e_tick();
    e_lookup_valid = 1'b0;
    e_table_bad    = 1'b0;
  endtask

  task automatic e_lookup_check(int port, int alloc, bit bad, int assured, int peak, string what);
    int unsigned taken;
    e_lookup(port, alloc, bad, taken);
    while (e_cycle < taken + 3) e_tick();
    check(
        e_entitle_valid && (e_entitle_port == PORT_W'(port))
          && (e_entitle_alloc == ALLOC_W'(alloc)) && (e_entitle_bad == bad)
          && (bad || ((e_entitle.sla == e_table[port][alloc])
                      && (e_entitle.assured_tokens == DEPTH_W'(assured))
                      && (e_entitle.peak_tokens == DEPTH_W'(peak)))),
        $sformatf(
        "%s: answer bad %0b tokens %0d %0d, expected bad %0b tokens %0d %0d",
        what,
        e_entitle_bad,
        e_entitle.assured_tokens,
        e_entitle.peak_tokens,
        bad,
        assured,
        peak
        ));
    e_tick();
  endtask

  task automatic e_debit_take(int port, int alloc, int assured, int peak,
                              output int unsigned taken);
    e_debit_valid = 1'b1;
    e_debit_port = PORT_W'(port);
    e_debit = '0;
    e_debit.alloc = ALLOC_W'(alloc);
    e_debit.assured_words = DEPTH_W'(assured);
    e_debit.peak_words = DEPTH_W'(peak);
    while (!e_debit_ready) e_tick();
    taken = e_cycle;
    e_expect_read(port, alloc, taken + 1);
    e_flips[port][alloc] = 0;
    e_tick();
    e_debit_valid = 1'b0;
    repeat (4) e_tick();
  endtask

  // A host read is taken at once and answered two cycles later
  task automatic e_host_check(int port, int alloc, bit word, logic [31:0] expected, bit error,
                              string what);
    int unsigned taken;
    e_host_valid = 1'b1;
    e_host_port  = PORT_W'(port);
    e_host_alloc = ALLOC_W'(alloc);
    e_host_word  = word;
    taken        = e_cycle;
    e_expect_read(port, alloc, taken + 1);
    while (!e_host_done) e_tick();
    check((e_cycle == taken + 2) && (e_host_data == expected) && (e_host_error == error), $sformatf(
          "%s: host word %0d reads %h error %0b in cycle %0d, expected %h error %0b",
          what,
          word,
          e_host_data,
          e_host_error,
          e_cycle - taken,
          expected,
          error
          ));
    e_tick();
    e_host_valid = 1'b0;
  endtask

  // One injection in the next slot, written in the slot's third cycle,
  // while every other RAM scrubs its word
  task automatic e_inject(int port, int word, int first, int second, bit two);
    int unsigned start;
    e_inject_valid    = 1'b1;
    e_inject_instance = 7'(CREDIT_INSTANCE + port);
    e_inject_word     = 12'(word);
    e_inject_first    = 7'(first);
    e_inject_second   = 7'(second);
    e_inject_two      = two;
    start             = e_cycle;
    e_scrub_slot      = 1'b1;
    e_expect_slot(start, port);
    e_add(e_exp_inject_done, start + 2, 1);
    e_flips[port][word] += two ? 2 : 1;
    for (int t = 0; t < 4; t++) begin
      e_tick();
      if (e_log_inject_done[e_cycle-1] != 0) e_inject_valid = 1'b0;
    end
    e_scrub_slot   = 1'b0;
    e_inject_valid = 1'b0;
    repeat (2) e_tick();
  endtask

  task automatic e_slots(int count, output int unsigned start);
    start = e_cycle;
    for (int k = 0; k < count; k++) e_expect_slot(start + 4 * k);
    e_scrub_slot = 1'b1;
    repeat (4 * count) e_tick();
    e_scrub_slot = 1'b0;
    repeat (2) e_tick();
  endtask

  function automatic logic [63:0] e_words(bit used, int stamp, int assured, int peak);
    return {12'(stamp), 20'(peak), used, 11'd0, 20'(assured)};
  endfunction

  initial begin
    int unsigned taken;
    int unsigned start;
    int unsigned reported;
    int unsigned scrub_words[PORTS];
    logic [63:0] words;
    sla_entry_t entry;

    ecc_finished        = 0;
    e_cycle             = 0;
    e_rst_n             = 1'b0;
    e_frame_status      = '0;
    e_lookup_valid      = 1'b0;
    e_lookup_port       = '0;
    e_lookup_alloc      = '0;
    e_debit_valid       = 1'b0;
    e_debit_port        = '0;
    e_debit             = '0;
    e_host_valid        = 1'b0;
    e_host_port         = '0;
    e_host_alloc        = '0;
    e_host_word         = 1'b0;
    e_scrub_slot        = 1'b0;
    e_inject_valid      = 1'b0;
    e_inject_instance   = '0;
    e_inject_word       = '0;
    e_inject_first      = '0;
    e_inject_second     = '0;
    e_inject_two        = 1'b0;
    e_table_bad         = 1'b0;
    entry               = '0;
    entry.enable        = 1'b1;
    entry.onu           = 7'd9;
    entry.assured_rate  = 16'd10;
    entry.peak_rate     = 16'd20;
    entry.assured_depth = 20'd1000;
    entry.peak_depth    = 20'd3000;
    // Bits of the size column, which the engine neither judges nor uses
    entry.ce_words      = 16'hbeef;
    for (int p = 0; p < PORTS; p++) begin
      e_scrub_addr[p] = 0;
      for (int a = 0; a < ALLOCS; a++) begin
        e_table[p][a] = entry;
        e_flips[p][a] = 0;
      end
    end
    repeat (4) e_tick();
    e_rst_n = 1'b1;
    while (!e_init_done) e_tick();
    repeat (2) e_tick();

    // Clean entry: full buckets, debit, host view
    e_lookup_check(2, 25, 0, 1000, 3000, "first lookup");
    e_debit_take(2, 25, 100, 200, taken);
    words = e_words(1, 0, 900, 2800);
    e_host_check(2, 25, 0, words[31:0], 0, "clean word 0");
    e_host_check(2, 25, 1, words[63:32], 0, "clean word 1");

    // One flip is corrected on every read and counted on each
    e_inject(2, 25, 2, 0, 0);
    e_host_check(2, 25, 1, words[63:32], 0, "one flip");
    e_host_check(2, 25, 0, words[31:0], 0, "one flip read again");

    // A debit of nothing rewrites the word, then two flips: the lookup takes
    // the zero entry, so both buckets are full, and writes its result
    e_debit_take(2, 25, 0, 0, taken);
    e_inject(2, 25, 0, 60, 1);
    e_lookup_check(2, 25, 0, 1000, 3000, "two flips, lookup reads the zero entry");
    words = e_words(1, 0, 1000, 3000);
    e_host_check(2, 25, 0, words[31:0], 0, "lookup rewrote the bad entry");

    // A bad SLA entry: bad flag on the answer, and no credit entry written
    e_debit_take(2, 25, 100, 200, taken);
    e_frame_status[2].count  = 16'd3;
    e_frame_status[2].cutoff = 1'b1;
    e_tick();
    e_frame_status[2].cutoff = 1'b0;
    e_lookup_check(2, 25, 1, 0, 0, "bad SLA entry");
    words = e_words(1, 0, 900, 2800);
    e_host_check(2, 25, 1, words[63:32], 0, "bad SLA entry writes nothing");
    e_host_check(2, 25, 0, words[31:0], 0, "bad SLA entry writes nothing");
    // A credit word with a flip under a bad SLA word is not used, so its
    // lane counts nothing and the flip stays
    e_inject(2, 25, 5, 0, 0);
    e_lookup_check(2, 25, 1, 0, 0, "bad SLA entry over a corrected credit word");
    e_host_check(2, 25, 0, words[31:0], 0, "corrected credit word kept under a bad SLA entry");
    e_lookup_check(2, 25, 0, 940, 2880, "lookup after the bad SLA entry refills 4 frames");
    words = e_words(1, 4, 940, 2880);
    e_host_check(2, 25, 1, words[63:32], 0, "lookup after the bad SLA entry writes");

    // A debit of a bad entry writes the zero entry
    e_inject(2, 25, 7, 33, 1);
    e_debit_take(2, 25, 10, 10, taken);
    e_host_check(2, 25, 0, 32'd0, 0, "debit of a bad entry, word 0");
    e_host_check(2, 25, 1, 32'd0, 0, "debit of a bad entry, word 1");

    // A host read of a bad entry ends with the error and reads 0, and
    // changes nothing
    e_inject(3, 26, 57, 63, 1);
    e_host_check(3, 26, 0, 32'd0, 1, "host read of a bad entry");
    e_host_check(3, 26, 1, 32'd0, 1, "second host read of a bad entry");

    // Scrub: flips just ahead of two scrub addresses are counted in s + 1
    // and written back in s + 2, and read clean afterwards
    scrub_words[0] = (e_scrub_addr[0] + 2) % ALLOCS;
    e_inject(0, scrub_words[0], 40, 0, 0);
    scrub_words[2] = (e_scrub_addr[2] + 3) % ALLOCS;
    e_inject(2, scrub_words[2], 56, 0, 0);
    scrub_words[1] = (e_scrub_addr[1] + 2) % ALLOCS;
    e_inject(1, scrub_words[1], 1, 9, 1);
    e_slots(4, start);
    check(e_exp_scrub_writes.exists(start + 2) && e_exp_scrub_writes.exists(start + 10
          ) && (e_exp_uncorrectable.exists(start + 9 + E_COUNT_DELAY)),
          "model scrubs the flipped words in turn");
    words = e_words(0, 0, 0, 0);
    e_host_check(0, scrub_words[0], 0, words[31:0], 0, "scrubbed word of port 0");
    e_host_check(2, scrub_words[2], 0, words[31:0], 0, "scrubbed word of port 2");
    e_host_check(1, scrub_words[1], 0, 32'd0, 1, "bad word of port 1 is not rewritten");

    // A lookup write that reaches the scrub word in the slot's read cycle:
    // port 1 skips the slot and keeps its address
    e_inject(1, (e_scrub_addr[1] + 2) % ALLOCS, 11, 0, 0);
    e_lookup(1, e_scrub_addr[1], 0, taken);
    e_tick();
    e_tick();
    check(e_cycle == taken + 3, "slot starts when the lookup's write lands");
    start = e_cycle;
    e_expect_slot(start, 1);
    e_scrub_slot = 1'b1;
    repeat (4) e_tick();
    e_slots(3, taken);
    check(e_exp_scrub_writes.exists(taken + 10), "model scrubs the flip one slot late");

    // A lookup write in the scrub write's cycle drops the scrub write, so
    // the word stays correctable and is counted on the next read
    e_inject(1, e_scrub_addr[1], 20, 0, 0);
    e_lookup(1, (e_scrub_addr[1] + 9) % ALLOCS, 0, taken);
    check(e_cycle == taken + 1, "slot starts the cycle after the lookup");
    start = e_cycle;
    for (int p = 0; p < PORTS; p++) begin
      e_expect_read(p, e_scrub_addr[p], start + 1);
      if ((p != 1) && (e_flips[p][e_scrub_addr[p]] == 1)) begin
        e_add(e_exp_scrub_writes, start + 2, 1);
        e_flips[p][e_scrub_addr[p]] = 0;
      end
      e_scrub_addr[p] = (e_scrub_addr[p] + 1) % ALLOCS;
    end
    e_scrub_slot = 1'b1;
    repeat (4) e_tick();
    e_scrub_slot = 1'b0;
    repeat (2) e_tick();
    words = e_words(0, 0, 0, 0);
    e_host_check(1, (e_scrub_addr[1] + ALLOCS - 1) % ALLOCS, 0, words[31:0], 0,
                 "word whose scrub write was dropped");

    // A lookup write of the scrub word between the scrub read and the scrub
    // write is newer, so the scrub write is dropped
    scrub_words[3] = e_scrub_addr[3];
    e_inject(3, scrub_words[3], 30, 0, 0);
    e_lookup(3, scrub_words[3], 0, taken);
    e_tick();
    check(e_cycle == taken + 2, "slot starts two cycles after the lookup");
    start = e_cycle;
    e_expect_slot(start, 3);
    e_add(e_exp_corrected, start + 1 + E_COUNT_DELAY, 1);
    e_scrub_addr[3] = (e_scrub_addr[3] + 1) % ALLOCS;
    e_scrub_slot = 1'b1;
    repeat (4) e_tick();
    e_scrub_slot = 1'b0;
    repeat (2) e_tick();
    e_host_check(3, scrub_words[3], 0, 32'h8000_0000 | 32'd1000, 0,
                 "word rewritten by the lookup reads clean");

    // Every cycle's report against the model
    repeat (4) e_tick();
    reported = 0;
    for (int unsigned c = 0; c < e_cycle - 1; c++) begin
      int unsigned exp_corrected;
      int unsigned exp_uncorrectable;
      int unsigned exp_writes;
      int unsigned exp_done;
      int unsigned exp_first;
      exp_corrected     = e_exp_corrected.exists(c) ? e_exp_corrected[c] : 0;
      exp_uncorrectable = e_exp_uncorrectable.exists(c) ? e_exp_uncorrectable[c] : 0;
      exp_writes        = e_exp_scrub_writes.exists(c) ? e_exp_scrub_writes[c] : 0;
      exp_done          = e_exp_inject_done.exists(c) ? e_exp_inject_done[c] : 0;
      exp_first         = e_exp_first.exists(c) ? e_exp_first[c] : 0;
      if ((e_log_corrected[c] != exp_corrected) || (e_log_uncorrectable[c] != exp_uncorrectable)
          || (e_log_scrub_writes[c] != exp_writes) || (e_log_inject_done[c] != exp_done)
          || (e_log_first[c] != exp_first)) begin
        reported++;
        check(0, $sformatf(
              "error report of cycle %0d: %0d %0d %0d %0d %h, expected %0d %0d %0d %0d %h",
              c,
              e_log_corrected[c],
              e_log_uncorrectable[c],
              e_log_scrub_writes[c],
              e_log_inject_done[c],
              e_log_first[c],
              exp_corrected,
              exp_uncorrectable,
              exp_writes,
              exp_done,
              exp_first
              ));
      end else begin
        passed++;
      end
    end
    $display(
        "tb_credit: error report: %0d corrected, %0d uncorrectable lanes, %0d scrub writes, %0d injections over %0d cycles",
        e_total(e_exp_corrected), e_total(e_exp_uncorrectable), e_total(e_exp_scrub_writes),
        e_total(e_exp_inject_done), e_cycle);
    ecc_finished = 1;
  end

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) begin
      cycle_limit = DEFAULT_CYCLES;
    end
    cycle       = 0;
    passed      = 0;
    failed      = 0;
    reset_cycle = cycle_limit / 2 + $urandom_range(0, 100);
    scrub_reads = 0;
    scrub_skips = 0;
    traffic_on  = 1;
    rst_n       = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      count[port] = $urandom_range(0, 65535);
      for (int alloc = 0; alloc < ALLOCS; alloc++) begin
        table_entry[port][alloc] = random_sla();
      end
    end
  end

endmodule
