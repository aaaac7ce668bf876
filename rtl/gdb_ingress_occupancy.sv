// =============================================================================
// gdb_ingress_occupancy.sv : demand and in-flight RAMs of one port
// =============================================================================

module gdb_ingress_occupancy
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
#(
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_sleep_occupancy,
    input  logic                        i_init_write,
    input  logic          [INDEX_W-1:0] i_init_index,
    input  logic                        i_read,
    input  logic          [ALLOC_W-1:0] i_read_alloc,
    output demand_entry_t               o_read_demand,
    output flight_entry_t               o_read_flight,
    input  logic          [ALLOC_W-1:0] i_update_alloc,
    input  logic                        i_report,
    input  logic          [  OCC_W-1:0] i_report_occupancy,
    input  logic          [  TAG_W-1:0] i_report_tag,
    input  logic          [  SFC_W-1:0] i_report_stamp,
    output logic                        o_report_nonzero,
    input  logic                        i_writeback,
    input  logic          [ WORD_W-1:0] i_writeback_words,
    input  logic          [  TAG_W-1:0] i_writeback_tag,
    input  logic          [ALLOC_W-1:0] i_clear_alloc,
    input  logic                        i_clear_demand,
    input  logic                        i_clear_flight,
    input  logic          [  SFC_W-1:0] i_clear_stamp,
    input  logic          [  TAG_W-1:0] i_clear_tag
);

  function automatic logic [INDEX_W-1:0] entry_index(logic [ALLOC_W-1:0] alloc);
    return INDEX_W'(alloc);
  endfunction

  logic                        demand_write;
  logic          [ALLOC_W-1:0] demand_write_alloc;
  demand_entry_t               demand_write_data;
  logic                        flight_write;
  logic          [ALLOC_W-1:0] flight_write_alloc;
  flight_entry_t               flight_write_data;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  gdb_ram_1r1w #(
      .DEPTH(ALLOCS),
      .WIDTH($bits(demand_entry_t))
  ) u_demand_ram (
      .i_clk       (i_clk),
      .i_sleep     (i_sleep_occupancy),
      .i_read      (i_read),
      .i_read_addr (entry_index(i_read_alloc)),
      .o_read_data (o_read_demand),
      .i_write     (demand_write),
      .i_write_addr(entry_index(demand_write_alloc)),
      .i_write_data(demand_write_data)
  );

  gdb_ram_1r1w #(
      .DEPTH(ALLOCS),
      .WIDTH($bits(flight_entry_t))
  ) u_flight_ram (
      .i_clk       (i_clk),
      .i_sleep     (i_sleep_occupancy),
      .i_read      (i_read),
      .i_read_addr (entry_index(i_read_alloc)),
      .o_read_data (o_read_flight),
      .i_write     (flight_write),
      .i_write_addr(entry_index(flight_write_alloc)),
      .i_write_data(flight_write_data)
  );

  // ===========================================================================
  // Bypass
  // ===========================================================================

  // A read in the cycle of a write to the same entry returns the old data,
  // so an update takes the value of the last write to its entry instead. The
  // flags stay set after a write, because the held entry matches the RAM
  // until the next write replaces it, so an idle cycle changes no flop.
  logic                        demand_bypass_r;
  logic          [ALLOC_W-1:0] demand_bypass_alloc_r;
  demand_entry_t               demand_bypass_data_r;
  logic                        flight_bypass_r;
  logic          [ALLOC_W-1:0] flight_bypass_alloc_r;
  flight_entry_t               flight_bypass_data_r;
  demand_entry_t               old_demand;
  flight_entry_t               old_flight;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_bypass_r <= 1'b0;
      flight_bypass_r <= 1'b0;
    end else begin
      demand_bypass_r <= demand_bypass_r || demand_write;
      flight_bypass_r <= flight_bypass_r || flight_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (demand_write) begin
      demand_bypass_alloc_r <= demand_write_alloc;
      demand_bypass_data_r  <= demand_write_data;
    end
    if (flight_write) begin
      flight_bypass_alloc_r <= flight_write_alloc;
      flight_bypass_data_r  <= flight_write_data;
    end
  end

  assign old_demand = (demand_bypass_r && (demand_bypass_alloc_r == i_update_alloc)) ?
                      demand_bypass_data_r : o_read_demand;
  assign old_flight = (flight_bypass_r && (flight_bypass_alloc_r == i_update_alloc)) ?
                      flight_bypass_data_r : o_read_flight;

  // ===========================================================================
  // Updates
  // ===========================================================================

  // Report rule against the in-flight grant
  logic [TAG_W-1:0] tag_distance;
  logic             before_flight;
  logic [OCC_W-1:0] report_demand;
  logic [OCC_W-1:0] writeback_demand;

  assign tag_distance = old_flight.tag - i_report_tag;
  assign before_flight = (tag_distance != '0) && !tag_distance[TAG_W-1];
  assign report_demand = !before_flight ? i_report_occupancy :
                           ((i_report_occupancy > OCC_W'(old_flight.words)) ?
                            i_report_occupancy - OCC_W'(old_flight.words) : '0);
  // The link decision needs only whether the demand is 0, which comes
  // before the difference
  assign o_report_nonzero = before_flight ? (i_report_occupancy > OCC_W'(old_flight.words)) :
                            (i_report_occupancy != '0);
  assign writeback_demand = (old_demand.demand > OCC_W'(i_writeback_words)) ?
                            old_demand.demand - OCC_W'(i_writeback_words) : '0;

  always_comb begin
    demand_write       = 1'b0;
    demand_write_alloc = i_update_alloc;
    demand_write_data  = '0;
    flight_write       = 1'b0;
    flight_write_alloc = i_update_alloc;
    flight_write_data  = '0;
    if (i_init_write) begin
      demand_write       = 1'b1;
      demand_write_alloc = ALLOC_W'(i_init_index);
      flight_write       = 1'b1;
      flight_write_alloc = ALLOC_W'(i_init_index);
    end else if (i_report) begin
      demand_write             = 1'b1;
      demand_write_data.demand = report_demand;
      demand_write_data.stamp  = i_report_stamp;
      flight_write             = !before_flight && (old_flight.words != '0);
      flight_write_data.tag    = old_flight.tag;
    end else if (i_writeback) begin
      demand_write             = 1'b1;
      demand_write_data.demand = writeback_demand;
      demand_write_data.stamp  = old_demand.stamp;
      flight_write             = 1'b1;
      flight_write_data.words  = i_writeback_words;
      flight_write_data.tag    = i_writeback_tag;
    end else begin
      demand_write            = i_clear_demand;
      demand_write_alloc      = i_clear_alloc;
      demand_write_data.stamp = i_clear_stamp;
      flight_write            = i_clear_flight;
      flight_write_alloc      = i_clear_alloc;
      flight_write_data.tag   = i_clear_tag;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_init_write, i_report || i_writeback, i_clear_demand || i_clear_flight}
  ))
  else $error("gdb_ingress_occupancy: writers met");

  a_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_report |-> (o_report_nonzero == (report_demand != '0)))
  else $error("gdb_ingress_occupancy: demand test disagrees with the demand");

  a_report_or_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_report && i_writeback))
  else $error("gdb_ingress_occupancy: report and write-back in one cycle");
`endif

endmodule
