// =============================================================================
// fakeram_64x20.sv : simulation model of the ASAP7 fakeram_64x20 macro
// =============================================================================

// Pin names follow the macro's Liberty and LEF views.
module fakeram_64x20 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [19:0] wd_in,
    output logic [19:0] rd_out
);

  gdb_macro_sp_model #(
      .DEPTH (64),
      .WIDTH (20),
      .ADDR_W(6)
  ) u_model (
      .i_clk         (clk),
      .i_chip_enable (ce_in),
      .i_write_enable(we_in),
      .i_addr        (addr_in),
      .i_wdata       (wd_in),
      .o_rdata       (rd_out)
  );

endmodule
