// =============================================================================
// fakeram7_128x64.sv : simulation model of the ASAP7 fakeram7_128x64 macro
// =============================================================================

// Pin names follow the macro's Liberty and LEF views.
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  gdb_macro_sp_model #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_model (
      .i_clk         (clk),
      .i_chip_enable (ce_in),
      .i_write_enable(we_in),
      .i_addr        (addr_in),
      .i_wdata       (wd_in),
      .o_rdata       (rd_out)
  );

endmodule
