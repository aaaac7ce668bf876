// =============================================================================
// tb_gdb_divider.sv : quotients, saturation, latency and reset
// =============================================================================

module tb_gdb_divider;

  // Shapes: the solver's level divide, a narrow quotient that often
  // saturates, full width, a quotient wider than the numerator and a single
  // quotient bit
  localparam int unsigned LANES = 5;
  localparam int unsigned LANE_NUM_W[LANES] = '{24, 8, 32, 16, 12};
  localparam int unsigned LANE_DEN_W[LANES] = '{16, 12, 32, 8, 4};
  localparam int unsigned LANE_QUO_W[LANES] = '{24, 4, 32, 20, 1};
  localparam int unsigned DEFAULT_CYCLES = 40000;
  localparam int unsigned REPORT_LIMIT = 10;

  logic               clk;
  logic               rst_n;
  int unsigned        cycles;
  int unsigned        cycle;
  wire         [31:0] lane_passed   [LANES];
  wire         [31:0] lane_failed   [LANES];
  wire         [31:0] lane_results  [LANES];
  wire         [31:0] lane_saturated[LANES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset at start and then at random, for one to three cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle < 3) begin
      rst_n <= 1'b0;
    end else if (rst_n && ($urandom_range(0, 1999) == 0)) begin
      rst_n <= 1'b0;
    end else if (!rst_n && ($urandom_range(0, 2) == 0)) begin
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned NUM_W = LANE_NUM_W[lane];
    localparam int unsigned DEN_W = LANE_DEN_W[lane];
    localparam int unsigned QUO_W = LANE_QUO_W[lane];
    localparam int unsigned LATENCY = ((QUO_W < NUM_W) ? QUO_W : NUM_W) + 1;

    logic                    start;
    logic        [NUM_W-1:0] numerator;
    logic        [DEN_W-1:0] denominator;
    logic                    busy;
    logic                    done;
    logic        [QUO_W-1:0] quotient;

    logic        [QUO_W-1:0] expected;
    bit                      pending;
    bit                      result_valid;
    int unsigned             age;
    int unsigned             passed;
    int unsigned             failed;
    int unsigned             results;
    int unsigned             saturated;

    gdb_divider #(
        .NUM_W(NUM_W),
        .DEN_W(DEN_W),
        .QUO_W(QUO_W)
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_start      (start),
        .i_numerator  (numerator),
        .i_denominator(denominator),
        .o_busy       (busy),
        .o_done       (done),
        .o_quotient   (quotient)
    );

    function automatic void check(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR lane %0d (%0d/%0d->%0d) cycle %0d: %s", lane, NUM_W, DEN_W, QUO_W, cycle,
                   what);
        end
      end
    endfunction

    // Reference quotient, saturated to the quotient width
    function automatic logic [QUO_W-1:0] reference(input logic [NUM_W-1:0] n,
                                                   input logic [DEN_W-1:0] d);
      longint unsigned exact;
      longint unsigned limit;
      limit = (longint'(1) << QUO_W) - 1;
      if (d == 0) begin
        return '1;
      end
      exact = longint'(n) / longint'(d);
      return (exact > limit) ? '1 : QUO_W'(exact);
    endfunction

    function automatic logic [63:0] random_bits(input int unsigned width);
      logic [63:0] value;
      value = {$urandom, $urandom};
      return (width >= 64) ? value : (value & ((64'd1 << width) - 1));
    endfunction

    initial begin
      start        = 1'b0;
      numerator    = '0;
      denominator  = '0;
      expected     = '0;
      pending      = 1'b0;
      result_valid = 1'b0;
      age          = 0;
      passed       = 0;
      failed       = 0;
      results      = 0;
      saturated    = 0;
    end

    // Model: done exactly LATENCY cycles after a start, busy in between, and
    // the quotient held from done until the next start
    always @(posedge clk) begin
      if (!rst_n) begin
        pending      = 1'b0;
        result_valid = 1'b0;
      end else begin
        if (pending) begin
          age++;
          check(busy == (age < LATENCY), $sformatf(
                "busy %0b at cycle %0d of %0d", busy, age, LATENCY));
          check(done == (age == LATENCY), $sformatf(
                "done %0b at cycle %0d of %0d", done, age, LATENCY));
          if (age == LATENCY) begin
            check(quotient == expected, $sformatf(
                  "%0d / %0d gave %0d, expected %0d", numerator, denominator, quotient, expected));
            pending      = 1'b0;
            result_valid = 1'b1;
            results++;
            if (expected == '1) begin
              saturated++;
            end
          end
        end else begin
          check(!busy && !done, $sformatf("busy %0b done %0b while idle", busy, done));
          if (result_valid) begin
            check(quotient == expected, "quotient not held");
          end
        end
        if (start && !busy) begin
          expected     = reference(numerator, denominator);
          pending      = 1'b1;
          result_valid = 1'b0;
          age          = 0;
        end
      end
    end

    // Stimulus: operands from the edge cases and at random, started as soon
    // as the divider is free or after a gap
    always @(posedge clk) begin
      logic starting;
      logic [DEN_W-1:0] next_denominator;
      logic [NUM_W-1:0] boundary;
      starting = rst_n && !busy && !start && ($urandom_range(0, 2) != 0);
      start <= starting;
      if (starting) begin
        case ($urandom_range(
            0, 7
        ))
          0: next_denominator = '0;
          1: next_denominator = DEN_W'(1);
          2: next_denominator = '1;
          default: next_denominator = DEN_W'(random_bits(DEN_W));
        endcase
        denominator <= next_denominator;

        // The boundary is the smallest numerator that saturates
        boundary = NUM_W'(64'(next_denominator) << (LATENCY - 1));
        case ($urandom_range(
            0, 7
        ))
          0: numerator <= '0;
          1: numerator <= '1;
          2: numerator <= NUM_W'(random_bits((NUM_W > 4) ? NUM_W - 4 : 1));
          3: numerator <= boundary;
          4: numerator <= boundary - 1'b1;
          default: numerator <= NUM_W'(random_bits(NUM_W));
        endcase
      end
    end

    assign lane_passed[lane]    = passed;
    assign lane_failed[lane]    = failed;
    assign lane_results[lane]   = results;
    assign lane_saturated[lane] = saturated;
  end

  // ===========================================================================
  // End of test
  // ===========================================================================

  initial begin
    int unsigned passed;
    int unsigned failed;
    cycle = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    fork
      begin
        while (cycle < cycles) begin
          @(posedge clk);
        end
      end
      begin
        #(20 * cycles + 1000);
      end
    join_any
    passed = 0;
    failed = (cycle >= cycles) ? 0 : 1;
    if (failed != 0) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      passed += lane_passed[lane];
      failed += lane_failed[lane];

      // Every lane must have finished divisions, saturated ones among them
      if ((lane_results[lane] > 100) && (lane_saturated[lane] != 0)) begin
        passed++;
      end else begin
        $display("ERROR lane %0d: %0d results, %0d saturated", lane, lane_results[lane],
                 lane_saturated[lane]);
        failed++;
      end
    end
    $display("tb_gdb_divider: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gdb_divider failed");
    end
    $finish;
  end

endmodule
