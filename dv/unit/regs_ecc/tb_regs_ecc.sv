// =============================================================================
// tb_regs_ecc.sv : register unit test of the table RAMs' code
// =============================================================================

`timescale 1ns / 1ps

module tb_regs_ecc;

  tb_regs #(
      .ECC_TABLES(1'b1),
      .NAME      ("tb_regs_ecc")
  ) u_test ();

endmodule
