// =============================================================================
// gdb_ingress_occupancy.sv : demand and in-flight RAMs of one port
// =============================================================================

module gdb_ingress_occupancy
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    parameter  int unsigned PORT    = 0,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_sleep_occupancy,
    input  logic                        i_init_write,
    input  logic          [INDEX_W-1:0] i_init_index,
    input  logic                        i_read_demand,
    input  logic                        i_read_flight,
    input  logic          [ALLOC_W-1:0] i_read_alloc,
    output demand_entry_t               o_read_demand,
    output flight_entry_t               o_read_flight,
    output logic                        o_demand_bad,
    output logic                        o_flight_bad,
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
    input  logic          [  TAG_W-1:0] i_clear_tag,
    input  logic                        i_slot_start,
    input  inject_t                     i_inject,
    output ram_report_t                 o_demand_report,
    output ram_report_t                 o_flight_report,
    output logic                        o_landing
);

  function automatic logic [INDEX_W-1:0] entry_index(logic [ALLOC_W-1:0] alloc);
    return INDEX_W'(alloc);
  endfunction

  localparam int unsigned DEMAND_W = $bits(demand_entry_t);
  localparam int unsigned FLIGHT_W = $bits(flight_entry_t);
  localparam int unsigned DEMAND_CODE_W = code_width(1'b1, DEMAND_W, DEMAND_W);
  localparam int unsigned FLIGHT_CODE_W = code_width(1'b1, FLIGHT_W, FLIGHT_W);
  localparam bit DEMAND_CODED = ALLOCS * DEMAND_W > RAM_FLOP_MAX_BITS;
  localparam bit FLIGHT_CODED = ALLOCS * FLIGHT_W > RAM_FLOP_MAX_BITS;

  function automatic logic [ERROR_WORD_W-1:0] error_word(logic [INDEX_W-1:0] index);
    return ERROR_WORD_W'(index);
  endfunction

  logic                              demand_write;
  logic          [      ALLOC_W-1:0] demand_write_alloc;
  demand_entry_t                     demand_write_data;
  logic                              flight_write;
  logic          [      ALLOC_W-1:0] flight_write_alloc;
  flight_entry_t                     flight_write_data;

  // Scrub ports
  logic                              demand_scrub_read;
  logic          [      INDEX_W-1:0] demand_scrub_addr;
  logic                              demand_scrub_write;
  logic          [      INDEX_W-1:0] demand_scrub_write_addr;
  demand_entry_t                     demand_scrub_data;
  logic                              demand_scrub_raw;
  logic          [DEMAND_CODE_W-1:0] demand_scrub_code;
  logic                              flight_scrub_read;
  logic          [      INDEX_W-1:0] flight_scrub_addr;
  logic                              flight_scrub_write;
  logic          [      INDEX_W-1:0] flight_scrub_write_addr;
  flight_entry_t                     flight_scrub_data;
  logic                              flight_scrub_raw;
  logic          [FLIGHT_CODE_W-1:0] flight_scrub_code;

  logic                              demand_scrub_corrected;
  logic                              demand_scrub_uncorrectable;
  logic          [      INDEX_W-1:0] demand_scrub_counted_addr;
  logic                              flight_scrub_corrected;
  logic                              flight_scrub_uncorrectable;
  logic          [      INDEX_W-1:0] flight_scrub_counted_addr;

  // ===========================================================================
  // Demand RAM
  // ===========================================================================

  // The write stage holds each write for its landing cycle. A read of that
  // word in the landing cycle is not made, and the read answer is taken from
  // the staged word. A staged scrub or injection write is withdrawn by such
  // a read, which is answered with the word as the scrub read it.
  logic                              stage_valid_r;
  logic                              stage_scrub_r;
  logic          [      INDEX_W-1:0] stage_addr_r;
  demand_entry_t                     stage_data_r;
  logic                              landing_hit;
  logic                              scrub_landing_read;
  logic                              landed_r;
  demand_entry_t                     landed_data_r;
  logic                              landed_corrected_r;
  logic                              landed_uncorrectable_r;
  logic                              demand_port_write;
  logic          [      INDEX_W-1:0] demand_port_addr;
  logic                              demand_array_read;
  logic          [      INDEX_W-1:0] demand_array_addr;
  demand_entry_t                     demand_array_data;
  logic                              demand_array_corrected;
  logic                              demand_array_uncorrectable;
  logic          [DEMAND_CODE_W-1:0] demand_array_code;
  demand_entry_t                     scrub_before_data;
  logic                              scrub_before_corrected;
  logic                              scrub_before_uncorrectable;

  assign demand_port_write = demand_write || demand_scrub_write;
  assign demand_port_addr = demand_write ? entry_index(
      demand_write_alloc
  ) : demand_scrub_write_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= demand_port_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (demand_port_write) begin
      stage_scrub_r <= !demand_write;
      stage_addr_r  <= demand_port_addr;
      stage_data_r  <= demand_write_data;
    end
  end

  assign landing_hit = i_read_demand && stage_valid_r && (stage_addr_r == entry_index(
      i_read_alloc
  ));

  assign scrub_landing_read = landing_hit && stage_scrub_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landed_r <= 1'b0;
    end else begin
      landed_r <= landing_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (landing_hit) begin
      if (stage_scrub_r) begin
        landed_data_r          <= scrub_before_data;
        landed_corrected_r     <= scrub_before_corrected;
        landed_uncorrectable_r <= scrub_before_uncorrectable;
      end else begin
        landed_data_r          <= stage_data_r;
        landed_corrected_r     <= 1'b0;
        landed_uncorrectable_r <= 1'b0;
      end
    end
  end

  assign demand_array_read = (i_read_demand && !landing_hit) || demand_scrub_read;
  assign demand_array_addr = i_read_demand ? entry_index(i_read_alloc) : demand_scrub_addr;

  gdb_ram_1r1w #(
      .DEPTH       (ALLOCS),
      .WIDTH       (DEMAND_W),
      .SECDED      (1'b1),
      .LANE_W      (DEMAND_W),
      .DECODE_STAGE(1'b0),
      .WRITE_STAGE (1'b1)
  ) u_demand_ram (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep             (i_sleep_occupancy),
      .i_read              (demand_array_read),
      .i_read_addr         (demand_array_addr),
      .o_read_data         (demand_array_data),
      .o_read_corrected    (demand_array_corrected),
      .o_read_uncorrectable(demand_array_uncorrectable),
      .o_read_code         (demand_array_code),
      .i_write             (demand_port_write),
      .i_write_addr        (demand_port_addr),
      .i_write_data        (demand_write ? demand_write_data : demand_scrub_data),
      .i_write_raw         (!demand_write && demand_scrub_raw),
      .i_write_code        (demand_scrub_code),
      .i_write_cancel      (scrub_landing_read)
  );

  gdb_ingress_scrub #(
      .DEPTH (ALLOCS),
      .WIDTH (DEMAND_W),
      .CODE_W(DEMAND_CODE_W),
      .CODED (DEMAND_CODED),
      .STAGED(1'b1)
  ) u_demand_scrub (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slot_start(i_slot_start),
      .i_inject_valid(i_inject.valid && (i_inject.ram == RAM_INSTANCE_W'(INSTANCE_DEMAND + PORT))),
      .i_inject_addr(INDEX_W'(i_inject.word)),
      .i_inject_first(i_inject.first),
      .i_inject_second(i_inject.second),
      .i_inject_two(i_inject.two),
      .i_read_busy(i_read_demand),
      .i_read_addr(entry_index(i_read_alloc)),
      .i_write_busy(demand_write),
      .i_land_valid(stage_valid_r && !stage_scrub_r),
      .i_land_addr(stage_addr_r),
      .i_land_read(scrub_landing_read),
      .o_read(demand_scrub_read),
      .o_read_addr(demand_scrub_addr),
      .i_read_data(demand_array_data),
      .i_read_corrected(demand_array_corrected),
      .i_read_uncorrectable(demand_array_uncorrectable),
      .i_read_code(demand_array_code),
      .o_write(demand_scrub_write),
      .o_write_addr(demand_scrub_write_addr),
      .o_write_data(demand_scrub_data),
      .o_write_raw(demand_scrub_raw),
      .o_write_code(demand_scrub_code),
      .o_corrected(demand_scrub_corrected),
      .o_uncorrectable(demand_scrub_uncorrectable),
      .o_counted_addr(demand_scrub_counted_addr),
      .o_scrub_write(o_demand_report.scrub_write),
      .o_inject_done(o_demand_report.inject_done),
      .o_before_data(scrub_before_data),
      .o_before_corrected(scrub_before_corrected),
      .o_before_uncorrectable(scrub_before_uncorrectable)
  );

  // Read answer
  demand_entry_t demand_view;
  logic          demand_view_corrected;
  logic          demand_view_bad;

  assign demand_view           = landed_r ? landed_data_r : demand_array_data;
  assign demand_view_corrected = landed_r ? landed_corrected_r : demand_array_corrected;
  assign demand_view_bad       = landed_r ? landed_uncorrectable_r : demand_array_uncorrectable;
  assign o_read_demand         = demand_view_bad ? '0 : demand_view;
  assign o_demand_bad          = demand_view_bad;
  assign o_landing             = stage_valid_r;

  // ===========================================================================
  // Flight RAM
  // ===========================================================================

  logic                              flight_port_write;
  logic          [      INDEX_W-1:0] flight_port_addr;
  logic                              flight_array_read;
  logic          [      INDEX_W-1:0] flight_array_addr;
  flight_entry_t                     flight_array_data;
  logic                              flight_array_corrected;
  logic                              flight_array_uncorrectable;
  logic          [FLIGHT_CODE_W-1:0] flight_array_code;

  assign flight_port_write = flight_write || flight_scrub_write;
  assign flight_port_addr = flight_write ? entry_index(
      flight_write_alloc
  ) : flight_scrub_write_addr;
  assign flight_array_read = i_read_flight || flight_scrub_read;
  assign flight_array_addr = i_read_flight ? entry_index(i_read_alloc) : flight_scrub_addr;

  gdb_ram_1r1w #(
      .DEPTH       (ALLOCS),
      .WIDTH       (FLIGHT_W),
      .SECDED      (1'b1),
      .LANE_W      (FLIGHT_W),
      .DECODE_STAGE(1'b0),
      .WRITE_STAGE (1'b0)
  ) u_flight_ram (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sleep             (i_sleep_occupancy),
      .i_read              (flight_array_read),
      .i_read_addr         (flight_array_addr),
      .o_read_data         (flight_array_data),
      .o_read_corrected    (flight_array_corrected),
      .o_read_uncorrectable(flight_array_uncorrectable),
      .o_read_code         (flight_array_code),
      .i_write             (flight_port_write),
      .i_write_addr        (flight_port_addr),
      .i_write_data        (flight_write ? flight_write_data : flight_scrub_data),
      .i_write_raw         (!flight_write && flight_scrub_raw),
      .i_write_code        (flight_scrub_code)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // A RAM without a write stage has no landing cycle of its own
  flight_entry_t unused_flight_before;
  logic          unused_flight_before_corrected;
  logic          unused_flight_before_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  gdb_ingress_scrub #(
      .DEPTH (ALLOCS),
      .WIDTH (FLIGHT_W),
      .CODE_W(FLIGHT_CODE_W),
      .CODED (FLIGHT_CODED),
      .STAGED(1'b0)
  ) u_flight_scrub (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_slot_start(i_slot_start),
      .i_inject_valid(i_inject.valid && (i_inject.ram == RAM_INSTANCE_W'(INSTANCE_FLIGHT + PORT))),
      .i_inject_addr(INDEX_W'(i_inject.word)),
      .i_inject_first(i_inject.first),
      .i_inject_second(i_inject.second),
      .i_inject_two(i_inject.two),
      .i_read_busy(i_read_flight),
      .i_read_addr(entry_index(i_read_alloc)),
      .i_write_busy(flight_write),
      .i_land_valid(flight_write),
      .i_land_addr(entry_index(flight_write_alloc)),
      .i_land_read(1'b0),
      .o_read(flight_scrub_read),
      .o_read_addr(flight_scrub_addr),
      .i_read_data(flight_array_data),
      .i_read_corrected(flight_array_corrected),
      .i_read_uncorrectable(flight_array_uncorrectable),
      .i_read_code(flight_array_code),
      .o_write(flight_scrub_write),
      .o_write_addr(flight_scrub_write_addr),
      .o_write_data(flight_scrub_data),
      .o_write_raw(flight_scrub_raw),
      .o_write_code(flight_scrub_code),
      .o_corrected(flight_scrub_corrected),
      .o_uncorrectable(flight_scrub_uncorrectable),
      .o_counted_addr(flight_scrub_counted_addr),
      .o_scrub_write(o_flight_report.scrub_write),
      .o_inject_done(o_flight_report.inject_done),
      .o_before_data(unused_flight_before),
      .o_before_corrected(unused_flight_before_corrected),
      .o_before_uncorrectable(unused_flight_before_uncorrectable)
  );

  assign o_read_flight = flight_array_uncorrectable ? '0 : flight_array_data;
  assign o_flight_bad  = flight_array_uncorrectable;

  // ===========================================================================
  // Bypass
  // ===========================================================================

  // A read in the cycle of a write to the same entry returns the old data,
  // so an update takes the value of the last write to its entry instead. The
  // flags stay set after a write, because the held entry matches the RAM
  // until the next write replaces it, so an idle cycle changes no flop. A
  // scrub or injection write clears them, so that a read after an injection
  // sees the flipped word.
  logic                        demand_bypass_r;
  logic          [ALLOC_W-1:0] demand_bypass_alloc_r;
  demand_entry_t               demand_bypass_data_r;
  logic                        flight_bypass_r;
  logic          [ALLOC_W-1:0] flight_bypass_alloc_r;
  flight_entry_t               flight_bypass_data_r;
  logic                        demand_bypass_hit;
  logic                        flight_bypass_hit;
  demand_entry_t               old_demand;
  flight_entry_t               old_flight;
  logic                        old_flight_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_bypass_r <= 1'b0;
      flight_bypass_r <= 1'b0;
    end else begin
      demand_bypass_r <= (demand_bypass_r || demand_write) && !demand_scrub_write;
      flight_bypass_r <= (flight_bypass_r || flight_write) && !flight_scrub_write;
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

  assign demand_bypass_hit = demand_bypass_r && (demand_bypass_alloc_r == i_update_alloc);
  assign flight_bypass_hit = flight_bypass_r && (flight_bypass_alloc_r == i_update_alloc);
  assign old_demand        = demand_bypass_hit ? demand_bypass_data_r : o_read_demand;
  assign old_flight        = flight_bypass_hit ? flight_bypass_data_r : o_read_flight;
  assign old_flight_bad    = !flight_bypass_hit && o_flight_bad;

  // ===========================================================================
  // Error reports
  // ===========================================================================

  // A datapath read counts in the cycle after it, unless the bypass serves
  // its update. A scrub read takes only cycles without a datapath read.
  logic               demand_read_r;
  logic               flight_read_r;
  logic [INDEX_W-1:0] read_index_r;
  logic               demand_counted;
  logic               flight_counted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      demand_read_r <= 1'b0;
      flight_read_r <= 1'b0;
    end else begin
      demand_read_r <= i_read_demand;
      flight_read_r <= i_read_flight;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_demand || i_read_flight) begin
      read_index_r <= entry_index(i_read_alloc);
    end
  end

  assign demand_counted = demand_read_r && !(i_writeback && demand_bypass_hit);
  assign flight_counted = flight_read_r && !(i_report && flight_bypass_hit);

  always_comb begin
    o_demand_report.corrected     = demand_scrub_corrected;
    o_demand_report.uncorrectable = demand_scrub_uncorrectable;
    o_demand_report.word          = error_word(demand_scrub_counted_addr);
    if (demand_counted) begin
      o_demand_report.corrected     = demand_view_corrected;
      o_demand_report.uncorrectable = demand_view_bad;
      o_demand_report.word          = error_word(read_index_r);
    end
    o_flight_report.corrected     = flight_scrub_corrected;
    o_flight_report.uncorrectable = flight_scrub_uncorrectable;
    o_flight_report.word          = error_word(flight_scrub_counted_addr);
    if (flight_counted) begin
      o_flight_report.corrected     = flight_array_corrected;
      o_flight_report.uncorrectable = flight_array_uncorrectable;
      o_flight_report.word          = error_word(read_index_r);
    end
  end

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
      flight_write             = old_flight_bad || (!before_flight && (old_flight.words != '0));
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
