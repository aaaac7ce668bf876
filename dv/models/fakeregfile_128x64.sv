// =============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 fakeregfile_128x64 macro
// =============================================================================

// Pin names follow the macro's Liberty and LEF views.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  gdb_macro_rf_model #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_model (
      .i_read_clk    (rclk),
      .i_read_enable (ren_in),
      .i_read_addr   (raddr_in),
      .o_read_data   (rdata_out),
      .i_write_clk   (wclk),
      .i_write_enable(wen_in),
      .i_write_addr  (waddr_in),
      .i_write_data  (wdata_in),
      .i_write_mask  (wmask_in)
  );

endmodule
