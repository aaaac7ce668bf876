// =============================================================================
// tb_gdb_ram_sp.sv : random access, and code flips on the product shapes
// =============================================================================

module tb_gdb_ram_sp;

  import gdb_ram_code_tb_pkg::*;

  // Shapes: flops, one macro, a column of rows, rows and columns with a
  // partial last row, a single wide row, and an SLA column with the code,
  // whose flags must stay clear (0 is no code)
  localparam int unsigned LANES = 6;
  localparam int unsigned LANE_DEPTH[LANES] = '{16, 256, 1024, 600, 64, 512};
  localparam int unsigned LANE_WIDTH[LANES] = '{8, 32, 39, 48, 100, 32};
  localparam int unsigned LANE_CODE_W[LANES] = '{0, 0, 0, 0, 0, 32};
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned RANDOM_W = 128;

  // Code shapes: the protected RAMs of the specification on this wrapper and
  // a flop array, each with the decoder in the read cycle and after a stage.
  // The macro counts are those the specification gives.
  localparam int unsigned CODE_SHAPES = 4;
  localparam int unsigned CODE_RUNS = 2 * CODE_SHAPES;
  localparam string CODE_NAME[CODE_SHAPES] = '{
      "SLA column",
      "SLA size column",
      "grant list buffer",
      "flops"
  };
  localparam int unsigned CODE_DEPTH[CODE_SHAPES] = '{512, 512, 256, 16};
  localparam int unsigned CODE_WIDTH[CODE_SHAPES] = '{32, 16, 97, 32};
  localparam int unsigned CODE_LANE_W[CODE_SHAPES] = '{32, 16, 49, 32};
  localparam int unsigned CODE_MACROS[CODE_SHAPES] = '{5, 3, 1, 0};

  logic               clk;
  logic               rst_n;
  int unsigned        cycles;
  int unsigned        cycle;
  wire         [31:0] lane_passed[LANES];
  wire         [31:0] lane_failed[LANES];
  wire                lane_done  [LANES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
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
    localparam bit SECDED = LANE_CODE_W[lane] != 0;
    localparam int unsigned LANE_W = SECDED ? LANE_CODE_W[lane] : 64;
    localparam int unsigned WORD_LANES = tb_lane_count(WIDTH, LANE_W);
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    typedef enum logic [1:0] {
      FILL,
      RANDOM,
      DONE
    } phase_e;

    logic                         sleep;
    logic                         enable;
    logic                         write;
    logic        [    ADDR_W-1:0] addr;
    logic        [     WIDTH-1:0] wdata;
    logic        [     WIDTH-1:0] rdata;
    logic        [WORD_LANES-1:0] read_corrected;
    logic        [WORD_LANES-1:0] read_uncorrectable;

    logic        [     WIDTH-1:0] model              [DEPTH];
    logic        [     WIDTH-1:0] expected;
    bit                           expected_valid;
    phase_e                       phase;
    int unsigned                  fill_index;
    int unsigned                  sleep_left;
    int unsigned                  passed;
    int unsigned                  failed;

    gdb_ram_sp #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .SECDED(SECDED),
        .LANE_W(LANE_W)
    ) u_dut (
        .i_clk               (clk),
        .i_sleep             (sleep),
        .i_enable            (enable),
        .i_write             (write),
        .i_addr              (addr),
        .i_wdata             (wdata),
        .o_rdata             (rdata),
        .o_read_corrected    (read_corrected),
        .o_read_uncorrectable(read_uncorrectable),
        .o_read_code         ()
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
        check((read_corrected === '0) && (read_uncorrectable === '0), $sformatf(
              "flags %b %b on a clean word", read_corrected, read_uncorrectable));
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
  // Code shapes
  // ===========================================================================

  wire [31:0] code_passed[CODE_RUNS];
  wire [31:0] code_failed[CODE_RUNS];
  wire        code_done  [CODE_RUNS];

  for (genvar run = 0; run < CODE_RUNS; run++) begin : g_code
    localparam int unsigned SHAPE = run / 2;
    localparam bit DECODE_STAGE = (run % 2) == 1;
    localparam int unsigned DEPTH = CODE_DEPTH[SHAPE];
    localparam int unsigned WIDTH = CODE_WIDTH[SHAPE];
    localparam int unsigned LANE_W = CODE_LANE_W[SHAPE];
    localparam bit FLOPS = CODE_MACROS[SHAPE] == 0;
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int unsigned WORD_LANES = tb_lane_count(WIDTH, LANE_W);
    localparam int unsigned CODE_W = tb_code_width(WIDTH, LANE_W);

    logic                         read;
    logic        [    ADDR_W-1:0] read_addr;
    logic        [     WIDTH-1:0] read_data;
    logic        [WORD_LANES-1:0] read_corrected;
    logic        [WORD_LANES-1:0] read_uncorrectable;
    logic        [    CODE_W-1:0] read_code;
    logic                         write;
    logic        [    ADDR_W-1:0] write_addr;
    logic        [     WIDTH-1:0] write_data;
    logic        [     WIDTH-1:0] write_mask;
    logic        [WORD_LANES-1:0] write_raw;
    logic        [    CODE_W-1:0] write_code;
    logic        [          31:0] tester_passed;
    logic        [          31:0] tester_failed;
    logic                         tester_done;
    int unsigned                  macro_passed;
    int unsigned                  macro_failed;

    // The tester never reads and writes in one cycle
    gdb_ram_sp #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .SECDED      (1'b1),
        .LANE_W      (LANE_W),
        .DECODE_STAGE(DECODE_STAGE)
    ) u_dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_sleep             (1'b0),
        .i_enable            (read || write),
        .i_write             (write),
        .i_addr              (write ? write_addr : read_addr),
        .i_wdata             (write_data),
        .i_write_raw         (write_raw),
        .i_write_code        (write_code),
        .o_rdata             (read_data),
        .o_read_corrected    (read_corrected),
        .o_read_uncorrectable(read_uncorrectable),
        .o_read_code         (read_code)
    );

    gdb_ram_code_tester #(
        .NAME        (CODE_NAME[SHAPE]),
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .LANE_W      (LANE_W),
        .LATENCY     (1 + DECODE_STAGE),
        .WRITE_DELAY (0),
        .STORES_CHECK(!FLOPS),
        .MASKED      (1'b0)
    ) u_tester (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .o_read              (read),
        .o_read_addr         (read_addr),
        .o_write             (write),
        .o_write_addr        (write_addr),
        .o_write_data        (write_data),
        .o_write_mask        (write_mask),
        .o_write_raw         (write_raw),
        .o_write_code        (write_code),
        .i_read_data         (read_data),
        .i_read_corrected    (read_corrected),
        .i_read_uncorrectable(read_uncorrectable),
        .i_read_code         (read_code),
        .o_passed            (tester_passed),
        .o_failed            (tester_failed),
        .o_done              (tester_done)
    );

    // Macro choice of the codeword
    initial begin
      macro_passed = 0;
      macro_failed = 0;
    end

    if (!FLOPS) begin : g_macro_check
      initial begin
        int unsigned tiles;
        tiles = u_dut.g_macros.ROWS * u_dut.g_macros.COLUMNS;
        if (tiles == CODE_MACROS[SHAPE]) begin
          macro_passed = 1;
        end else begin
          macro_failed = 1;
          $display("ERROR %s: %0d macros, expected %0d", CODE_NAME[SHAPE], tiles,
                   CODE_MACROS[SHAPE]);
        end
      end
    end

    assign code_passed[run] = tester_passed + macro_passed;
    assign code_failed[run] = tester_failed + macro_failed;
    assign code_done[run]   = tester_done;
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
    for (int run = 0; run < CODE_RUNS; run++) begin
      sum += of_failed ? code_failed[run] : code_passed[run];
    end
    return sum;
  endfunction

  // Each tester ends at its own cycle watchdog at the latest
  function automatic bit all_code_done();
    for (int run = 0; run < CODE_RUNS; run++) begin
      if (!code_done[run]) begin
        return 1'b0;
      end
    end
    return 1'b1;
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
    wait (all_code_done());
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
