// =============================================================================
// gdb_hint_if.sv : radio unit hint stream
// =============================================================================

interface gdb_hint_if (
    input logic i_clk,
    input logic i_rst_n
);

  import gdb_pkg::*;

  logic                       valid;
  logic                       ready;
  logic        [STREAM_W-1:0] data;

  int unsigned                failures;
  logic        [         1:0] edges_seen;
  logic                       settled;

  initial begin
    failures = 0;
    edges_seen = '0;
    valid = 1'b0;
    data = '0;
  end

  always @(posedge i_clk) begin
    if (edges_seen != 2'd3) edges_seen <= edges_seen + 2'd1;
  end

  assign settled = edges_seen == 2'd3;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  hint_ready_low_in_reset :
  assert property (@(posedge i_clk) settled && !i_rst_n |-> !ready)
  else begin
    failures++;
    $error("hint: ready high during reset");
  end

  hint_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(ready))
  else begin
    failures++;
    $error("hint: ready unknown");
  end

  hint_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && valid && !ready |=> valid && $stable(
      data
  ))
  else begin
    failures++;
    $error("hint: source dropped a word");
  end

`endif

endinterface
