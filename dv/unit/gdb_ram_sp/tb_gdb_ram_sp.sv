// =============================================================================
// tb_gdb_ram_sp.sv : random access to flop and macro RAM shapes
// =============================================================================

module tb_gdb_ram_sp;

  // Shapes: flops, one macro, a column of rows, rows and columns with a
  // partial last row, and a single wide row
  localparam int unsigned LANES = 5;
  localparam int unsigned LANE_DEPTH[LANES] = '{16, 256, 1024, 600, 64};
  localparam int unsigned LANE_WIDTH[LANES] = '{8, 32, 39, 48, 100};
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned RANDOM_W = 128;

  logic               clk;
  int unsigned        cycles;
  int unsigned        cycle;
  wire         [31:0] lane_passed[LANES];
  wire         [31:0] lane_failed[LANES];
  wire                lane_done  [LANES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic logic [RANDOM_W-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DEPTH = LANE_DEPTH[lane];
    localparam int unsigned WIDTH = LANE_WIDTH[lane];
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    typedef enum logic [1:0] {
      FILL,
      RANDOM,
      DONE
    } phase_e;

    logic                     sleep;
    logic                     enable;
    logic                     write;
    logic        [ADDR_W-1:0] addr;
    logic        [ WIDTH-1:0] wdata;
    logic        [ WIDTH-1:0] rdata;

    logic        [ WIDTH-1:0] model          [DEPTH];
    logic        [ WIDTH-1:0] expected;
    bit                       expected_valid;
    phase_e                   phase;
    int unsigned              fill_index;
    int unsigned              sleep_left;
    int unsigned              passed;
    int unsigned              failed;

    gdb_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk   (clk),
        .i_sleep (sleep),
        .i_enable(enable),
        .i_write (write),
        .i_addr  (addr),
        .i_wdata (wdata),
        .o_rdata (rdata)
    );

    function automatic void check(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR lane %0d (%0dx%0d) cycle %0d: %s", lane, DEPTH, WIDTH, cycle, what);
        end
      end
    endfunction

    initial begin
      sleep          = 1'b0;
      enable         = 1'b0;
      write          = 1'b0;
      addr           = '0;
      wdata          = '0;
      expected       = '0;
      expected_valid = 1'b0;
      phase          = FILL;
      fill_index     = 0;
      sleep_left     = 0;
      passed         = 0;
      failed         = 0;
    end

    // Model: the read data of the last read holds through writes, idle
    // cycles and sleep
    always @(posedge clk) begin
      if (expected_valid) begin
        check(rdata === expected, $sformatf("read data %h, expected %h", rdata, expected));
      end
      if (enable && write) begin
        model[addr] = wdata;
      end
      if (enable && !write) begin
        expected       <= model[addr];
        expected_valid <= 1'b1;
      end
    end

    // Stimulus: write every word once, then random reads and writes with
    // spells of sleep in between
    always @(posedge clk) begin
      enable <= 1'b0;
      write  <= 1'b0;
      case (phase)
        FILL: begin
          enable     <= 1'b1;
          write      <= 1'b1;
          addr       <= ADDR_W'(fill_index);
          wdata      <= WIDTH'(random_word());
          fill_index <= fill_index + 1;
          if (fill_index == DEPTH - 1) begin
            phase <= RANDOM;
          end
        end
        RANDOM: begin
          if (sleep_left != 0) begin
            sleep_left <= sleep_left - 1;
            sleep      <= (sleep_left > 1);
          end else if ($urandom_range(0, 499) == 0) begin
            sleep_left <= $urandom_range(2, 20);
            sleep      <= 1'b1;
          end else begin
            enable <= ($urandom_range(0, 99) < 70);
            write  <= ($urandom_range(0, 99) < 40);
            addr   <= ADDR_W'($urandom_range(0, DEPTH - 1));
            wdata  <= WIDTH'(random_word());
          end
          if (cycle >= cycles) begin
            phase <= DONE;
          end
        end
        default: begin
        end
      endcase
    end

    assign lane_passed[lane] = passed;
    assign lane_failed[lane] = failed;
    assign lane_done[lane]   = (phase == DONE);
  end

  // ===========================================================================
  // End of test
  // ===========================================================================

  function automatic int unsigned total(input bit of_failed);
    int unsigned sum;
    sum = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      sum += of_failed ? lane_failed[lane] : lane_passed[lane];
    end
    return sum;
  endfunction

  function automatic bit all_done();
    for (int lane = 0; lane < LANES; lane++) begin
      if (!lane_done[lane]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    int unsigned passed;
    int unsigned failed;
    bit          finished;
    cycle = 0;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    fork
      begin
        while (!all_done()) begin
          @(posedge clk);
        end
      end
      begin
        #(20 * cycles + 100000);
      end
    join_any
    finished = all_done();
    repeat (2) @(posedge clk);
    passed = total(1'b0);
    failed = total(1'b1);
    if (!finished) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      failed++;
    end
    $display("tb_gdb_ram_sp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gdb_ram_sp failed");
    end
    $finish;
  end

endmodule
