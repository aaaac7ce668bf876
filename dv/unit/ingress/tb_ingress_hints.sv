// =============================================================================
// tb_ingress_hints.sv : hint window checks around a configuration copy
// =============================================================================

module tb_ingress_hints (
    input  logic i_clk,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import gdb_pkg::*;

  localparam int unsigned PORTS = 4;
  localparam int unsigned ALLOCS = 128;
  localparam int unsigned ONUS = 16;
  localparam int unsigned INIT_CYCLES = 2 * GRANTS_PER_LIST;
  localparam int unsigned REPORT_LIMIT = 20;

  // The copy port swaps banks, the other port only takes hints
  localparam int unsigned COPY_PORT = 1;
  localparam int unsigned OTHER_PORT = 2;

  // Cycles from the swap pulse to the first copy word (specification,
  // section 6.8)
  localparam int unsigned COPY_DELAY = 4;

  int unsigned cycle;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      o_passed++;
    end else begin
      o_failed++;
      if (o_failed <= REPORT_LIMIT) begin
        $display("tb_ingress_hints: cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                        rst_n;
  frame_status_t [  PORTS-1:0] frame_status;
  logic          [  PORTS-1:0] busy;
  logic                        hint_valid;
  logic                        hint_ready;
  hint_t                       hint_data;
  logic          [  PORTS-1:0] bank_swap;
  logic                        sla_copy_valid;
  logic          [ PORT_W-1:0] sla_copy_port;
  logic          [ALLOC_W-1:0] sla_copy_alloc;
  logic                        lc_copy_valid;
  logic          [ PORT_W-1:0] lc_copy_port;
  logic          [ALLOC_W-1:0] lc_copy_alloc;
  logic                        hint_read_valid;
  logic          [ PORT_W-1:0] hint_read_port;
  logic          [ALLOC_W-1:0] hint_read_alloc;
  logic          [ WORD_W-1:0] hint_read_words;
  logic                        hint_malformed;
  logic          [  PORTS-1:0] hint_dropped;
  logic                        ram_active;
  logic                        init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  gdb_report_ingress #(
      .PORTS      (PORTS),
      .ALLOCS     (ALLOCS),
      .ONUS       (ONUS),
      .INIT_CYCLES(INIT_CYCLES)
  ) dut (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_sleep_occupancy   (!ram_active && init_done),
      .i_frame_status      (frame_status),
      .i_port_cfg          ('0),
      .i_busy              (busy),
      .i_alloc_enable      ('0),
      .i_alloc_assured     ('0),
      .i_report_valid      ('0),
      .o_report_ready      (),
      .i_report_data       ('0),
      .i_hint_valid        (hint_valid),
      .o_hint_ready        (hint_ready),
      .i_hint_data         (hint_data),
      .i_activate_valid    (1'b0),
      .o_activate_ready    (),
      .i_activate_port     ('0),
      .i_activate_alloc    ('0),
      .i_bank_swap         (bank_swap),
      .i_sla_copy_valid    (sla_copy_valid),
      .i_sla_copy_port     (sla_copy_port),
      .i_sla_copy_alloc    (sla_copy_alloc),
      .i_sla_copy_reporting(1'b0),
      .i_sla_copy_onu      ('0),
      .i_lc_copy_valid     (lc_copy_valid),
      .i_lc_copy_port      (lc_copy_port),
      .i_lc_copy_alloc     (lc_copy_alloc),
      .i_walk_start        (1'b0),
      .i_walk_start_port   ('0),
      .o_walk_valid        (),
      .o_walk_entry        (),
      .o_walk_empty        (),
      .o_cut_applied       (),
      .i_decision_valid    (1'b0),
      .i_decision          ('0),
      .i_writeback_valid   (1'b0),
      .o_writeback_ready   (),
      .i_writeback_port    ('0),
      .i_writeback         ('0),
      .i_rotation_valid    (1'b0),
      .o_rotation_ready    (),
      .i_rotation_port     ('0),
      .i_rotation_left_out (1'b0),
      .i_rotation_onu      ('0),
      .i_rotation_alloc    ('0),
      .i_hint_read_valid   (hint_read_valid),
      .i_hint_read_port    (hint_read_port),
      .i_hint_read_alloc   (hint_read_alloc),
      .o_hint_read_words   (hint_read_words),
      .i_host_read_valid   (1'b0),
      .i_host_read_port    ('0),
      .i_host_read_alloc   ('0),
      .i_host_read_word    (1'b0),
      .o_host_read_done    (),
      .o_host_read_data    (),
      .o_host_read_error   (),
      .o_written_valid     (),
      .o_written_onu       (),
      .o_written_occupancy (),
      .o_report_malformed  (),
      .o_hint_malformed    (hint_malformed),
      .o_hint_dropped      (hint_dropped),
      .o_active            (),
      .o_ram_active        (ram_active),
      .o_init_done         (init_done),
      .i_scrub_slot        (1'b0),
      .i_scrub_start       (1'b0),
      .i_inject_valid      (1'b0),
      .i_inject_instance   ('0),
      .i_inject_word       ('0),
      .i_inject_lane       ('0),
      .i_inject_first      ('0),
      .i_inject_second     ('0),
      .i_inject_two        (1'b0),
      .o_inject_done       (),
      .o_ecc_corrected     (),
      .o_ecc_uncorrectable (),
      .o_ecc_first_valid   (),
      .o_ecc_first_instance(),
      .o_ecc_first_word    (),
      .o_ecc_first_lane    (),
      .o_scrub_writes      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Counts
  // ===========================================================================

  int dropped[PORTS];
  int malformed;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        dropped[port] += hint_dropped[port];
      end
      malformed += hint_malformed;
    end
  end

  // ===========================================================================
  // Steps
  // ===========================================================================

  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge i_clk);
  endtask

  // Offers a hint in the next cycle, which takes it because the ready is high
  task automatic offer(int port, int alloc, int words);
    hint_valid      = 1'b1;
    hint_data       = '0;
    hint_data.port  = PORT_W'(port);
    hint_data.alloc = ALLOC_W'(alloc);
    hint_data.words = WORD_W'(words);
  endtask

  task automatic send_hint(int port, int alloc, int words);
    offer(port, alloc, words);
    step();
    hint_valid = 1'b0;
  endtask

  task automatic frame_start(int port, int count);
    frame_status[port].frame_start = 1'b1;
    frame_status[port].count       = 16'(count);
    step();
    frame_status[port].frame_start = 1'b0;
  endtask

  // The solve's busy rises with the cutoff and ends the freeze when it falls
  task automatic cutoff(int port);
    frame_status[port].cutoff = 1'b1;
    busy[port]                = 1'b1;
    step();
    frame_status[port].cutoff = 1'b0;
  endtask

  // Copy words of the copy port. Each planned window word and hint goes with
  // the SLA entry of its plan.
  typedef struct {
    int entry;
    int port;
    int alloc;
    int words;
  } plan_t;

  plan_t windows[$];
  plan_t hints  [$];

  task automatic swap(int port);
    bank_swap[port] = 1'b1;
    step();
    bank_swap[port] = 1'b0;
  endtask

  task automatic run_copy();
    for (int entry = 0; entry < ALLOCS; entry++) begin
      sla_copy_valid = 1'b1;
      sla_copy_port  = PORT_W'(COPY_PORT);
      sla_copy_alloc = ALLOC_W'(entry);
      lc_copy_valid  = 1'b0;
      hint_valid     = 1'b0;
      foreach (windows[index]) begin
        if (windows[index].entry == entry) begin
          lc_copy_valid = 1'b1;
          lc_copy_port  = PORT_W'(COPY_PORT);
          lc_copy_alloc = ALLOC_W'(windows[index].alloc);
        end
      end
      foreach (hints[index]) begin
        if (hints[index].entry == entry) begin
          offer(hints[index].port, hints[index].alloc, hints[index].words);
        end
      end
      step();
    end
    sla_copy_valid = 1'b0;
    lc_copy_valid  = 1'b0;
    hint_valid     = 1'b0;
    windows.delete();
    hints.delete();
  endtask

  task automatic read_hint(int port, int alloc, int words, string what);
    hint_read_valid = 1'b1;
    hint_read_port  = PORT_W'(port);
    hint_read_alloc = ALLOC_W'(alloc);
    step();
    hint_read_valid = 1'b0;
    check(hint_read_words == WORD_W'(words), $sformatf(
          "%s: port %0d allocation %0d read %0d, expected %0d",
          what,
          port,
          alloc,
          hint_read_words,
          words
          ));
  endtask

  task automatic check_drops(int copy_port_drops, int other_port_drops, string what);
    check(
        (dropped[COPY_PORT] == copy_port_drops) && (dropped[OTHER_PORT] == other_port_drops)
            && (dropped[0] == 0) && (dropped[3] == 0) && (malformed == 0),
        $sformatf(
        "%s: %0d and %0d hints dropped on ports %0d and %0d, %0d malformed, expected %0d and %0d",
        what,
        dropped[COPY_PORT],
        dropped[OTHER_PORT],
        COPY_PORT,
        OTHER_PORT,
        malformed,
        copy_port_drops,
        other_port_drops
        ));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    o_done          = 1'b0;
    o_passed        = 0;
    o_failed        = 0;
    cycle           = 0;
    malformed       = 0;
    rst_n           = 1'b0;
    frame_status    = '0;
    busy            = '0;
    hint_valid      = 1'b0;
    hint_data       = '0;
    bank_swap       = '0;
    sla_copy_valid  = 1'b0;
    sla_copy_port   = '0;
    sla_copy_alloc  = '0;
    lc_copy_valid   = 1'b0;
    lc_copy_port    = '0;
    lc_copy_alloc   = '0;
    hint_read_valid = 1'b0;
    hint_read_port  = '0;
    hint_read_alloc = '0;
    for (int port = 0; port < PORTS; port++) begin
      dropped[port] = 0;
      frame_status[port].in_sync = 1'b1;
    end

    step(4);
    rst_n = 1'b1;
    while (!init_done) step();
    step();

    // Old bank of the copy port, with windows for allocations 40 and 20
    swap(COPY_PORT);
    step(COPY_DELAY - 1);
    windows.push_back('{entry: 0, port: COPY_PORT, alloc: 40, words: 0});
    windows.push_back('{entry: 1, port: COPY_PORT, alloc: 20, words: 0});
    run_copy();
    step(4);

    // Frame 0 cuts off. Hints taken in the cutoff cycle and after it belong
    // to the cutoff of frame 1 and are stored unchecked.
    frame_start(COPY_PORT, 0);
    step(4);
    offer(COPY_PORT, 42, 421);
    cutoff(COPY_PORT);
    hint_valid = 1'b0;
    step(2);
    send_hint(COPY_PORT, 41, 411);
    step(4);
    busy[COPY_PORT] = 1'b0;
    step(4);
    check_drops(0, 0, "hints after the cutoff");

    // Frame 1 swaps banks. The hint of the frame start cycle is checked in
    // the pulse cycle and the one of the pulse cycle during the copy, so
    // both are stored.
    frame_status[COPY_PORT].frame_start = 1'b1;
    frame_status[COPY_PORT].count       = 16'd1;
    offer(COPY_PORT, 30, 301);
    step();
    frame_status[COPY_PORT].frame_start = 1'b0;

    // New bank with windows for allocations 40 and 30, whose words come after
    // their hints. Of the hints during the copy, none is dropped, except on
    // the other port and after the last SLA entry.
    bank_swap[COPY_PORT] = 1'b1;
    offer(COPY_PORT, 31, 311);
    step();
    bank_swap[COPY_PORT] = 1'b0;
    hint_valid           = 1'b0;
    step(COPY_DELAY - 1);
    windows.push_back('{entry: 20, port: COPY_PORT, alloc: 40, words: 0});
    windows.push_back('{entry: 21, port: COPY_PORT, alloc: 30, words: 0});
    hints.push_back('{entry: 10, port: COPY_PORT, alloc: 40, words: 401});
    hints.push_back('{entry: 11, port: COPY_PORT, alloc: 50, words: 501});
    hints.push_back('{entry: 12, port: OTHER_PORT, alloc: 50, words: 502});
    hints.push_back('{entry: ALLOCS - 2, port: COPY_PORT, alloc: 52, words: 521});
    hints.push_back('{entry: ALLOCS - 1, port: COPY_PORT, alloc: 51, words: 511});
    run_copy();
    step();
    check_drops(1, 1, "hints during the copy");

    // After the copy the bits are the new bank's, so a hint without a window
    // is dropped, also one whose window only the old bank had
    step(4);
    send_hint(COPY_PORT, 60, 601);
    send_hint(COPY_PORT, 20, 201);
    step(2);
    check_drops(3, 1, "hints after the copy");

    // Cutoff of frame 1, with hints for frame 2 in its cycle and after it
    step(4);
    offer(COPY_PORT, 70, 701);
    cutoff(COPY_PORT);
    hint_valid = 1'b0;
    step(2);
    send_hint(COPY_PORT, 71, 711);
    step(4);
    check_drops(3, 1, "hints after the second cutoff");

    read_hint(COPY_PORT, 42, 421, "hint of the cutoff cycle");
    read_hint(COPY_PORT, 41, 411, "hint after the cutoff");
    read_hint(COPY_PORT, 30, 301, "hint of the frame start cycle");
    read_hint(COPY_PORT, 31, 311, "hint of the pulse cycle");
    read_hint(COPY_PORT, 40, 401, "hint ahead of its window word");
    read_hint(COPY_PORT, 50, 501, "hint without a window during the copy");
    read_hint(COPY_PORT, 52, 521, "hint checked with the last SLA entry");
    read_hint(COPY_PORT, 51, 0, "hint checked after the last SLA entry");
    read_hint(COPY_PORT, 60, 0, "hint without a window after the copy");
    read_hint(COPY_PORT, 20, 0, "hint with an old window only");
    read_hint(COPY_PORT, 70, 0, "hint of the next cutoff");
    read_hint(OTHER_PORT, 50, 0, "hint of the other port");
    busy[COPY_PORT] = 1'b0;
    step(4);

    // Frame 2 has no swap. A hint with a window is checked and stored, and
    // the hints taken from the cutoff of frame 1 on are latched.
    frame_start(COPY_PORT, 2);
    step(4);
    send_hint(COPY_PORT, 40, 402);
    step(4);
    cutoff(COPY_PORT);
    step(4);
    read_hint(COPY_PORT, 70, 701, "hint of the cutoff cycle, next frame");
    read_hint(COPY_PORT, 71, 711, "hint after the cutoff, next frame");
    read_hint(COPY_PORT, 40, 402, "hint with a window");
    read_hint(COPY_PORT, 30, 0, "hint of the frame before");
    busy[COPY_PORT] = 1'b0;
    step(4);
    check_drops(3, 1, "end");

    o_done = 1'b1;
  end

endmodule
