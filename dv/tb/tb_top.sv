// =============================================================================
// tb_top.sv : top-level testbench harness around gdb_top
// =============================================================================

module tb_top #(
    // ONUs per port of the block, fewer than the package's in a reduced build
    parameter int unsigned DUT_ONUS_PER_PORT = gdb_pkg::ONUS_PER_PORT
);

  timeunit 1ps; timeprecision 1ps;

  import gdb_pkg::*;
  import gdb_tb_pkg::*;
  import gdb_tests_pkg::*;

  // 3,215 ps period, 311.04 MHz
  localparam int unsigned CLOCK_HIGH_PS = 1608;
  localparam int unsigned CLOCK_LOW_PS = 1607;

  // ===========================================================================
  // Clock and interfaces
  // ===========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_LOW_PS) clk = 1'b1;
      #(CLOCK_HIGH_PS) clk = 1'b0;
    end
  end

  gdb_sys_if sys (.i_clk(clk));

  gdb_apb_if apb (
      .i_clk  (clk),
      .i_rst_n(sys.rst_n)
  );

  gdb_hint_if hint (
      .i_clk  (clk),
      .i_rst_n(sys.rst_n)
  );

  logic               [NUM_PORTS-1:0]               frame_sync;
  logic               [NUM_PORTS-1:0]               report_valid;
  logic               [NUM_PORTS-1:0]               report_ready;
  logic               [NUM_PORTS-1:0][REPORT_W-1:0] report_data;
  logic               [NUM_PORTS-1:0]               burst_event_valid;
  logic               [NUM_PORTS-1:0]               burst_event_ready;
  logic               [NUM_PORTS-1:0][STREAM_W-1:0] burst_event_data;
  logic               [NUM_PORTS-1:0]               grant_valid;
  logic               [NUM_PORTS-1:0]               grant_ready;
  logic               [NUM_PORTS-1:0][STREAM_W-1:0] grant_data;
  logic               [NUM_PORTS-1:0]               grant_last;
  logic               [NUM_PORTS-1:0]               grant_fallback;

  virtual gdb_port_if                               port_vif          [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gdb_port_if bus (
        .i_clk  (clk),
        .i_rst_n(sys.rst_n)
    );

    assign frame_sync[p]         = bus.frame_sync;
    assign report_valid[p]       = bus.report_valid;
    assign report_data[p]        = bus.report_data;
    assign burst_event_valid[p]  = bus.burst_event_valid;
    assign burst_event_data[p]   = bus.burst_event_data;
    assign grant_ready[p]        = bus.grant_ready;
    assign bus.report_ready      = report_ready[p];
    assign bus.burst_event_ready = burst_event_ready[p];
    assign bus.grant_valid       = grant_valid[p];
    assign bus.grant_data        = grant_data[p];
    assign bus.grant_last        = grant_last[p];
    assign bus.grant_fallback    = grant_fallback[p];

    initial port_vif[p] = bus;
  end

  // ===========================================================================
  // Block under test
  // ===========================================================================

  // The netlist has the package's sizes and no parameters
`ifndef GDB_NETLIST
  gdb_top #(
      .ONUS_PER_PORT(DUT_ONUS_PER_PORT)
  ) dut (
`else
  initial begin
    if (DUT_ONUS_PER_PORT != ONUS_PER_PORT) begin
      $fatal(1, "tb_top: the netlist has %0d ONUs per port, not %0d", ONUS_PER_PORT,
             DUT_ONUS_PER_PORT);
    end
  end

  gdb_top dut (
`endif
      .i_clk              (clk),
      .i_rst_n            (sys.rst_n),
      .i_psel             (apb.psel),
      .i_penable          (apb.penable),
      .i_pwrite           (apb.pwrite),
      .i_paddr            (apb.paddr),
      .i_pwdata           (apb.pwdata),
      .i_pstrb            (apb.pstrb),
      .i_pprot            (apb.pprot),
      .o_prdata           (apb.prdata),
      .o_pready           (apb.pready),
      .o_pslverr          (apb.pslverr),
      .o_irq              (apb.irq),
      .i_frame_sync       (frame_sync),
      .i_report_valid     (report_valid),
      .o_report_ready     (report_ready),
      .i_report_data      (report_data),
      .i_burst_event_valid(burst_event_valid),
      .o_burst_event_ready(burst_event_ready),
      .i_burst_event_data (burst_event_data),
      .o_grant_valid      (grant_valid),
      .i_grant_ready      (grant_ready),
      .o_grant_data       (grant_data),
      .o_grant_last       (grant_last),
      .o_grant_fallback   (grant_fallback),
      .i_hint_valid       (hint.valid),
      .o_hint_ready       (hint.ready),
      .i_hint_data        (hint.data)
  );

  // ===========================================================================
  // Fault injection
  // ===========================================================================

  // Tests that need a missed deadline set sys.record_hold. The solver's record
  // ready is then forced low, which stalls the running solve's grant records.
  // This hook is for the testbench only and is not a feature of the block.
`ifndef GDB_NETLIST
  always @(sys.record_hold) begin
    if (sys.record_hold) begin
      force dut.u_solver.i_record_ready = '0;
      force dut.u_placer.i_record_valid = '0;
    end else begin
      release dut.u_solver.i_record_ready;
      release dut.u_placer.i_record_valid;
    end
  end
`else
  // The flat netlist keeps no solver or placer ports to force, so a test
  // that asks for the hook fails here instead of running without its stall.
  always @(posedge sys.record_hold) begin
    $fatal(1, "tb_top: the record hold needs the solver's ports, which the netlist does not keep");
  end
`endif

  // ===========================================================================
  // Test selection and run
  // ===========================================================================

  gdb_test_base test;

  initial begin
    string name;

    if (!$value$plusargs("TEST=%s", name)) begin
      name = "test_end_to_end";
    end
    test = create_test(name);
    if (test == null) begin
      $display("%s: 0 passed, 1 failed", name);
      $fatal(1, "tb_top: no test named %s", name);
    end

    test.dut_onus = DUT_ONUS_PER_PORT;

    // Interface handles are filled in by the generate blocks at time 0
    #1;
    test.attach(sys, apb, hint, port_vif);
    test.execute();

    test.print_summary();
    if (test.failed() != 0) begin
      $fatal(1, "%s failed", test.name);
    end
    $finish;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  // A test that never ends, or waits forever on a stream, fails here
  always @(posedge clk) begin
    if (test != null && test.watchdog_cycles != 0 && sys.edges_total >= test.watchdog_cycles) begin
      test.fail($sformatf("watchdog expired after %0d cycles", sys.edges_total));
      test.port_assertions();
      test.print_summary();
      $fatal(1, "%s: watchdog", test.name);
    end
  end

endmodule
