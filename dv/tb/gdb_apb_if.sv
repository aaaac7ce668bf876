// =============================================================================
// gdb_apb_if.sv : APB4 host port and interrupt
// =============================================================================

interface gdb_apb_if (
    input logic i_clk,
    input logic i_rst_n
);

  import gdb_pkg::*;

  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [APB_DATA_W-1:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         irq;

  int unsigned                  failures;

  initial begin
    failures = 0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // Host side of the protocol
  host_enable_needs_select :
  assert property (@(posedge i_clk) penable |-> psel)
  else begin
    failures++;
    $error("apb: penable without psel");
  end

  host_setup_then_access :
  assert property (@(posedge i_clk) psel && !penable |=> psel && penable)
  else begin
    failures++;
    $error("apb: setup phase not followed by access phase");
  end

  host_stable_until_ready :
  assert property (@(posedge i_clk) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else begin
    failures++;
    $error("apb: request changed during wait states");
  end

  // Block side
  block_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && psel && penable |-> !$isunknown(
      pready
  ))
  else begin
    failures++;
    $error("apb: pready unknown in access phase");
  end

  block_error_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && psel && penable && pready |-> !$isunknown(
      pslverr
  ))
  else begin
    failures++;
    $error("apb: pslverr unknown at transfer");
  end

  block_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(
      prdata
  ))
  else begin
    failures++;
    $error("apb: prdata unknown at read transfer");
  end

  block_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(irq))
  else begin
    failures++;
    $error("apb: irq unknown");
  end

`endif

endinterface
