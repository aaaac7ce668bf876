// =============================================================================
// tb_gdb_ram_1r1w.sv : random traffic, and code flips on the product shapes
// =============================================================================

module tb_gdb_ram_1r1w;

  import gdb_ram_code_tb_pkg::*;

  // Shapes: flops, one macro, rows and columns, a partial last row, and the
  // demand and work RAMs with the code, the work RAM with its decode stage.
  // Their flags must stay clear (0 is no code).
  localparam int unsigned LANES = 6;
  localparam int unsigned LANE_DEPTH[LANES] = '{32, 128, 256, 80, 512, 256};
  localparam int unsigned LANE_WIDTH[LANES] = '{16, 64, 72, 46, 40, 96};
  localparam int unsigned LANE_CODE_W[LANES] = '{0, 0, 0, 0, 40, 48};
  localparam bit LANE_DECODE_STAGE[LANES] = '{0, 0, 0, 0, 0, 1};
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned RANDOM_W = 128;

  // Code shapes: the protected RAMs of the specification on this wrapper,
  // one for each lane width and the work and counter RAMs besides, and two
  // flop arrays. Each runs with the decoder in the read cycle and after a
  // stage. The macro counts are those the specification gives.
  localparam int unsigned CODE_SHAPES = 11;
  localparam int unsigned CODE_RUNS = 2 * CODE_SHAPES;
  localparam string CODE_NAME[CODE_SHAPES] = '{
      "phase",
      "demand",
      "flight",
      "link",
      "kept entry",
      "hint",
      "credit",
      "work",
      "burst counters",
      "flops",
      "flops with write stage"
  };
  localparam int unsigned CODE_DEPTH[CODE_SHAPES] = '{
      1024,
      512,
      512,
      512,
      512,
      4096,
      512,
      256,
      128,
      32,
      32
  };
  localparam int unsigned CODE_WIDTH[CODE_SHAPES] = '{24, 40, 20, 9, 17, 16, 57, 96, 48, 16, 40};
  localparam int unsigned CODE_LANE_W[CODE_SHAPES] = '{24, 40, 20, 9, 17, 16, 57, 48, 48, 16, 40};
  localparam bit CODE_WRITE_STAGE[CODE_SHAPES] = '{0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 1};
  localparam int unsigned CODE_MACROS[CODE_SHAPES] = '{8, 4, 4, 4, 4, 32, 4, 4, 1, 0, 0};

  logic               clk;
  logic               rst_n;
  int unsigned        cycles;
  int unsigned        cycle;
  wire         [31:0] lane_passed    [LANES];
  wire         [31:0] lane_failed    [LANES];
  wire         [31:0] lane_collisions[LANES];
  wire                lane_done      [LANES];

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
    localparam bit DECODE_STAGE = LANE_DECODE_STAGE[lane];
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    typedef enum logic [1:0] {
      FILL,
      RANDOM,
      DONE
    } phase_e;

    logic                         sleep;
    logic                         read;
    logic        [    ADDR_W-1:0] read_addr;
    logic        [     WIDTH-1:0] read_data;
    logic        [WORD_LANES-1:0] read_corrected;
    logic        [WORD_LANES-1:0] read_uncorrectable;
    logic                         write;
    logic        [    ADDR_W-1:0] write_addr;
    logic        [     WIDTH-1:0] write_data;

    logic        [     WIDTH-1:0] model              [DEPTH];
    logic        [     WIDTH-1:0] expected;
    bit                           expected_valid;
    logic        [     WIDTH-1:0] staged;
    bit                           staged_valid;
    phase_e                       phase;
    int unsigned                  fill_index;
    int unsigned                  sleep_left;
    int unsigned                  passed;
    int unsigned                  failed;
    int unsigned                  collisions;

    gdb_ram_1r1w #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .SECDED      (SECDED),
        .LANE_W      (LANE_W),
        .DECODE_STAGE(DECODE_STAGE)
    ) u_dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_sleep             (sleep),
        .i_read              (read),
        .i_read_addr         (read_addr),
        .o_read_data         (read_data),
        .o_read_corrected    (read_corrected),
        .o_read_uncorrectable(read_uncorrectable),
        .o_read_code         (),
        .i_write             (write),
        .i_write_addr        (write_addr),
        .i_write_data        (write_data)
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
      read           = 1'b0;
      read_addr      = '0;
      write          = 1'b0;
      write_addr     = '0;
      write_data     = '0;
      expected       = '0;
      expected_valid = 1'b0;
      staged         = '0;
      staged_valid   = 1'b0;
      phase          = FILL;
      fill_index     = 0;
      sleep_left     = 0;
      passed         = 0;
      failed         = 0;
      collisions     = 0;
    end

    // Model: a read takes the word before a write to the same address in
    // the same cycle, and its data holds until the next read. The decode
    // stage gives it one cycle later.
    always @(posedge clk) begin
      if (expected_valid) begin
        check(read_data === expected, $sformatf("read data %h, expected %h", read_data, expected));
        check((read_corrected === '0) && (read_uncorrectable === '0), $sformatf(
              "flags %b %b on a clean word", read_corrected, read_uncorrectable));
      end
      if (read && !DECODE_STAGE) begin
        expected       <= model[read_addr];
        expected_valid <= 1'b1;
      end
      if (staged_valid) begin
        expected       <= staged;
        expected_valid <= 1'b1;
      end
      staged_valid <= read && DECODE_STAGE;
      if (read) begin
        staged <= model[read_addr];
      end
      if (read && write && (read_addr == write_addr)) begin
        collisions++;
      end
      if (write) begin
        model[write_addr] = write_data;
      end
    end

    // Stimulus: write every word once, then random traffic with one read
    // in eight aimed at the address being written
    always @(posedge clk) begin
      logic [ADDR_W-1:0] next_write_addr;
      read  <= 1'b0;
      write <= 1'b0;
      case (phase)
        FILL: begin
          write      <= 1'b1;
          write_addr <= ADDR_W'(fill_index);
          write_data <= WIDTH'(random_word());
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
            next_write_addr = ADDR_W'($urandom_range(0, DEPTH - 1));
            write <= ($urandom_range(0, 99) < 50);
            write_addr <= next_write_addr;
            write_data <= WIDTH'(random_word());
            read <= ($urandom_range(0, 99) < 60);
            read_addr <= ($urandom_range(
                0, 7
            ) == 0) ? next_write_addr : ADDR_W'($urandom_range(
                0, DEPTH - 1
            ));
          end
          if (cycle >= cycles) begin
            phase <= DONE;
          end
        end
        default: begin
        end
      endcase
    end

    assign lane_passed[lane]     = passed;
    assign lane_failed[lane]     = failed;
    assign lane_collisions[lane] = collisions;
    assign lane_done[lane]       = (phase == DONE);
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
    localparam bit WRITE_STAGE = CODE_WRITE_STAGE[SHAPE];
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

    gdb_ram_1r1w #(
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .SECDED      (1'b1),
        .LANE_W      (LANE_W),
        .DECODE_STAGE(DECODE_STAGE),
        .WRITE_STAGE (WRITE_STAGE)
    ) u_dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_sleep             (1'b0),
        .i_read              (read),
        .i_read_addr         (read_addr),
        .o_read_data         (read_data),
        .o_read_corrected    (read_corrected),
        .o_read_uncorrectable(read_uncorrectable),
        .o_read_code         (read_code),
        .i_write             (write),
        .i_write_addr        (write_addr),
        .i_write_data        (write_data),
        .i_write_raw         (write_raw),
        .i_write_code        (write_code)
    );

    gdb_ram_code_tester #(
        .NAME        (CODE_NAME[SHAPE]),
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .LANE_W      (LANE_W),
        .LATENCY     (1 + DECODE_STAGE),
        .WRITE_DELAY (WRITE_STAGE),
        .STORES_CHECK(!FLOPS)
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

    // Every lane must have met reads and writes of one address
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_collisions[lane] != 0) begin
        passed++;
      end else begin
        $display("ERROR lane %0d saw no read of the address being written", lane);
        failed++;
      end
    end

    $display("tb_gdb_ram_1r1w: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gdb_ram_1r1w failed");
    end
    $finish;
  end

endmodule
