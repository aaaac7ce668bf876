// =============================================================================
// tb_gdb_ram_1r1w_mask.sv : random masked writes and reads with collisions
// =============================================================================

module tb_gdb_ram_1r1w_mask;

  // Shapes: flops, one macro, rows and columns, and a partial last row
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_DEPTH[LANES] = '{32, 128, 256, 80};
  localparam int unsigned LANE_WIDTH[LANES] = '{16, 64, 72, 46};
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned RANDOM_W = 128;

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
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    typedef enum logic [1:0] {
      FILL,
      RANDOM,
      DONE
    } phase_e;

    logic                     sleep;
    logic                     read;
    logic        [ADDR_W-1:0] read_addr;
    logic        [ WIDTH-1:0] read_data;
    logic                     write;
    logic        [ADDR_W-1:0] write_addr;
    logic        [ WIDTH-1:0] write_data;
    logic        [ WIDTH-1:0] write_mask;

    logic        [ WIDTH-1:0] model          [DEPTH];
    logic        [ WIDTH-1:0] expected;
    bit                       expected_valid;
    phase_e                   phase;
    int unsigned              fill_index;
    int unsigned              sleep_left;
    int unsigned              passed;
    int unsigned              failed;
    int unsigned              collisions;

    gdb_ram_1r1w_mask #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_sleep     (sleep),
        .i_read      (read),
        .i_read_addr (read_addr),
        .o_read_data (read_data),
        .i_write     (write),
        .i_write_addr(write_addr),
        .i_write_data(write_data),
        .i_write_mask(write_mask)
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
              write_mask <= ($urandom_range(0, 3) == 0) ? '1 : WIDTH'(random_word());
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
