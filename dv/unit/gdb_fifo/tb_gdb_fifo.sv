// =============================================================================
// tb_gdb_fifo.sv : random traffic, backpressure, clear and reset on FIFOs
// =============================================================================

module tb_gdb_fifo;

  localparam int unsigned LANES = 4;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned LANE_DEPTH[LANES] = '{1, 2, 5, 8};
  localparam int unsigned DEFAULT_CYCLES = 20000;
  localparam int unsigned REPORT_LIMIT = 10;

  logic               clk;
  logic               rst_n;
  int unsigned        cycles;
  int unsigned        cycle;
  wire         [31:0] lane_passed [LANES];
  wire         [31:0] lane_failed [LANES];
  wire                lane_corners[LANES];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset, first at start and then at random in mid-traffic
  bit reset_before;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_before <= !rst_n;
    if (cycle < 3) begin
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 999) == 0) begin
      rst_n <= 1'b0;
    end else if (!rst_n && ($urandom_range(0, 1) == 0)) begin
      rst_n <= 1'b1;
    end else if (cycle == 3) begin
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DEPTH = LANE_DEPTH[lane];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic                      clear;
    logic                      push_valid;
    logic                      push_ready;
    logic        [  WIDTH-1:0] push_data;
    logic                      pop_valid;
    logic                      pop_ready;
    logic        [  WIDTH-1:0] pop_data;
    logic        [COUNT_W-1:0] count;

    logic        [  WIDTH-1:0] model           [$];
    int unsigned               push_percent;
    int unsigned               pop_percent;
    int unsigned               passed;
    int unsigned               failed;
    int unsigned               full_seen;
    int unsigned               stall_seen;
    int unsigned               clear_held_seen;
    int unsigned               clear_push_seen;

    gdb_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_clear     (clear),
        .i_push_valid(push_valid),
        .o_push_ready(push_ready),
        .i_push_data (push_data),
        .o_pop_valid (pop_valid),
        .i_pop_ready (pop_ready),
        .o_pop_data  (pop_data),
        .o_count     (count)
    );

    function automatic void check(input bit ok, input string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= REPORT_LIMIT) begin
          $display("ERROR lane %0d (depth %0d) cycle %0d: %s", lane, DEPTH, cycle, what);
        end
      end
    endfunction

    initial begin
      clear           = 1'b0;
      push_valid      = 1'b0;
      push_data       = '0;
      pop_ready       = 1'b0;
      passed          = 0;
      failed          = 0;
      full_seen       = 0;
      stall_seen      = 0;
      clear_held_seen = 0;
      clear_push_seen = 0;
      push_percent    = 50;
      pop_percent     = 50;
    end

    // Model and checks on the values sampled at the edge
    always @(posedge clk) begin
      if (!rst_n) begin
        // The handshakes are flops, so only the first reset cycle may show
        // the state from before the reset.
        if (reset_before) begin
          check(push_ready && !pop_valid && (count == '0), "FIFO not empty in reset");
        end
        model.delete();
      end else begin
        check(pop_valid == (model.size() != 0), $sformatf(
              "pop valid %0b with %0d words held", pop_valid, model.size()));
        check(push_ready == (model.size() < DEPTH), $sformatf(
              "push ready %0b with %0d words held", push_ready, model.size()));
        check(int'(count) == model.size(), $sformatf("count %0d, expected %0d", count, model.size()
              ));
        if (pop_valid && (model.size() != 0)) begin
          check(pop_data == model[0], $sformatf("pop data %h, expected %h", pop_data, model[0]));
        end
        if (model.size() == DEPTH) begin
          full_seen++;
        end
        if (push_valid && !push_ready) begin
          stall_seen++;
        end
        // A clear drops what was held and keeps a push of the same cycle
        if (clear && (model.size() != 0)) begin
          clear_held_seen++;
        end
        if (clear && push_valid && push_ready) begin
          clear_push_seen++;
        end
        if (clear) begin
          model.delete();
        end else if (pop_valid && pop_ready && (model.size() != 0)) begin
          void'(model.pop_front());
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
        end
      end
    end

    // Stimulus, with the load changed now and then so that the FIFO runs
    // both full and empty
    always @(posedge clk) begin
      if ($urandom_range(0, 199) == 0) begin
        push_percent <= $urandom_range(10, 90);
        pop_percent  <= $urandom_range(10, 90);
      end
      if (!rst_n || !push_valid || push_ready) begin
        push_valid <= ($urandom_range(0, 99) < push_percent);
        push_data  <= WIDTH'($urandom);
      end
      pop_ready <= ($urandom_range(0, 99) < pop_percent);
      clear     <= ($urandom_range(0, 149) == 0);
    end

    assign lane_passed[lane] = passed;
    assign lane_failed[lane] = failed;

    assign lane_corners[lane] = (full_seen != 0) && (stall_seen != 0)
        && (clear_held_seen != 0) && (clear_push_seen != 0);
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
        wait (cycle >= cycles);
      end
      begin
        #(20 * cycles + 1000);
        $display("ERROR watchdog expired at cycle %0d", cycle);
      end
    join_any
    passed = total(1'b0);
    failed = total(1'b1) + ((cycle >= cycles) ? 0 : 1);

    // Every lane must have run full, stalled its producer and been cleared,
    // once with entries held and once with a push in the same cycle
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_corners[lane]) begin
        passed++;
      end else begin
        failed++;
        $display("ERROR lane %0d never ran full with a stalled push, or never cleared", lane);
      end
    end

    $display("tb_gdb_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_gdb_fifo failed");
    end
    $finish;
  end

endmodule
