// =============================================================================
// tb_ingress_ecc.sv : report ingress SECDED checks at the product's sizes
// =============================================================================

module tb_ingress_ecc (
    input  logic i_clk,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import gdb_pkg::*;

  localparam int unsigned PORTS = 4;
  localparam int unsigned ALLOCS = 512;
  localparam int unsigned ONUS = 128;
  localparam int unsigned LATENCY = 5;
  localparam int unsigned REPORT_LIMIT = 20;

  // RAMs in instance order from 58, with their words and codeword widths
  // (specification, sections 18.2 and 18.8)
  localparam int unsigned RAMS = 17;
  localparam int unsigned FIRST_INSTANCE = 58;
  localparam int unsigned HINT_RAM = 16;
  localparam int unsigned DEMAND_FIRST = 0;
  localparam int unsigned FLIGHT_FIRST = 4;
  localparam int unsigned LINK_FIRST = 8;
  localparam int unsigned KEPT_FIRST = 12;

  // Rebuild bound of section 18.4
  localparam int unsigned REBUILD_BOUND = ALLOCS + ALLOCS / 32 + 1;

  // Bulk allocations linked for a long rebuild
  localparam int unsigned BULK_FIRST = 100;
  localparam int unsigned BULK_COUNT = 300;

  function automatic int ram_words(int ram);
    return (ram == HINT_RAM) ? 4096 : 512;
  endfunction

  function automatic int ram_code_width(int ram);
    case (ram / 4)
      0:       return 47;
      1:       return 26;
      2:       return 14;
      3:       return 23;
      default: return 22;
    endcase
  endfunction

  int unsigned cycle;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      o_passed++;
    end else begin
      o_failed++;
      if (o_failed <= REPORT_LIMIT) begin
        $display("tb_ingress_ecc: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                     rst_n;
  frame_status_t  [  PORTS-1:0]             frame_status;
  port_cfg_t      [  PORTS-1:0]             port_cfg;
  logic           [  PORTS-1:0]             busy;
  logic           [  PORTS-1:0][ALLOCS-1:0] alloc_enable;
  logic           [  PORTS-1:0]             report_valid;
  logic           [  PORTS-1:0]             report_ready;
  report_t        [  PORTS-1:0]             report_data;
  logic           [  PORTS-1:0]             bank_swap;
  logic                                     sla_copy_valid;
  logic           [ALLOC_W-1:0]             sla_copy_alloc;
  logic           [  ONU_W-1:0]             sla_copy_onu;
  logic                                     walk_start;
  logic                                     walk_valid;
  walk_entry_t                              walk_entry;
  logic                                     walk_empty;
  logic                                     decision_valid;
  walk_decision_t                           decision;
  logic                                     writeback_valid;
  logic                                     writeback_ready;
  writeback_t                               writeback;
  logic                                     rotation_valid;
  logic                                     rotation_ready;
  logic                                     rotation_left_out;
  logic           [  ONU_W-1:0]             rotation_onu;
  logic           [ALLOC_W-1:0]             rotation_alloc;
  logic                                     host_read_valid;
  logic           [ALLOC_W-1:0]             host_read_alloc;
  logic                                     host_read_word;
  logic                                     host_read_done;
  logic           [       31:0]             host_read_data;
  logic                                     host_read_error;
  logic                                     active;
  logic                                     ram_active;
  logic                                     init_done;
  logic                                     scrub_slot;
  logic                                     scrub_start;
  logic           [        1:0]             slot_cycle;
  logic                                     hint_valid;
  hint_t                                    hint_data;
  logic                                     lc_copy_valid;
  logic           [ALLOC_W-1:0]             lc_copy_alloc;
  logic                                     hint_read_valid;
  logic           [ALLOC_W-1:0]             hint_read_alloc;
  logic           [ WORD_W-1:0]             hint_read_words;
  logic                                     inject_valid;
  logic           [        6:0]             inject_instance;
  logic           [       11:0]             inject_word;
  logic           [        6:0]             inject_first;
  logic           [        6:0]             inject_second;
  logic                                     inject_two;
  logic                                     inject_done;
  logic           [        4:0]             ecc_corrected;
  logic           [        4:0]             ecc_uncorrectable;
  logic                                     ecc_first_valid;
  logic           [        6:0]             ecc_first_instance;
  logic           [       11:0]             ecc_first_word;
  logic           [        1:0]             ecc_first_lane;
  logic           [        4:0]             scrub_writes;

  /* verilator lint_off PINCONNECTEMPTY */
  gdb_report_ingress #(
      .PORTS (PORTS),
      .ALLOCS(ALLOCS),
      .ONUS  (ONUS)
  ) dut (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_sleep_occupancy   (!ram_active && init_done),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_busy              (busy),
      .i_alloc_enable      (alloc_enable),
      .i_alloc_assured     ('0),
      .i_report_valid      (report_valid),
      .o_report_ready      (report_ready),
      .i_report_data       (report_data),
      .i_hint_valid        (hint_valid),
      .o_hint_ready        (),
      .i_hint_data         (hint_data),
      .i_activate_valid    (1'b0),
      .o_activate_ready    (),
      .i_activate_port     ('0),
      .i_activate_alloc    ('0),
      .i_bank_swap         (bank_swap),
      .i_sla_copy_valid    (sla_copy_valid),
      .i_sla_copy_port     ('0),
      .i_sla_copy_alloc    (sla_copy_alloc),
      .i_sla_copy_reporting(1'b0),
      .i_sla_copy_onu      (sla_copy_onu),
      .i_lc_copy_valid     (lc_copy_valid),
      .i_lc_copy_port      ('0),
      .i_lc_copy_alloc     (lc_copy_alloc),
      .i_walk_start        (walk_start),
      .i_walk_start_port   ('0),
      .o_walk_valid        (walk_valid),
      .o_walk_entry        (walk_entry),
      .o_walk_empty        (walk_empty),
      .o_cut_applied       (),
      .i_decision_valid    (decision_valid),
      .i_decision          (decision),
      .i_writeback_valid   (writeback_valid),
      .o_writeback_ready   (writeback_ready),
      .i_writeback_port    ('0),
      .i_writeback         (writeback),
      .i_rotation_valid    (rotation_valid),
      .o_rotation_ready    (rotation_ready),
      .i_rotation_port     ('0),
      .i_rotation_left_out (rotation_left_out),
      .i_rotation_onu      (rotation_onu),
      .i_rotation_alloc    (rotation_alloc),
      .i_hint_read_valid   (hint_read_valid),
      .i_hint_read_port    ('0),
      .i_hint_read_alloc   (hint_read_alloc),
      .o_hint_read_words   (hint_read_words),
      .i_host_read_valid   (host_read_valid),
      .i_host_read_port    ('0),
      .i_host_read_alloc   (host_read_alloc),
      .i_host_read_word    (host_read_word),
      .o_host_read_done    (host_read_done),
      .o_host_read_data    (host_read_data),
      .o_host_read_error   (host_read_error),
      .o_written_valid     (),
      .o_written_onu       (),
      .o_written_occupancy (),
      .o_report_malformed  (),
      .o_hint_malformed    (),
      .o_hint_dropped      (),
      .o_active            (active),
      .o_ram_active        (ram_active),
      .o_init_done         (init_done),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       ('0),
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
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Counters of the error ports
  // ===========================================================================

  // Sums since the last clear, and the first uncorrectable lane seen
  int unsigned sum_corrected;
  int unsigned sum_uncorrectable;
  int unsigned sum_scrub_writes;
  int unsigned sum_inject_done;
  int          first_instance;
  int          first_word;

  task automatic clear_sums();
    sum_corrected     = 0;
    sum_uncorrectable = 0;
    sum_scrub_writes  = 0;
    sum_inject_done   = 0;
    first_instance    = -1;
    first_word        = -1;
  endtask

  // Slot start as the power coordinator drives it, every fourth cycle of a
  // slot signal that stays high
  always @(posedge i_clk) begin
    slot_cycle <= (rst_n && scrub_slot) ? slot_cycle + 1'b1 : 2'd0;
  end

  assign scrub_start = scrub_slot && (slot_cycle == 2'd0);

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      sum_corrected     <= sum_corrected + ecc_corrected;
      sum_uncorrectable <= sum_uncorrectable + ecc_uncorrectable;
      sum_scrub_writes  <= sum_scrub_writes + scrub_writes;
      sum_inject_done   <= sum_inject_done + inject_done;
      if (ecc_first_valid && (first_instance < 0)) begin
        first_instance <= ecc_first_instance;
        first_word     <= ecc_first_word;
      end
      if (ecc_first_valid) begin
        check(ecc_first_lane == '0, "first lane not 0");
        check(ecc_uncorrectable != '0, "first valid without an uncorrectable lane");
      end
    end
  end

  // ===========================================================================
  // Walk and decisions
  // ===========================================================================

  // Every entry is answered LATENCY cycles later, with an unlink for the
  // allocations marked here
  walk_entry_t walk_seen   [$];
  int          decision_at [$];
  int          decision_for[$];
  bit          unlink_of   [ALLOCS];

  always @(posedge i_clk) begin
    if (rst_n && walk_valid) begin
      walk_seen.push_back(walk_entry);
      decision_at.push_back(cycle + LATENCY);
      decision_for.push_back(walk_entry.alloc);
    end
  end

  always @(negedge i_clk) begin
    decision_valid <= 1'b0;
    decision       <= '0;
    if ((decision_at.size() != 0) && (decision_at[0] == cycle)) begin
      decision_valid  <= 1'b1;
      decision.alloc  <= ALLOC_W'(decision_for[0]);
      decision.unlink <= unlink_of[decision_for[0]];
      decision.clear  <= 1'b0;
      void'(decision_at.pop_front());
      void'(decision_for.pop_front());
    end
  end

  // ===========================================================================
  // Landing cycle
  // ===========================================================================

  // o_ram_active must be high in every landing cycle of a demand write
  // (specification, section 18.5). The landing cycle is read from the
  // demand RAM wrapper's write stage.
  int seen_landing_reads;

  for (genvar port = 0; port < PORTS; port++) begin : g_landing
    always @(posedge i_clk) begin
      if (rst_n && dut.g_port[port].u_port.u_occupancy.u_demand_ram.g_write_stage.write_r) begin
        check(ram_active, $sformatf("port %0d demand landing cycle without RAM activity", port));
      end
      if (rst_n && dut.g_port[port].u_port.u_occupancy.landing_hit) begin
        seen_landing_reads++;
      end
    end
  end

  // ===========================================================================
  // Kept entry writes
  // ===========================================================================

  // A kept entry is written with every field known, the previous allocation
  // of an ONU's first entry included, so the stored check bits are defined
  // when a scrub or a rotation reads the word.
  int seen_first_kept;

  for (genvar port = 0; port < PORTS; port++) begin : g_kept_write
    always @(posedge i_clk) begin
      if (rst_n && dut.g_port[port].u_port.u_lists.kept_port_write) begin
        check(!$isunknown(dut.g_port[port].u_port.u_lists.kept_port_data), $sformatf(
              "port %0d kept entry write of word %0d not known",
              port,
              dut.g_port[port].u_port.u_lists.kept_port_addr
              ));
        if (dut.g_port[port].u_port.u_lists.kept_write
            && dut.g_port[port].u_port.u_lists.kept_write_data.first) begin
          seen_first_kept++;
        end
      end
    end
  end

  // Link writes of allocation 2's word on port 0 during a decision, and
  // corrected lanes counted in that word
  int seen_link_writes;
  int seen_link_corrected;

  always @(posedge i_clk) begin
    if (rst_n && decision_valid && dut.g_port[0].u_port.u_lists.link_port_write
        && (dut.g_port[0].u_port.u_lists.link_port_addr == 2)) begin
      seen_link_writes++;
    end
    if (rst_n && dut.g_port[0].u_port.u_lists.o_link_report.corrected
        && (dut.g_port[0].u_port.u_lists.o_link_report.word == 2)) begin
      seen_link_corrected++;
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge i_clk);
  endtask

  task automatic copy_onu(int alloc, int onu);
    sla_copy_valid = 1'b1;
    sla_copy_alloc = ALLOC_W'(alloc);
    sla_copy_onu   = ONU_W'(onu);
    step();
    sla_copy_valid = 1'b0;
  endtask

  task automatic send_report(int alloc, int occupancy);
    report_valid[0]          = 1'b1;
    report_data[0]           = '0;
    report_data[0].alloc     = ALLOC_W'(alloc);
    report_data[0].occupancy = OCC_W'(occupancy);
    report_data[0].rx_tag    = '0;
    do begin
      @(posedge i_clk);
    end while (!report_ready[0]);
    step();
    report_valid[0] = 1'b0;
  endtask

  task automatic cutoff();
    frame_status[0].cutoff = 1'b1;
    busy[0]                = 1'b1;
    step();
    frame_status[0].cutoff = 1'b0;
  endtask

  // Starts a walk and waits for its last decision
  task automatic run_walk(output walk_entry_t entries[$], input bit pulse = 1'b1);
    int limit;
    walk_seen.delete();
    if (pulse) begin
      walk_start = 1'b1;
      step();
      walk_start = 1'b0;
    end
    limit = 0;
    while (((walk_seen.size() == 0) || !walk_seen[$].last || (decision_at.size() != 0))
           && (limit < 4000)) begin
      step();
      limit++;
    end
    check(limit < 4000, "walk did not end");
    step(2);
    entries = walk_seen;
  endtask

  task automatic host_read(int alloc, int word, output logic [31:0] data, output logic error);
    host_read_valid = 1'b1;
    host_read_alloc = ALLOC_W'(alloc);
    host_read_word  = word[0];
    do begin
      @(posedge i_clk);
    end while (!host_read_done);
    data  = host_read_data;
    error = host_read_error;
    step();
    host_read_valid = 1'b0;
  endtask

  task automatic send_writeback(int alloc, int words);
    writeback_valid = 1'b1;
    writeback       = '0;
    writeback.alloc = ALLOC_W'(alloc);
    writeback.words = WORD_W'(words);
    step();
    writeback_valid = 1'b0;
  endtask

  task automatic send_rotation(int alloc, int onu);
    rotation_valid    = 1'b1;
    rotation_left_out = 1'b1;
    rotation_alloc    = ALLOC_W'(alloc);
    rotation_onu      = ONU_W'(onu);
    do begin
      @(posedge i_clk);
    end while (!rotation_ready);
    step();
    rotation_valid = 1'b0;
  endtask

  // ===========================================================================
  // Scrub model
  // ===========================================================================

  // Each RAM reads its scrub word in every slot without other traffic, so
  // its address advances by one per slot except in a slot of its own
  // injection (specification, sections 18.7 and 18.8).
  int scrub_addr      [RAMS];
  int flips           [RAMS] [int];
  int cmd_ram;
  int meet_host_s;
  int meet_host_s2;
  int meet_host_s3;
  int meet_report;
  int seen_hint_slots;
  int cmd_word;
  int cmd_bits;

  task automatic start_inject(int ram, int word, int first, int second, bit two);
    cmd_ram         = ram;
    cmd_word        = word;
    cmd_bits        = two ? 2 : 1;
    inject_valid    = 1'b1;
    inject_instance = 7'(FIRST_INSTANCE + ram);
    inject_word     = 12'(word);
    inject_first    = 7'(first);
    inject_second   = 7'(second);
    inject_two      = two;
  endtask

  // One slot, with its checks in s + 1, s + 2 and s + 3. The slot line stays
  // high after the slot when another follows at once.
  task automatic run_slot(bit keep_high, int cancel_after = 0);
    int expect_corrected;
    int expect_uncorrectable;
    int expect_writes;
    int expect_demand_writes;
    int expect_first;
    int expect_word;
    bit expect_done;
    bit demand_done;

    expect_corrected     = 0;
    expect_uncorrectable = 0;
    expect_writes        = 0;
    expect_demand_writes = 0;
    expect_first         = -1;
    expect_word          = -1;
    expect_done          = 1'b0;
    demand_done          = 1'b0;
    for (int ram = 0; ram < RAMS; ram++) begin
      if (inject_valid && (cmd_ram == ram)) begin
        if (cancel_after != 1) begin
          flips[ram][cmd_word] = (flips[ram].exists(cmd_word) ? flips[ram][cmd_word] : 0) +
              cmd_bits;
          expect_done = 1'b1;
          demand_done = (ram < FLIGHT_FIRST);
        end
      end else if ((meet_host_s >= 0) && ((ram == DEMAND_FIRST) || (ram == FLIGHT_FIRST))) begin
        // A host read takes both read ports of port 0 in s, so they skip
      end else begin
        int word;
        int bad;
        bit kept;
        word = scrub_addr[ram];
        bad = flips[ram].exists(word) ? flips[ram][word] : 0;

        // A read of the word in s + 2 drops the flight write. A report's
        // demand write landing in s + 1 drops the scrub write and encodes
        // the word again.
        kept = ((ram == FLIGHT_FIRST) && (meet_host_s2 == word))
            || ((ram == DEMAND_FIRST) && (meet_report == word))
            || ((ram == DEMAND_FIRST) && (meet_host_s3 == word));
        if ((ram == DEMAND_FIRST) && (meet_report == word)) begin
          flips[ram][word] = 0;
        end
        if ((ram == HINT_RAM) && (bad != 0) && (word >= 1024)) begin
          seen_hint_slots++;
        end
        if ((bad == 1) && kept) begin
          expect_corrected++;
        end else if (bad == 1) begin
          expect_corrected++;
          flips[ram][word] = 0;
          if (ram < FLIGHT_FIRST) begin
            expect_demand_writes++;
          end else begin
            expect_writes++;
          end
        end else if (bad == 2) begin
          expect_uncorrectable++;
          if (expect_first < 0) begin
            expect_first = FIRST_INSTANCE + ram;
            expect_word  = word;
          end
        end
        scrub_addr[ram] = (word + 1) % ram_words(ram);
      end
    end

    // A report taken in s - 2 lands its demand write in s + 1
    if (meet_report >= 0) begin
      report_valid[0]          = 1'b1;
      report_data[0]           = '0;
      report_data[0].alloc     = ALLOC_W'(meet_report);
      report_data[0].occupancy = OCC_W'(demand_of[meet_report]);
      step();
      report_valid[0] = 1'b0;
      step();
    end

    // Cycle s
    scrub_slot = 1'b1;
    if (meet_host_s >= 0) begin
      host_read_valid = 1'b1;
      host_read_alloc = ALLOC_W'(meet_host_s);
      host_read_word  = 1'b0;
    end
    step();
    host_read_valid = 1'b0;

    // Cycle s + 1: every scrub read is counted
    check(ecc_corrected == 5'(expect_corrected), $sformatf(
          "scrub corrected %0d, expected %0d", ecc_corrected, expect_corrected));
    check(ecc_uncorrectable == 5'(expect_uncorrectable), $sformatf(
          "scrub uncorrectable %0d, expected %0d", ecc_uncorrectable, expect_uncorrectable));
    check(ecc_first_valid == (expect_first >= 0), "scrub first valid");
    if (expect_first >= 0) begin
      check((ecc_first_instance == 7'(expect_first)) && (ecc_first_word == 12'(expect_word)),
            $sformatf(
            "scrub first %0d word %0d, expected %0d word %0d",
            ecc_first_instance,
            ecc_first_word,
            expect_first,
            expect_word
            ));
    end
    check((scrub_writes == '0) && !inject_done, "scrub write in s + 1");
    step();

    // Cycle s + 2: writes of the RAMs without a write stage. A cancel in
    // s + 1 stops the injection write, one in s + 2 does not.
    if (cancel_after == 1) begin
      inject_valid = 1'b0;
      #1;
    end
    if (meet_host_s2 >= 0) begin
      host_read_valid = 1'b1;
      host_read_alloc = ALLOC_W'(meet_host_s2);
      host_read_word  = 1'b1;
      #1;
    end
    check(scrub_writes == 5'(expect_writes), $sformatf(
          "scrub writes %0d in s + 2, expected %0d", scrub_writes, expect_writes));
    check(inject_done == (expect_done && !demand_done), "injection done in s + 2");
    check((ecc_corrected == '0) && (ecc_uncorrectable == '0), "count in s + 2");
    step();
    host_read_valid = 1'b0;

    // Cycle s + 3: writes of the demand RAMs, through their write stage. A
    // host read of the word in this landing cycle drops the demand write.
    if (cancel_after == 2) begin
      inject_valid = 1'b0;
      #1;
    end
    if (meet_host_s3 >= 0) begin
      host_read_valid = 1'b1;
      host_read_alloc = ALLOC_W'(meet_host_s3);
      host_read_word  = 1'b0;
      #1;
    end
    check(scrub_writes == 5'(expect_demand_writes), $sformatf(
          "scrub writes %0d in s + 3, expected %0d", scrub_writes, expect_demand_writes));
    check(inject_done == (expect_done && demand_done), "injection done in s + 3");
    if (expect_done) begin
      inject_valid = 1'b0;
    end
    scrub_slot = keep_high;
    step();
    host_read_valid = 1'b0;
    meet_host_s  = -1;
    meet_host_s2 = -1;
    meet_host_s3 = -1;
    meet_report  = -1;
  endtask

  task automatic inject_now(int ram, int word, int first, int second, bit two);
    start_inject(ram, word, first, second, two);
    run_slot(1'b0);
    step(2);
  endtask

  // ===========================================================================
  // List model
  // ===========================================================================

  int onu_of   [ALLOCS];
  int demand_of[ALLOCS];
  bit linked_of[ALLOCS];

  // Walk order after a rebuild: ascending allocations, ONUs in the order of
  // their lowest linked allocation (specification, section 18.4)
  function automatic void rebuild_order(output int order[$]);
    int ring [$];
    int lists[int][$];
    for (int alloc = 0; alloc < ALLOCS; alloc++) begin
      if (linked_of[alloc]) begin
        if (!lists.exists(onu_of[alloc])) begin
          ring.push_back(onu_of[alloc]);
        end
        lists[onu_of[alloc]].push_back(alloc);
      end
    end
    order.delete();
    foreach (ring[index]) begin
      for (int member = 0; member < lists[ring[index]].size(); member++) begin
        order.push_back(lists[ring[index]][member]);
      end
    end
  endfunction

  task automatic check_walk(string name, walk_entry_t entries[$], int order[$], int bad_demand);
    check(entries.size() == order.size(), $sformatf(
          "%s: %0d entries, expected %0d", name, entries.size(), order.size()));
    for (int index = 0; index < entries.size() && index < order.size(); index++) begin
      int alloc;
      alloc = order[index];
      check(entries[index].alloc == ALLOC_W'(alloc), $sformatf(
            "%s: entry %0d is %0d, expected %0d", name, index, entries[index].alloc, alloc));
      check(entries[index].onu == ONU_W'(onu_of[alloc]), $sformatf("%s: entry %0d ONU", name, index
            ));
      check(entries[index].demand == OCC_W'((alloc == bad_demand) ? 0 : demand_of[alloc]),
            $sformatf("%s: entry %0d demand %0d", name, index, entries[index].demand));
      check(entries[index].last == (index == order.size() - 1), $sformatf(
            "%s: entry %0d last flag", name, index));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  walk_entry_t        entries             [$];
  int                 order               [$];
  logic        [31:0] read_data;
  logic               read_error;
  int                 rebuild_start_cycle;
  int                 rebuild_cycles;
  int                 seen_pop_in_rebuild;
  int                 landing_before;

  // Cycles from the rebuild's start to its last link, and FIFO words
  // applied while it runs, read from the port
  always @(posedge i_clk) begin
    if (rst_n && dut.g_port[0].u_port.rebuild_start) begin
      rebuild_start_cycle <= cycle;
    end
    if (rst_n && dut.g_port[0].u_port.rebuild_insert_r) begin
      rebuild_cycles <= cycle - rebuild_start_cycle;
    end
    if (rst_n && dut.g_port[0].u_port.rebuild_active && dut.g_port[0].u_port.fifo_pop) begin
      seen_pop_in_rebuild++;
    end
  end

  initial begin
    o_done              = 1'b0;
    o_passed            = 0;
    o_failed            = 0;
    cycle               = 0;
    rst_n               = 1'b0;
    frame_status        = '0;
    port_cfg            = '0;
    busy                = '0;
    alloc_enable        = '0;
    report_valid        = '0;
    report_data         = '0;
    bank_swap           = '0;
    sla_copy_valid      = 1'b0;
    sla_copy_alloc      = '0;
    sla_copy_onu        = '0;
    walk_start          = 1'b0;
    writeback_valid     = 1'b0;
    writeback           = '0;
    rotation_valid      = 1'b0;
    rotation_left_out   = 1'b0;
    rotation_onu        = '0;
    rotation_alloc      = '0;
    host_read_valid     = 1'b0;
    host_read_alloc     = '0;
    host_read_word      = 1'b0;
    scrub_slot          = 1'b0;
    hint_valid          = 1'b0;
    hint_data           = '0;
    lc_copy_valid       = 1'b0;
    lc_copy_alloc       = '0;
    hint_read_valid     = 1'b0;
    hint_read_alloc     = '0;
    inject_valid        = 1'b0;
    inject_instance     = '0;
    inject_word         = '0;
    inject_first        = '0;
    inject_second       = '0;
    inject_two          = 1'b0;
    seen_landing_reads  = 0;
    seen_hint_slots     = 0;
    meet_host_s         = -1;
    meet_host_s2        = -1;
    meet_host_s3        = -1;
    meet_report         = -1;
    seen_pop_in_rebuild = 0;
    rebuild_cycles      = 0;
    for (int ram = 0; ram < RAMS; ram++) begin
      scrub_addr[ram] = 0;
    end
    clear_sums();

    port_cfg[0].enable       = 1'b1;
    port_cfg[0].stale_frames = 8'd255;
    port_cfg[0].poll_log2    = 4'd15;

    step(4);
    rst_n = 1'b1;
    while (!init_done) step();
    step();
    clear_sums();

    // Configuration of port 0. Allocation 4 is linked first under ONU 6,
    // then 1 to 3 under ONU 5, and the bulk under ONUs 20 to 27.
    for (int alloc = 0; alloc < 5; alloc++) begin
      alloc_enable[0][alloc] = 1'b1;
      onu_of[alloc]          = (alloc == 4) ? 6 : ((alloc == 0) ? 7 : 5);
      copy_onu(alloc, onu_of[alloc]);
    end
    for (int alloc = BULK_FIRST; alloc < BULK_FIRST + BULK_COUNT; alloc++) begin
      alloc_enable[0][alloc] = 1'b1;
      onu_of[alloc]          = 20 + (alloc * 5) % 8;
      copy_onu(alloc, onu_of[alloc]);
    end
    send_report(4, 100);
    send_report(1, 200);
    send_report(2, 300);
    send_report(3, 400);
    for (int alloc = BULK_FIRST + BULK_COUNT - 1; alloc >= int'(BULK_FIRST); alloc--) begin
      send_report(alloc, 1000 + alloc);
    end
    for (int alloc = 1; alloc < 5; alloc++) begin
      demand_of[alloc] = 100 * ((alloc == 4) ? 1 : alloc + 1);
      linked_of[alloc] = 1'b1;
    end
    for (int alloc = BULK_FIRST; alloc < BULK_FIRST + BULK_COUNT; alloc++) begin
      demand_of[alloc] = 1000 + alloc;
      linked_of[alloc] = 1'b1;
    end
    step(10);
    check((sum_corrected == 0) && (sum_uncorrectable == 0), "errors counted after the sweep");

    // -------------------------------------------------------------------------
    // Scrub of the 17 RAMs
    // -------------------------------------------------------------------------

    // One flip in word 20 of every RAM, then a check bit of word 21 of the
    // link RAMs, and two flips in word 40 of every RAM
    for (int ram = 0; ram < RAMS; ram++) begin
      inject_now(ram, 20, 3, 0, 1'b0);
    end
    for (int ram = LINK_FIRST; ram < KEPT_FIRST; ram++) begin
      inject_now(ram, 21, ram_code_width(ram) - 1, 0, 1'b0);
    end
    for (int ram = 0; ram < RAMS; ram++) begin
      inject_now(ram, 40, 3, 6, 1'b1);
    end
    while (scrub_addr[0] <= 45) begin
      run_slot(1'b0);
      step(2);
    end
    check(sum_corrected == RAMS + 4, $sformatf(
          "scrub corrected %0d lanes, expected %0d", sum_corrected, RAMS + 4));
    check(sum_scrub_writes == RAMS + 4, $sformatf(
          "scrub wrote %0d words, expected %0d", sum_scrub_writes, RAMS + 4));
    check(sum_uncorrectable == RAMS, $sformatf(
          "scrub found %0d uncorrectable lanes, expected %0d", sum_uncorrectable, RAMS));
    check(sum_inject_done == 2 * RAMS + 4, "injection done pulses");

    // Two flips in the flight RAM of port 2 alone, at its scrub word, so the
    // first uncorrectable lane names instance 64. The same two flips again
    // restore the stored word.
    begin
      int ram;
      int word;
      ram  = FLIGHT_FIRST + 2;
      word = scrub_addr[ram];
      inject_now(ram, word, 2, 7, 1'b1);
      clear_sums();
      run_slot(1'b0);
      step(2);
      check((sum_uncorrectable == 1) && (first_instance == 64) && (first_word == word),
            $sformatf("flight RAM of port 2: %0d uncorrectable, first %0d word %0d",
                      sum_uncorrectable, first_instance, first_word));
      inject_now(ram, word, 2, 7, 1'b1);
      flips[ram][word] = 0;
    end

    // Both hint slots: two flips at {port 1, slot 1, alloc 7} and one at
    // {port 2, slot 0, alloc 9}, found by back-to-back slots
    inject_now(HINT_RAM, (1 << 10) | (1 << 9) | 7, 0, 15, 1'b1);
    inject_now(HINT_RAM, (2 << 10) | 9, 21, 0, 1'b0);
    clear_sums();
    while (scrub_addr[HINT_RAM] <= ((2 << 10) | 9)) begin
      run_slot(1'b1);
    end
    scrub_slot = 1'b0;
    step(4);
    check(seen_hint_slots == 2, $sformatf("%0d hint words found, expected 2", seen_hint_slots));

    // Cancelled commands: one in the cycle before the injection write, which
    // is not made, and one in the cycle of the demand RAM's write, which is
    step(4);
    clear_sums();
    start_inject(FLIGHT_FIRST + 1, 70, 3, 0, 1'b0);
    run_slot(1'b0, 1);
    step(2);
    start_inject(DEMAND_FIRST + 2, 71, 3, 0, 1'b0);
    run_slot(1'b0, 2);
    step(2);
    check(sum_inject_done == 1, $sformatf(
          "%0d injection done pulses for two cancelled commands, expected 1", sum_inject_done));
    repeat (ALLOCS + 8) run_slot(1'b1);
    scrub_slot = 1'b0;
    step(4);

    // -------------------------------------------------------------------------
    // Scrub meetings
    // -------------------------------------------------------------------------

    // A host read in s makes the demand and flight RAMs of port 0 skip the
    // slot. A host read of the scrub word in s + 2 drops the flight RAM's
    // write, and a report whose demand write lands in s + 1 drops the demand
    // RAM's write and leaves the word clean.
    while (scrub_addr[FLIGHT_FIRST] != 200) run_slot(1'b1);
    scrub_slot = 1'b0;
    step(4);
    inject_now(FLIGHT_FIRST, 200, 3, 0, 1'b0);
    meet_host_s = 1;
    run_slot(1'b0);
    step(4);
    check(scrub_addr[FLIGHT_FIRST] == 200, "flight scrub address moved in a skipped slot");
    run_slot(1'b0);
    step(4);
    inject_now(FLIGHT_FIRST, 201, 3, 0, 1'b0);
    meet_host_s2 = 201;
    run_slot(1'b0);
    step(4);
    clear_sums();
    host_read(201, 1, read_data, read_error);
    check(!read_error && sum_corrected == 1, "flight word not left with its flip after the drop");
    while (scrub_addr[DEMAND_FIRST] != 250) begin
      run_slot(1'b0);
      step(2);
    end
    inject_now(DEMAND_FIRST, 250, 3, 0, 1'b0);
    meet_report = 250;
    run_slot(1'b0);
    step(4);
    clear_sums();
    host_read(250, 0, read_data, read_error);
    check(!read_error && read_data[23:0] == 24'(demand_of[250]) && sum_corrected == 0,
          "demand word not rewritten by the report that dropped the scrub write");

    // A host read of the demand scrub word in the landing cycle of the scrub
    // write drops the write. The read returns the word before the scrub,
    // corrected and counted, and the word keeps its flip.
    while (scrub_addr[DEMAND_FIRST] != 260) begin
      run_slot(1'b0);
      step(2);
    end
    inject_now(DEMAND_FIRST, 260, 3, 0, 1'b0);
    clear_sums();
    meet_host_s3 = 260;
    run_slot(1'b0);
    step(4);
    check(sum_scrub_writes == 0, $sformatf(
          "%0d scrub writes with a read in the demand landing cycle, expected 0",
          sum_scrub_writes));
    check(sum_corrected == 2, $sformatf(
          "%0d corrected lanes for the scrub read and the landing read, expected 2",
          sum_corrected));
    clear_sums();
    host_read(260, 0, read_data, read_error);
    check(!read_error && read_data[23:0] == 24'(demand_of[260]) && sum_corrected == 1,
          "demand word lost its flip, so the dropped scrub write was made");

    // -------------------------------------------------------------------------
    // Link cut and rebuild
    // -------------------------------------------------------------------------

    // Two flips in the link of allocation 1, whose successor is 2, and in
    // the link of allocation 4, the last of its ONU, whose link is not used
    inject_now(LINK_FIRST, 1, 2, 4, 1'b1);
    inject_now(LINK_FIRST, 4, 2, 4, 1'b1);
    clear_sums();
    cutoff();
    step(3);
    run_walk(entries);
    check(entries.size() == 2, $sformatf("cut walk has %0d entries, expected 2", entries.size()));
    if (entries.size() == 2) begin
      check(
          entries[0].alloc == 4 && entries[0].onu_first && entries[0].onu_last && !entries[0].last,
          "cut walk entry 0");
      check(entries[1].alloc == 1 && entries[1].onu_first && entries[1].onu_last && entries[1].last,
            "cut walk ends at allocation 1 with last and onu_last");
    end
    check(sum_uncorrectable == 1 && first_instance == 66 && first_word == 1, $sformatf(
          "cut walk counted %0d uncorrectable, first %0d word %0d",
          sum_uncorrectable,
          first_instance,
          first_word
          ));

    // A report taken now waits for the rebuild, and the rotation of the cut
    // walk is taken and not applied
    alloc_enable[0][0] = 1'b1;
    demand_of[0]       = 77;
    step(2);
    send_rotation(3, 5);
    busy[0] = 1'b0;
    step();
    send_report(0, 77);
    rebuild_order(order);
    order.push_back(0);
    linked_of[0] = 1'b1;
    step(600);
    check(rebuild_cycles > 0 && rebuild_cycles <= REBUILD_BOUND, $sformatf(
          "rebuild took %0d cycles, bound %0d", rebuild_cycles, REBUILD_BOUND));
    check(seen_pop_in_rebuild == 0, "FIFO word applied during the rebuild");
    clear_sums();
    cutoff();
    step(3);
    run_walk(entries);
    check_walk("walk after the rebuild", entries, order, -1);
    check(sum_uncorrectable == 0, "uncorrectable count after the rebuild");

    // -------------------------------------------------------------------------
    // Kept entry and demand errors
    // -------------------------------------------------------------------------

    // Two flips in the kept entry of allocation 2. Its rotation is dropped
    // and the lists are rebuilt, so allocation 0 leads the next walk.
    inject_now(KEPT_FIRST, 2, 1, 9, 1'b1);
    clear_sums();
    send_rotation(2, 5);
    step(600);
    check(sum_uncorrectable == 1 && first_instance == 70 && first_word == 2, $sformatf(
          "bad kept entry counted %0d, first %0d word %0d",
          sum_uncorrectable,
          first_instance,
          first_word
          ));
    busy[0] = 1'b0;
    step(4);

    // Two flips in the demand word of allocation 2, read as 0 by the walk
    inject_now(DEMAND_FIRST, 2, 5, 30, 1'b1);
    clear_sums();
    rebuild_order(order);
    cutoff();
    step(3);
    run_walk(entries);
    check_walk("walk after the kept entry rebuild", entries, order, 2);
    check(
        sum_uncorrectable == 1 && first_instance == 58 && first_word == 2, $sformatf(
        "bad demand counted %0d, first %0d word %0d", sum_uncorrectable, first_instance, first_word
        ));

    // -------------------------------------------------------------------------
    // Landing cycle of the demand RAM
    // -------------------------------------------------------------------------

    // Three write-back words of one allocation back to back, and a host read
    // of another in the landing cycle of its write-back
    send_writeback(1, 10);
    send_writeback(1, 20);
    send_writeback(1, 30);
    demand_of[1] = demand_of[1] - 60;
    send_writeback(3, 5);
    step(2);
    host_read_valid = 1'b1;
    host_read_alloc = 3;
    host_read_word  = 1'b0;
    do begin
      @(posedge i_clk);
    end while (!host_read_done);
    check(host_read_data[23:0] == 24'(demand_of[3] - 5), $sformatf(
          "host read in the landing cycle gave %0d, expected %0d",
          host_read_data[23:0],
          demand_of[3] - 5
          ));
    step();
    host_read_valid = 1'b0;
    demand_of[3] = demand_of[3] - 5;
    host_read(1, 0, read_data, read_error);
    check(!read_error && read_data[23:0] == 24'(demand_of[1]), $sformatf(
          "demand after three write-back words %0d, expected %0d", read_data[23:0], demand_of[1]));
    check(seen_landing_reads > 0, "no read met a landing cycle");
    busy[0] = 1'b0;
    step(4);

    // -------------------------------------------------------------------------
    // Host read of a bad flight word, and a report that rewrites it
    // -------------------------------------------------------------------------

    inject_now(FLIGHT_FIRST, 3, 0, 1, 1'b1);
    clear_sums();
    host_read(3, 1, read_data, read_error);
    check(read_error && read_data == '0, "host read of a bad flight word");
    check(
        sum_uncorrectable == 1 && first_instance == 62 && first_word == 3, $sformatf(
        "bad flight counted %0d, first %0d word %0d", sum_uncorrectable, first_instance, first_word
        ));
    send_report(3, 50);
    demand_of[3] = 50;
    step(4);
    clear_sums();
    host_read(3, 1, read_data, read_error);
    check(!read_error && read_data[15:0] == '0, "flight word rewritten whole by a report");
    host_read(3, 0, read_data, read_error);
    check(!read_error && read_data[23:0] == 24'd50, "demand written by the report");
    check(sum_uncorrectable == 0, "uncorrectable count after the rewrite");

    // -------------------------------------------------------------------------
    // Walk read in the landing cycle
    // -------------------------------------------------------------------------

    // A report of the walk's head taken in the cycle before the cutoff is
    // written in the cycle before the walk begins, so the walk reads its
    // demand word in the landing cycle.
    step(4);
    landing_before           = seen_landing_reads;
    report_valid[0]          = 1'b1;
    report_data[0]           = '0;
    report_data[0].alloc     = ALLOC_W'(order[0]);
    report_data[0].occupancy = OCC_W'(88);
    step();
    report_valid[0]        = 1'b0;
    frame_status[0].cutoff = 1'b1;
    busy[0]                = 1'b1;
    step();
    frame_status[0].cutoff = 1'b0;
    walk_start             = 1'b1;
    step();
    walk_start = 1'b0;
    demand_of[order[0]] = 88;
    run_walk(entries, 1'b0);
    check_walk("walk from the landing cycle", entries, order, 2);
    check(seen_landing_reads == landing_before + 1, "walk did not read in the landing cycle");
    busy[0] = 1'b0;

    // -------------------------------------------------------------------------
    // Placer reads of the hint RAM
    // -------------------------------------------------------------------------

    // After a frame start to count 1, a hint of allocation 5 belongs to the
    // next cutoff, in slot 1, at word {port 0, slot 1, alloc 5}. Allocation 6
    // has no hint, so its bad word is neither used nor counted. The window of
    // allocation 5 comes with a copy that ends before the hint.
    step(4);
    frame_status[0].frame_start = 1'b1;
    frame_status[0].count       = 16'd1;
    step();
    frame_status[0].frame_start = 1'b0;
    step(8);
    bank_swap[0] = 1'b1;
    step();
    bank_swap[0]  = 1'b0;
    lc_copy_valid = 1'b1;
    lc_copy_alloc = ALLOC_W'(5);
    step();
    lc_copy_valid = 1'b0;
    copy_onu(ALLOCS - 1, 0);
    hint_valid      = 1'b1;
    hint_data       = '0;
    hint_data.alloc = ALLOC_W'(5);
    hint_data.words = WORD_W'(33);
    step();
    hint_valid = 1'b0;
    step(4);
    cutoff();
    step(4);
    busy[0] = 1'b0;
    step(4);
    hint_read_valid = 1'b1;
    hint_read_alloc = ALLOC_W'(5);
    step();
    hint_read_valid = 1'b0;
    check(hint_read_words == WORD_W'(33), $sformatf("latched hint %0d, expected 33", hint_read_words
          ));
    inject_now(HINT_RAM, 512 + 5, 2, 9, 1'b1);
    inject_now(HINT_RAM, 512 + 6, 2, 9, 1'b1);
    clear_sums();
    hint_read_valid = 1'b1;
    hint_read_alloc = ALLOC_W'(5);
    step();
    hint_read_alloc = ALLOC_W'(6);
    check(hint_read_words == '0, "bad hint word not read as 0");
    step();
    hint_read_valid = 1'b0;
    check(hint_read_words == '0, "allocation without a hint not read as 0");
    step(2);
    check(sum_uncorrectable == 1 && first_instance == 74 && first_word == 512 + 5, $sformatf(
          "placer reads counted %0d, first %0d word %0d",
          sum_uncorrectable,
          first_instance,
          first_word
          ));

    // -------------------------------------------------------------------------
    // Unlink of an ONU's last entry
    // -------------------------------------------------------------------------

    // Allocation 3 is the tail of ONU 5's list 1, 2, 3. Its unlink writes the
    // link of its predecessor 2, as every unlink with a kept predecessor
    // does, so a flip left in that word is cleared.
    inject_now(LINK_FIRST, 2, 3, 0, 1'b0);
    busy[0] = 1'b0;
    step(4);
    seen_link_writes = 0;
    seen_link_corrected = 0;
    unlink_of[3] = 1'b1;
    cutoff();
    step(3);
    run_walk(entries);
    unlink_of[3] = 1'b0;
    linked_of[3] = 1'b0;
    check(seen_link_corrected == 1, $sformatf(
          "walk counted %0d corrected lanes in link word 2, expected 1", seen_link_corrected));
    check(seen_link_writes == 1, $sformatf(
          "unlink of the tail wrote the predecessor's link %0d times, expected 1",
          seen_link_writes));
    flips[LINK_FIRST][2] = 0;
    busy[0] = 1'b0;
    step(4);

    step(10);
    check(seen_first_kept > 0, "no first kept entry of an ONU written");
    $display("tb_ingress_ecc: %0d landing reads, rebuild of %0d cycles", seen_landing_reads,
             rebuild_cycles);
    o_done = 1'b1;
  end

endmodule
