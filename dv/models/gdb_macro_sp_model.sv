// =============================================================================
// gdb_macro_sp_model.sv : behavioural core of the single-port SRAM macros
// =============================================================================

module gdb_macro_sp_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = 8
) (
    input  logic              i_clk,
    input  logic              i_chip_enable,
    input  logic              i_write_enable,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Array and read port
  // The read data holds while the macro is not enabled and during a write,
  // as the wrappers expect of a compiled single-port SRAM.
  always_ff @(posedge i_clk) begin
    if (i_chip_enable && i_write_enable) begin
      memory[i_addr] <= i_wdata;
    end
    if (i_chip_enable && !i_write_enable) begin
      o_rdata <= memory[i_addr];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_access_known :
  assert property (@(posedge i_clk) i_chip_enable |-> !$isunknown({i_write_enable, i_addr}))
  else $error("macro model: write enable or address unknown");
`endif

endmodule
