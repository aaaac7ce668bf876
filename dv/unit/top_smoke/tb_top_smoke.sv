// =============================================================================
// tb_top_smoke.sv : top-level smoke test, one port and one grant
// =============================================================================

module tb_top_smoke;

  timeunit 1ps; timeprecision 1ps;

  import gdb_pkg::*;

  // ===========================================================================
  // Test settings
  // ===========================================================================

  localparam int unsigned P = NUM_PORTS;
  localparam int unsigned PORT = 0;
  localparam int unsigned ONU = 5;
  localparam int unsigned ALLOC = 9;
  localparam int unsigned PROFILE = 1;

  // Port settings
  localparam int unsigned CUTOFF = 20000;
  localparam int unsigned DEADLINE = 30000;
  localparam int unsigned EQD_MAX = 100;
  localparam int unsigned MIN_GRANT = 4;
  localparam int unsigned REPORT_WORDS = 2;
  localparam int unsigned MGMT_WORDS = 3;
  localparam int unsigned POLL_LOG2 = 4;
  localparam int unsigned POLL_SLOTS = 1;
  localparam int unsigned STALE_FRAMES = 2;
  localparam int unsigned PROBE_WORDS = 6;

  // Profile, ONU and allocation
  localparam int unsigned GUARD = 4;
  localparam int unsigned PREAMBLE = 8;
  localparam int unsigned DELIMITER = 4;
  localparam int unsigned EQD = 40;
  localparam int unsigned PEAK_RATE = 1000;
  localparam int unsigned PEAK_DEPTH = 10000;
  localparam int unsigned WEIGHT = 1;
  localparam int unsigned OCCUPANCY = 100;
  localparam int unsigned REPORT_POSITION = 1000;

  // Register map (section 5.2 to 5.5)
  localparam logic [19:0] BLOCK_ID_ADDR = 20'h0_0000;
  localparam logic [19:0] STATUS_ADDR = 20'h0_0014;
  localparam logic [19:0] PORT_BASE = 20'h4_0000 + 20'(PORT) * 20'h1_0000;
  localparam logic [19:0] PORT_ENABLE_ADDR = PORT_BASE + 20'h000;
  localparam logic [19:0] TIMING_ADDR = PORT_BASE + 20'h004;
  localparam logic [19:0] EQD_MAX_ADDR = PORT_BASE + 20'h008;
  localparam logic [19:0] GRANT_SIZES_ADDR = PORT_BASE + 20'h00C;
  localparam logic [19:0] POLL_ADDR = PORT_BASE + 20'h010;
  localparam logic [19:0] PROBE_ADDR = PORT_BASE + 20'h014;
  localparam logic [19:0] COMMIT_ADDR = PORT_BASE + 20'h040;
  localparam logic [19:0] COMMIT_STATUS_ADDR = PORT_BASE + 20'h044;
  localparam logic [19:0] PROFILE_ADDR = PORT_BASE + 20'h100 + 20'(4 * PROFILE);
  localparam logic [19:0] ONU_ADDR = PORT_BASE + 20'h400 + 20'(4 * ONU);
  localparam logic [19:0] LIVE_ADDR = PORT_BASE + 20'h800 + 20'(8 * ONU);
  localparam logic [19:0] SLA_ADDR = PORT_BASE + 20'h4000 + 20'(32 * ALLOC);

  localparam logic [31:0] BLOCK_ID = 32'h4744_4241;
  localparam int unsigned SWEEP_CYCLES = 512;
  localparam int unsigned COMMIT_DONE = 2;
  localparam int unsigned COMMIT_REJECTED = 3;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic                                i_clk;
  logic                                i_rst_n;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [APB_ADDR_W-1:0]               paddr;
  logic [APB_DATA_W-1:0]               pwdata;
  logic [APB_DATA_W-1:0]               prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;
  logic [         P-1:0]               frame_sync;
  logic [         P-1:0]               report_valid;
  logic [         P-1:0]               report_ready;
  logic [         P-1:0][REPORT_W-1:0] report_data;
  logic [         P-1:0]               burst_event_ready;
  logic [         P-1:0]               grant_valid;
  logic [         P-1:0][STREAM_W-1:0] grant_data;
  logic [         P-1:0]               grant_last;
  logic [         P-1:0]               grant_fallback;
  logic                                hint_ready;

  // 3,215 ps period, 311.04 MHz
  initial begin
    i_clk = 1'b0;
    forever begin
      #1607 i_clk = 1'b1;
      #1608 i_clk = 1'b0;
    end
  end

  gdb_top dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (4'hF),
      .i_pprot            (3'd0),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_irq              (irq),
      .i_frame_sync       (frame_sync),
      .i_report_valid     (report_valid),
      .o_report_ready     (report_ready),
      .i_report_data      (report_data),
      .i_burst_event_valid('0),
      .o_burst_event_ready(burst_event_ready),
      .i_burst_event_data ('0),
      .o_grant_valid      (grant_valid),
      .i_grant_ready      ('1),
      .o_grant_data       (grant_data),
      .o_grant_last       (grant_last),
      .o_grant_fallback   (grant_fallback),
      .i_hint_valid       (1'b0),
      .o_hint_ready       (hint_ready),
      .i_hint_data        ('0)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb_top_smoke: FAIL %s", what);
    end
  endtask

  // ===========================================================================
  // APB host
  // ===========================================================================

  task automatic apb_access(input logic write, input logic [19:0] address, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic error);
    @(posedge i_clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= wdata;
    @(posedge i_clk);
    penable <= 1'b1;
    do begin
      @(posedge i_clk);
    end while (!pready);
    rdata = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] address, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    apb_access(1'b1, address, wdata, rdata, error);
    if (error) begin
      failed++;
      $display("tb_top_smoke: FAIL write of 0x%05h answered with PSLVERR", address);
    end
  endtask

  task automatic apb_read(input logic [19:0] address, output logic [31:0] rdata);
    logic error;
    apb_access(1'b0, address, '0, rdata, error);
    if (error) begin
      failed++;
      $display("tb_top_smoke: FAIL read of 0x%05h answered with PSLVERR", address);
    end
  endtask

  // ===========================================================================
  // Framer
  // ===========================================================================

  logic        sync_running;
  int unsigned phase;
  int unsigned position;
  int unsigned frames;

  // The pulse falls where the timer's position reads FRAME_WORDS - 1, and
  // the timer runs one cycle behind it (section 4.1), so position is the
  // timer's word position and frames its superframe count.
  always @(posedge i_clk) begin
    if (!sync_running) begin
      phase  <= 0;
      frames <= 0;
    end else begin
      phase <= (phase == FRAME_WORDS - 1) ? 0 : phase + 1;
      if (phase == 0) begin
        frames <= frames + 1;
      end
    end
  end

  always_comb begin
    frame_sync       = '0;
    frame_sync[PORT] = sync_running && (phase == 0);
    position         = (phase == 0) ? FRAME_WORDS - 1 : phase - 1;
  end

  // ===========================================================================
  // Grant streams
  // ===========================================================================

  grant_t      grants         [$];
  bit          lasts          [$];
  bit          fallbacks      [$];
  int unsigned grant_cycle    [$];
  int unsigned other_grants;
  int unsigned cycle;
  int unsigned deadline_cycle;

  always @(posedge i_clk) begin
    cycle <= i_rst_n ? cycle + 1 : 0;
    if (i_rst_n) begin
      for (int port = 0; port < P; port++) begin
        if (grant_valid[port]) begin
          if (port == PORT) begin
            grants.push_back(grant_t'(grant_data[port]));
            lasts.push_back(grant_last[port]);
            fallbacks.push_back(grant_fallback[port]);
            grant_cycle.push_back(cycle);
          end else begin
            other_grants++;
          end
        end
      end
    end
  end

  // Every ready is low until the initialization sweep ends (section 17.2).
  int unsigned sweep_ready_seen;

  always @(posedge i_clk) begin
    if (i_rst_n && (cycle < SWEEP_CYCLES)
        && ((report_ready != '0) || (burst_event_ready != '0) || hint_ready)) begin
      sweep_ready_seen++;
    end
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    logic        [31:0] rdata;
    int unsigned        polls;
    grant_t             expected;

    passed           = 0;
    failed           = 0;
    other_grants     = 0;
    sweep_ready_seen = 0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    report_valid     = '0;
    report_data      = '0;
    sync_running     = 1'b0;
    i_rst_n          = 1'b0;
    repeat (10) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Sweep, then identification
    apb_read(STATUS_ADDR, rdata);
    check(rdata[0] == 1'b1, "STATUS ready after the sweep");
    check(cycle >= SWEEP_CYCLES, $sformatf(
          "first access served in cycle %0d, within the sweep", cycle));
    check(sweep_ready_seen == 0, "a stream ready was high during the sweep");
    apb_read(BLOCK_ID_ADDR, rdata);
    check(rdata == BLOCK_ID, $sformatf("BLOCK_ID reads 0x%08h", rdata));

    // Shadow tables of the port (sections 5.4 and 6.1)
    apb_write(TIMING_ADDR, {16'(DEADLINE), 16'(CUTOFF)});
    apb_write(EQD_MAX_ADDR, 32'(EQD_MAX));
    apb_write(GRANT_SIZES_ADDR, {8'(MGMT_WORDS), 8'(REPORT_WORDS), 16'(MIN_GRANT)});
    apb_write(POLL_ADDR, {8'd0, 8'(STALE_FRAMES), 8'(POLL_SLOTS), 4'(POLL_LOG2), 4'(POLL_LOG2)});
    apb_write(PROBE_ADDR, 32'(PROBE_WORDS));
    apb_write(PROFILE_ADDR, {8'd0, 8'(DELIMITER), 8'(PREAMBLE), 8'(GUARD)});
    apb_write(ONU_ADDR, {1'b1, 11'd0, 4'd0, 8'd0, 6'd0, 2'(PROFILE)});
    apb_write(SLA_ADDR + 20'h00, {1'b1, 1'b1, 2'(TIER_NON_ASSURED), 5'd0, 7'(ONU), 16'd0});
    apb_write(SLA_ADDR + 20'h04, 32'd0);
    apb_write(SLA_ADDR + 20'h08, {16'(PEAK_RATE), 16'd0});
    apb_write(SLA_ADDR + 20'h0C, {8'(WEIGHT), 4'd0, 20'(PEAK_DEPTH)});
    apb_write(SLA_ADDR + 20'h10, 32'd0);
    apb_write(PORT_ENABLE_ADDR, 32'd1);

    // Commit, which swaps at once because the port is out of sync
    apb_write(COMMIT_ADDR, 32'd1);
    polls = 0;
    do begin
      apb_read(COMMIT_STATUS_ADDR, rdata);
      polls++;
    end while ((rdata[1:0] != COMMIT_DONE) && (rdata[1:0] != COMMIT_REJECTED) && (polls < 20000));
    check(rdata[1:0] == COMMIT_DONE, $sformatf(
          "commit ends rejected, error %0d entry %0d", rdata[12:8], rdata[24:16]));

    // The ONU is ranged, at a delay below eqd_max (section 5.5)
    apb_write(LIVE_ADDR, {7'd0, 1'b1, 7'd0, 17'(EQD)});
    apb_read(LIVE_ADDR, rdata);
    check((rdata[24] == 1'b1) && (rdata[16:0] == 17'(EQD)), "live state of the ONU");

    // Frame 1 starts one cycle after the first pulse
    sync_running <= 1'b1;
    wait (frames == 1 && position == REPORT_POSITION);
    @(posedge i_clk);
    report_valid[PORT]       <= 1'b1;
    report_data[PORT]        <= '0;
    report_data[PORT][39:16] <= 24'(OCCUPANCY);
    report_data[PORT][8:0]   <= 9'(ALLOC);
    do begin
      @(posedge i_clk);
    end while (!report_ready[PORT]);
    report_valid[PORT] <= 1'b0;

    // The list for frame 2 streams after the deadline of frame 1
    wait (frames == 1 && position == DEADLINE);
    deadline_cycle = cycle;
    check(grants.size() == 0, $sformatf("%0d grants streamed before the deadline", grants.size()));
    repeat (GRANTS_PER_LIST + 16) @(posedge i_clk);

    // Section 8: d = 100, no assured rate, so x = 100 in the non-assured
    // tier, which is served whole. Section 10: the burst opens at receive
    // position 0 with the overhead 4 + 8 + 4, so r = 16 and the start is
    // r + eqd_max - eqd. The list governs frame 2, which gives the tag.
    expected                = '0;
    expected.alloc          = ALLOC_W'(ALLOC);
    expected.onu            = ONU_W'(ONU);
    expected.start          = START_W'(GUARD + PREAMBLE + DELIMITER + EQD_MAX - EQD);
    expected.size           = WORD_W'(OCCUPANCY);
    expected.profile        = PROFILE_W'(PROFILE);
    expected.report         = 1'b1;
    expected.mgmt           = 1'b0;
    expected.first_of_burst = 1'b1;
    expected.last_of_burst  = 1'b1;
    expected.fallback       = 1'b0;
    expected.kind           = GRANT_DYNAMIC;
    expected.frame_tag      = TAG_W'(2);

    check(grants.size() == 1, $sformatf(
          "%0d grants streamed for the port, 1 expected", grants.size()));
    if (grants.size() >= 1) begin
      check(grants[0] == expected, $sformatf("grant %h, expected %h", grants[0], expected));
      check(lasts[0] == 1'b1, "o_grant_last with the only entry");
      check(fallbacks[0] == 1'b0, "o_grant_fallback low");
      check(grant_cycle[0] > deadline_cycle, "grant streamed after the deadline");
      check(grant_cycle[0] <= deadline_cycle + 1 + 8, $sformatf(
            "grant streamed %0d cycles after the deadline", grant_cycle[0] - deadline_cycle));
    end
    check(other_grants == 0, $sformatf("%0d grants on other ports", other_grants));
    check(!irq, "no interrupt");

    $display("tb_top_smoke: %0d passed, %0d failed", passed, failed);
    if (failed > 0) begin
      $fatal(1, "tb_top_smoke: failures");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("tb_top_smoke: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_top_smoke: watchdog time-out");
  end

endmodule
