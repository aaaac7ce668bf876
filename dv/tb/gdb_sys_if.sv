// =============================================================================
// gdb_sys_if.sv : testbench clock, reset and cycle count
// =============================================================================

interface gdb_sys_if (
    input logic i_clk
);

  logic   rst_n;
  longint edges_since_reset;
  longint edges_total;
  logic   record_hold;

  // Edge 0 is the first edge at which rst_n is sampled high, so a value read
  // at an edge names that edge in the reference model's time base.
  initial begin
    rst_n             = 1'b0;
    edges_since_reset = -1;
    edges_total       = 0;
    record_hold       = 1'b0;
  end

  always @(posedge i_clk) begin
    edges_total <= edges_total + 1;
    if (!rst_n) begin
      edges_since_reset <= -1;
    end else begin
      edges_since_reset <= edges_since_reset + 1;
    end
  end

  // Value of edges_since_reset as sampled at the current edge, plus one
  function automatic longint edge_now();
    return rst_n ? edges_since_reset + 1 : -1;
  endfunction

endinterface
