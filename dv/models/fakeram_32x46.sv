// =============================================================================
// fakeram_32x46.sv : simulation model of the ASAP7 fakeram_32x46 macro
// =============================================================================

// Pin names follow the macro's Liberty and LEF views.
module fakeram_32x46 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 4:0] addr_in,
    input  logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  gdb_macro_sp_model #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_model (
      .i_clk         (clk),
      .i_chip_enable (ce_in),
      .i_write_enable(we_in),
      .i_addr        (addr_in),
      .i_wdata       (wd_in),
      .o_rdata       (rd_out)
  );

endmodule
