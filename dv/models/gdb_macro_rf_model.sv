// =============================================================================
// gdb_macro_rf_model.sv : behavioural core of the register file macros
// =============================================================================

module gdb_macro_rf_model #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input  logic              i_read_clk,
    input  logic              i_read_enable,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [ WIDTH-1:0] o_read_data,
    input  logic              i_write_clk,
    input  logic              i_write_enable,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [ WIDTH-1:0] i_write_data,
    input  logic [ WIDTH-1:0] i_write_mask
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Read port
  // A read of the address being written in the same edge returns the old word.
  always_ff @(posedge i_read_clk) begin
    if (i_read_enable) begin
      o_read_data <= memory[i_read_addr];
    end
  end

  // Write port
  always_ff @(posedge i_write_clk) begin
    if (i_write_enable) begin
      memory[i_write_addr] <= (memory[i_write_addr] & ~i_write_mask)
                              | (i_write_data & i_write_mask);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge i_read_clk) i_read_enable |-> !$isunknown(i_read_addr))
  else $error("macro model: read address unknown");

  a_write_known :
  assert property (@(posedge i_write_clk) i_write_enable |-> !$isunknown(
      {i_write_addr, i_write_mask}
  ))
  else $error("macro model: write address or mask unknown");
`endif

endmodule
