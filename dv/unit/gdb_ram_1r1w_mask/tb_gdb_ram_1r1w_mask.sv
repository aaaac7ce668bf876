// =============================================================================
// tb_gdb_ram_1r1w_mask.sv : masked traffic, and code flips on table shapes
// =============================================================================

module tb_gdb_ram_1r1w_mask;

  import gdb_ram_code_tb_pkg::*;

  // Shapes: flops, one macro, rows and columns, a partial last row, and an
  // ONU copy with the code, written in whole lanes, whose flags must stay
  // clear (0 is no code)
  localparam int unsigned LANES = 5;
  localparam int unsigned LANE_DEPTH[LANES] = '{32, 128, 256, 80, 256};
  localparam int unsigned LANE_WIDTH[LANES] = '{16, 64, 72, 46, 64};
  localparam int unsigned LANE_CODE_W[LANES] = '{0, 0, 0, 0, 16};
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned RANDOM_W = 128;

  // Code shapes: the table RAMs of the specification and a flop array, each
  // with the decoder in the read cycle and after a stage. The fallback copy
  // is placed in macros below the flop limit. The macro counts are those the
  // specification gives.
  localparam int unsigned CODE_SHAPES = 4;
  localparam int unsigned CODE_RUNS = 2 * CODE_SHAPES;
  localparam string CODE_NAME[CODE_SHAPES] = '{"ONU copy", "fallback copy", "window copy", "flops"};
  localparam int unsigned CODE_DEPTH[CODE_SHAPES] = '{256, 64, 512, 32};
  localparam int unsigned CODE_WIDTH[CODE_SHAPES] = '{64, 64, 64, 64};
  localparam int unsigned CODE_LANE_W[CODE_SHAPES] = '{16, 16, 32, 32};
  localparam int unsigned CODE_FLOP_MAX_BITS[CODE_SHAPES] = '{4096, 0, 4096, 4096};
  localparam int unsigned CODE_MACROS[CODE_SHAPES] = '{4, 2, 8, 0};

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
    logic        [     WIDTH-1:0] write_mask;

    logic        [     WIDTH-1:0] model              [DEPTH];
    logic        [     WIDTH-1:0] expected;
    bit                           expected_valid;
    phase_e                       phase;
    int unsigned                  fill_index;
    int unsigned                  sleep_left;
    int unsigned                  passed;
    int unsigned                  failed;
    int unsigned                  collisions;

    gdb_ram_1r1w_mask #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .SECDED(SECDED),
        .LANE_W(LANE_W)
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
        .i_write_data        (write_data),
        .i_write_mask        (write_mask)
    );

    // With the code a lane is written whole
    function automatic logic [WIDTH-1:0] random_mask();
      logic [WIDTH-1:0] mask;
      mask = WIDTH'(random_word());
      if (SECDED) begin
        for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
          mask[bit_index] = mask[(bit_index/LANE_W)*LANE_W];
        end
      end
      return mask;
    endfunction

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
      write_mask     = '0;
      expected       = '0;
      expected_valid = 1'b0;
      phase          = FILL;
      fill_index     = 0;
      sleep_left     = 0;
      passed         = 0;
      failed         = 0;
      collisions     = 0;
    end

    // Model: a read takes the word before a write to the same address in
    // the same cycle, and its data holds until the next read. A write reaches
    // the array one cycle late, so the stimulus never reads a word in the
    // cycle after its write.
    always @(posedge clk) begin
      if (expected_valid) begin
        check(read_data === expected, $sformatf("read data %h, expected %h", read_data, expected));
        check((read_corrected === '0) && (read_uncorrectable === '0), $sformatf(
              "flags %b %b on a clean word", read_corrected, read_uncorrectable));
      end
      if (read) begin
        expected       <= model[read_addr];
        expected_valid <= 1'b1;
      end
      if (read && write && (read_addr == write_addr)) begin
        collisions++;
      end
      if (write) begin
        model[write_addr] = (model[write_addr] & ~write_mask) | (write_data & write_mask);
      end
    end

    // Stimulus: write every word once, then random traffic with one read
    // in eight aimed at the address being written
    always @(posedge clk) begin
      logic [ADDR_W-1:0] next_write_addr;
      logic [ADDR_W-1:0] next_read_addr;
      read  <= 1'b0;
      write <= 1'b0;
      if (rst_n) begin
        case (phase)
          FILL: begin
            write      <= 1'b1;
            write_addr <= ADDR_W'(fill_index);
            write_data <= WIDTH'(random_word());
            write_mask <= '1;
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
              write_mask <= ($urandom_range(0, 3) == 0) ? '1 : random_mask();
              next_read_addr = ($urandom_range(0, 7) == 0) ? next_write_addr :
                  ADDR_W'($urandom_range(0, DEPTH - 1));
              read <= ($urandom_range(0, 99) < 60) && !(write && (next_read_addr == write_addr));
              read_addr <= next_read_addr;
            end
            if (cycle >= cycles) begin
              phase <= DONE;
            end
          end
          default: begin
          end
        endcase
      end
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

    gdb_ram_1r1w_mask #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .FLOP_MAX_BITS(CODE_FLOP_MAX_BITS[SHAPE]),
        .SECDED       (1'b1),
        .LANE_W       (LANE_W),
        .DECODE_STAGE (DECODE_STAGE)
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
        .i_write_mask        (write_mask),
        .i_write_raw         (write_raw),
        .i_write_code        (write_code)
    );

    gdb_ram_code_tester #(
        .NAME        (CODE_NAME[SHAPE]),
        .DEPTH       (DEPTH),
        .WIDTH       (WIDTH),
        .LANE_W      (LANE_W),
        .LATENCY     (1 + DECODE_STAGE),
        .WRITE_DELAY (1),
        .STORES_CHECK(!FLOPS),
        .MASKED      (1'b1)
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
  // Cancel of a staged write
  // ===========================================================================

  // A window copy in macros and a flop array. A write is cancelled in the
  // cycle in which it would reach the array, once with a read of its word in
  // that cycle and once alone, and a write that is not cancelled lands.
  localparam int unsigned CANCEL_RUNS = 2;
  localparam int unsigned CANCEL_DEPTH[CANCEL_RUNS] = '{512, 32};
  localparam int unsigned CANCEL_CHECKS = 6;

  wire [31:0] cancel_passed[CANCEL_RUNS];
  wire [31:0] cancel_failed[CANCEL_RUNS];
  wire        cancel_done  [CANCEL_RUNS];

  for (genvar run = 0; run < CANCEL_RUNS; run++) begin : g_cancel
    localparam int unsigned DEPTH = CANCEL_DEPTH[run];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              read;
    logic [ADDR_W-1:0] read_addr;
    logic [      63:0] read_data;
    logic [       1:0] read_corrected;
    logic [       1:0] read_uncorrectable;
    logic              write;
    logic [ADDR_W-1:0] write_addr;
    logic [      63:0] write_data;
    logic              cancel;
    int unsigned       passed;
    int unsigned       failed;
    bit                done;

    gdb_ram_1r1w_mask #(
        .DEPTH (DEPTH),
        .WIDTH (64),
        .SECDED(1'b1),
        .LANE_W(32)
    ) u_dut (
        .i_clk               (clk),
        .i_rst_n             (rst_n),
        .i_sleep             (1'b0),
        .i_read              (read),
        .i_read_addr         (read_addr),
        .o_read_data         (read_data),
        .o_read_corrected    (read_corrected),
        .o_read_uncorrectable(read_uncorrectable),
        .o_read_code         (),
        .i_write             (write),
        .i_write_addr        (write_addr),
        .i_write_data        (write_data),
        .i_write_mask        ('1),
        .i_write_cancel      (cancel)
    );

    function automatic void check(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("ERROR cancel run %0d cycle %0d: %s", run, cycle, what);
      end
    endfunction

    task automatic put(input int address, input logic [63:0] data);
      write      <= 1'b1;
      write_addr <= ADDR_W'(address);
      write_data <= data;
      @(posedge clk);
      write <= 1'b0;
    endtask

    task automatic get(input int address, input logic [63:0] expected, input string what);
      read      <= 1'b1;
      read_addr <= ADDR_W'(address);
      @(posedge clk);
      read <= 1'b0;
      @(posedge clk);
      check((read_data === expected) && (read_corrected === '0) && (read_uncorrectable === '0),
            $sformatf("%s: read %h, expected %h", what, read_data, expected));
    endtask

    initial begin
      read       = 1'b0;
      read_addr  = '0;
      write      = 1'b0;
      write_addr = '0;
      write_data = '0;
      cancel     = 1'b0;
      passed     = 0;
      failed     = 0;
      done       = 1'b0;
      wait (rst_n);
      @(posedge clk);
      put(5, 64'h0123_4567_89AB_CDEF);
      put(6, 64'h1111_2222_3333_4444);
      put(7, 64'h5555_6666_7777_8888);
      @(posedge clk);

      // Cancel with a read of the word in the landing cycle, which returns
      // the word as stored before
      put(5, 64'hDEAD_BEEF_0000_0001);
      cancel    <= 1'b1;
      read      <= 1'b1;
      read_addr <= ADDR_W'(5);
      @(posedge clk);
      cancel <= 1'b0;
      read   <= 1'b0;
      @(posedge clk);
      check(read_data === 64'h0123_4567_89AB_CDEF,
            "read in the landing cycle returns the old word");
      get(5, 64'h0123_4567_89AB_CDEF, "cancelled write with a read dropped");

      // Cancel alone
      put(6, 64'hDEAD_BEEF_0000_0002);
      cancel <= 1'b1;
      @(posedge clk);
      cancel <= 1'b0;
      get(6, 64'h1111_2222_3333_4444, "cancelled write dropped");

      // A cancel drops only the write staged in its own cycle
      put(7, 64'hDEAD_BEEF_0000_0003);
      put(6, 64'hDEAD_BEEF_0000_0004);
      cancel <= 1'b1;
      @(posedge clk);
      cancel <= 1'b0;
      get(7, 64'hDEAD_BEEF_0000_0003, "write before the cancelled one lands");
      get(6, 64'h1111_2222_3333_4444, "write staged in the cancel cycle dropped");
      put(6, 64'hDEAD_BEEF_0000_0005);
      @(posedge clk);
      get(6, 64'hDEAD_BEEF_0000_0005, "write after a cancel lands");
      check(passed == CANCEL_CHECKS, $sformatf("%0d cancel checks made", passed));
      done = 1'b1;
    end

    assign cancel_passed[run] = passed;
    assign cancel_failed[run] = failed;
    assign cancel_done[run]   = done;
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
    for (int run = 0; run < CANCEL_RUNS; run++) begin
      sum += of_failed ? cancel_failed[run] : cancel_passed[run];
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
    int unsigned failed_early;
    bit          finished;
    cycle = 0;
    failed_early = 0;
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
    for (int run = 0; run < CANCEL_RUNS; run++) begin
      if (!cancel_done[run]) begin
        $display("ERROR cancel run %0d did not finish", run);
        failed_early++;
      end
    end
    repeat (2) @(posedge clk);
    passed = total(1'b0);
    failed = total(1'b1) + failed_early;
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

    $display("tb_gdb_ram_1r1w_mask: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gdb_ram_1r1w_mask failed");
    end
    $finish;
  end

endmodule
