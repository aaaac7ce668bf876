// =============================================================================
// gdb_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module gdb_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

`ifdef SYNTHESIS

  // Library cell
  // The platform lists ICG cells as do-not-use for mapping, so the gate is
  // placed here by hand and keeps the cell named below.
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_enable),
      .SE  (i_test_enable),
      .GCLK(o_clk)
  );

`else

  // Behavioural model
  logic enable_latched;

  always_latch begin
    if (!i_clk) begin
      enable_latched = i_enable || i_test_enable;
    end
  end

  assign o_clk = i_clk && enable_latched;

`endif

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge i_clk) !$isunknown({i_enable, i_test_enable}))
  else $error("gdb_clock_gate: enable unknown at the clock edge");
`endif

endmodule
