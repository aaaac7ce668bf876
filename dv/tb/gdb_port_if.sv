// =============================================================================
// gdb_port_if.sv : one port's framer and burst-receiver signals
// =============================================================================

interface gdb_port_if (
    input logic i_clk,
    input logic i_rst_n
);

  import gdb_pkg::*;

  logic                       frame_sync;
  logic                       report_valid;
  logic                       report_ready;
  logic        [REPORT_W-1:0] report_data;
  logic                       burst_event_valid;
  logic                       burst_event_ready;
  logic        [STREAM_W-1:0] burst_event_data;
  logic                       grant_valid;
  logic                       grant_ready;
  logic        [STREAM_W-1:0] grant_data;
  logic                       grant_last;
  logic                       grant_fallback;

  int unsigned                failures;
  logic        [         1:0] edges_seen;
  logic                       settled;

  initial begin
    failures          = 0;
    frame_sync        = 1'b0;
    report_valid      = 1'b0;
    report_data       = '0;
    burst_event_valid = 1'b0;
    burst_event_data  = '0;
    grant_ready       = 1'b0;
  end

  always @(posedge i_clk) begin
    if (edges_seen != 2'd3) edges_seen <= edges_seen + 2'd1;
  end

  assign settled = edges_seen == 2'd3;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  // The first edges after time zero are skipped, because no flop has seen
  // reset there yet.
  report_ready_low_in_reset :
  assert property (@(posedge i_clk) settled && !i_rst_n |-> !report_ready)
  else begin
    failures++;
    $error("port: report ready high during reset");
  end

  event_ready_low_in_reset :
  assert property (@(posedge i_clk) settled && !i_rst_n |-> !burst_event_ready)
  else begin
    failures++;
    $error("port: burst-event ready high during reset");
  end

  grant_valid_low_in_reset :
  assert property (@(posedge i_clk) settled && !i_rst_n |-> !grant_valid)
  else begin
    failures++;
    $error("port: grant valid high during reset");
  end

  // Grant stream from the block
  grant_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && grant_valid && !grant_ready |=> grant_valid && $stable(
      grant_data
  ) && $stable(
      grant_last
  ) && $stable(
      grant_fallback
  ))
  else begin
    failures++;
    $error("port: grant word changed before it was taken");
  end

  grant_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && grant_valid |-> !$isunknown(
      {grant_data, grant_last, grant_fallback}
  ))
  else begin
    failures++;
    $error("port: grant word unknown");
  end

  grant_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(grant_valid))
  else begin
    failures++;
    $error("port: grant valid unknown");
  end

  readies_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> !$isunknown(
      {report_ready, burst_event_ready}
  ))
  else begin
    failures++;
    $error("port: stream ready unknown");
  end

  grant_fallback_mark_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && grant_valid |-> grant_fallback == grant_data[56])
  else begin
    failures++;
    $error("port: o_grant_fallback differs from the grant's fallback field");
  end

  // Streams into the block, checking the testbench's own sources
  report_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && report_valid && !report_ready |=> report_valid && $stable(
      report_data
  ))
  else begin
    failures++;
    $error("port: report source dropped a word");
  end

  event_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rst_n && burst_event_valid && !burst_event_ready |=> burst_event_valid && $stable(
      burst_event_data
  ))
  else begin
    failures++;
    $error("port: burst-event source dropped a word");
  end

`endif

endinterface
