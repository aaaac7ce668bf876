// =============================================================================
// tb_regs_traffic.sv : register unit test, random commits and later tests
// =============================================================================

`timescale 1ns / 1ps

module tb_regs_traffic;

  tb_regs #(
      .PART(2),
      .NAME("tb_regs_traffic")
  ) u_test ();

endmodule
