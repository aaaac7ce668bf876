// =============================================================================
// tb_gdb_clock_gate.sv : gated pulses and glitch checks
// =============================================================================

module tb_gdb_clock_gate;

  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned HALF_PERIOD = 50;

  logic        clk;
  logic        enable;
  logic        test_enable;
  logic        gated_clk;

  int unsigned cycles;
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned pulses;
  int unsigned expected_pulses;
  int unsigned late_changes;
  time         last_clk_edge;

  gdb_clock_gate u_dut (
      .i_clk        (clk),
      .i_enable     (enable),
      .i_test_enable(test_enable),
      .o_clk        (gated_clk)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("ERROR cycle %0d time %0t: %s", cycle, $time, what);
      end
    end
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD);
      clk = ~clk;
      last_clk_edge = $time;
    end
  end

  // Enables change in the low phase, as from flops, and now and then in
  // the high phase, where the gate must not pass them on until the next
  // low phase.
  initial begin
    enable      = 1'b0;
    test_enable = 1'b0;
    forever begin
      @(negedge clk);
      #($urandom_range(1, HALF_PERIOD - 1));
      enable      = ($urandom_range(0, 99) < 60);
      test_enable = ($urandom_range(0, 99) < 10);
      if ($urandom_range(0, 3) == 0) begin
        @(posedge clk);
        #($urandom_range(1, HALF_PERIOD - 1));
        enable      = $urandom_range(0, 1) != 0;
        test_enable = $urandom_range(0, 1) != 0;
        late_changes++;
      end
    end
  end

  // Model: a pulse in every cycle whose enables were high at the rising edge
  always @(posedge clk) begin
    bit expected;
    expected = enable || test_enable;
    cycle++;
    if (expected) begin
      expected_pulses++;
    end
    #1;
    check(gated_clk == expected, $sformatf("gated clock %0b, expected %0b", gated_clk, expected));
  end

  always @(negedge clk) begin
    #1;
    check(!gated_clk, "gated clock high in the low phase");
  end

  // Any edge of the gated clock must fall on an edge of the clock
  always @(gated_clk) begin
    if (gated_clk === 1'b1) begin
      pulses++;
    end
    check(($time == last_clk_edge) || ($time == 0), "gated clock edge between clock edges");
  end

  // ===========================================================================
  // End of test
  // ===========================================================================

  initial begin
    cycle           = 0;
    passed          = 0;
    failed          = 0;
    pulses          = 0;
    expected_pulses = 0;
    late_changes    = 0;
    last_clk_edge   = 0;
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
        #(4 * HALF_PERIOD * cycles + 1000);
      end
    join_any
    @(negedge clk);
    if (cycle < cycles) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      failed++;
    end
    check(pulses == expected_pulses, $sformatf("%0d pulses, expected %0d", pulses, expected_pulses
          ));
    check(late_changes > 100, $sformatf("only %0d changes in the high phase", late_changes));
    $display("tb_gdb_clock_gate: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gdb_clock_gate failed");
    end
    $finish;
  end

endmodule
