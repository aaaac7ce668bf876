// =============================================================================
// gdb_regs_events.sv : event counters, interrupt status and masks
// =============================================================================

module gdb_regs_events
  import gdb_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = gdb_pkg::NUM_PORTS
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic           [NUM_PORTS-1:0][EVENTS-1:0] i_event,
    input  logic                                       i_malformed_hint,
    input  logic                                       i_ecc_corrected,
    input  logic                                       i_ecc_uncorrectable,
    input  logic                                       i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t                              i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t                             o_response,
    output logic           [NUM_PORTS-1:0]             o_port_pending,
    output logic                                       o_global_pending,
    output logic                                       o_irq
);

  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  logic [    COUNTER_W-1:0] count_r         [NUM_PORTS] [EVENTS];
  logic [       EVENTS-1:0] status_r        [NUM_PORTS];
  logic [       EVENTS-1:0] mask_r          [NUM_PORTS];
  logic [    COUNTER_W-1:0] hint_count_r;
  logic [GLOBAL_CAUSES-1:0] global_status_r;
  logic [GLOBAL_CAUSES-1:0] global_mask_r;
  logic [GLOBAL_CAUSES-1:0] global_cause;
  logic [GLOBAL_CAUSES-1:0] global_clear;
  logic                     irq_r;

  logic                     port_access;
  logic                     global_access;
  logic [       EVENTS-1:0] byte_mask;
  logic [       EVENTS-1:0] write_bits;
  logic [             31:0] rdata;
  logic [       EVENTS-1:0] pending         [NUM_PORTS];

  assign port_access   = i_request_valid && (region_e'(i_request.region) == REGION_PORT_EVENTS);
  assign global_access = i_request_valid && (region_e'(i_request.region) == REGION_GLOBAL_EVENTS);
  assign byte_mask     = {{8{i_request.strobe[1]}}, {8{i_request.strobe[0]}}};
  assign write_bits    = i_request.wdata[EVENTS-1:0] & byte_mask;

  // ===========================================================================
  // Host access
  // ===========================================================================

  always_comb begin
    rdata = '0;
    if (port_access) begin
      case (i_request.index[5:0])
        PORT_IRQ_STATUS: rdata = 32'(status_r[i_request.port]);
        PORT_IRQ_MASK:   rdata = 32'(mask_r[i_request.port]);
        default:         rdata = 32'(count_r[i_request.port][i_request.index[3:0]]);
      endcase
    end else if (global_access) begin
      case (i_request.index[5:0])
        GLOBAL_IRQ:      rdata = 32'(global_status_r);
        GLOBAL_IRQ_MASK: rdata = 32'(global_mask_r);
        default:         rdata = 32'(hint_count_r);
      endcase
    end
  end

  always_comb begin
    o_response = '0;
    if (port_access || global_access) begin
      o_response.done  = 1'b1;
      o_response.rdata = i_request.write ? '0 : rdata;
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A read clears the count it returns. An event in the same cycle starts
  // the next count at 1.
  function automatic logic [COUNTER_W-1:0] next_count(logic [COUNTER_W-1:0] count, logic read,
                                                      logic event_pulse);
    if (read) begin
      return COUNTER_W'(event_pulse);
    end
    if (event_pulse && (count != COUNTER_MAX)) begin
      return count + 1'b1;
    end
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int event_index = 0; event_index < EVENTS; event_index++) begin
          count_r[port][event_index] <= '0;
        end
      end
      hint_count_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int event_index = 0; event_index < EVENTS; event_index++) begin
          count_r[port][event_index] <= next_count(
              count_r[port][event_index],
              port_access && !i_request.write && (32'(i_request.port) == port) &&
                  (i_request.index[5:4] == PORT_EVENT_COUNT[5:4]) &&
                  (32'(i_request.index[3:0]) == event_index),
              i_event[port][event_index]
          );
        end
      end
      hint_count_r <= next_count(
          hint_count_r,
          global_access && !i_request.write && (i_request.index[5:0] == GLOBAL_MALFORMED_HINTS),
          i_malformed_hint
      );
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  always_comb begin
    global_cause                        = '0;
    global_cause[GLOBAL_MALFORMED_HINT] = i_malformed_hint;
    global_cause[GLOBAL_CORRECTED]      = i_ecc_corrected;
    global_cause[GLOBAL_UNCORRECTABLE]  = i_ecc_uncorrectable;
  end

  assign global_clear = (global_access && i_request.write && (i_request.index[5:0] == GLOBAL_IRQ)) ?
      write_bits[GLOBAL_CAUSES-1:0] : '0;

  // A pulse wins over a write-one-to-clear of the same bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        status_r[port] <= '0;
        mask_r[port]   <= '0;
      end
      global_status_r <= '0;
      global_mask_r   <= GLOBAL_MASK_RESET;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [EVENTS-1:0] clear;
        clear = '0;
        if (port_access && i_request.write && (32'(i_request.port) == port)) begin
          if (i_request.index[5:0] == PORT_IRQ_STATUS) begin
            clear = write_bits;
          end
          if (i_request.index[5:0] == PORT_IRQ_MASK) begin
            mask_r[port] <= (mask_r[port] & ~byte_mask) | write_bits;
          end
        end
        status_r[port] <= (status_r[port] & ~clear) | i_event[port];
      end
      if (global_access && i_request.write && (i_request.index[5:0] == GLOBAL_IRQ_MASK)) begin
        global_mask_r <= (global_mask_r & ~byte_mask[GLOBAL_CAUSES-1:0]) |
                         write_bits[GLOBAL_CAUSES-1:0];
      end
      global_status_r <= (global_status_r & ~global_clear) | global_cause;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pending[port]        = status_r[port] & mask_r[port];
      o_port_pending[port] = |pending[port];
    end
  end

  assign o_global_pending = |(global_status_r & global_mask_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= (|o_port_pending) || o_global_pending;
    end
  end

  // Low from the first reset cycle on, through one gate at the port
  assign o_irq = irq_r && i_rst_n;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_global_cause_sets_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|global_cause) |=> ((global_status_r & $past(
      global_cause
  )) == $past(
      global_cause
  )))
  else $error("gdb_regs_events: global interrupt cause lost");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    a_event_sets_status :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (|i_event[port]) |=> ((status_r[port] & $past(
        i_event[port]
    )) == $past(
        i_event[port]
    )))
    else $error("gdb_regs_events: event lost on port %0d", port);
  end
`endif

endmodule
