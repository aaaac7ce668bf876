// =============================================================================
// tb_regs_random.sv : register unit test, first half of the random commits
// =============================================================================

`timescale 1ns / 1ps

module tb_regs_random;

  tb_regs #(
      .PART(1),
      .NAME("tb_regs_random")
  ) u_test ();

endmodule
