// =============================================================================
// gdb_discovery.sv : discovery frames, ranging queue and results
// =============================================================================

module gdb_discovery
  import gdb_pkg::*;
#(
    parameter  int unsigned PORTS         = NUM_PORTS,
    parameter  int unsigned QUEUE_DEPTH   = 8,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input frame_status_t [PORTS-1:0]            i_frame_status,
    input port_cfg_t     [PORTS-1:0]            i_port_cfg,
    input logic          [PORTS-1:0][EQD_W-1:0] i_eqd_limit,

    // Host ranging commands
    input  logic [PORTS-1:0] i_command_valid,
    output logic [PORTS-1:0] o_command_ready,
    input  logic [ONU_W-1:0] i_command_onu,

    // Missed deadline of the grant output
    input logic [PORTS-1:0] i_fallback_event,

    // Discovery windows of the frame being scheduled
    output logic [PORTS-1:0]            o_serial_open,
    output logic [PORTS-1:0]            o_ranging_open,
    output logic [PORTS-1:0][ONU_W-1:0] o_ranging_onu,

    // Ranging events taken from the burst-event stream
    input  logic         [PORTS-1:0] i_event_valid,
    output logic         [PORTS-1:0] o_event_ready,
    input  burst_event_t [PORTS-1:0] i_event,

    // Live-state write-back
    output logic [PORTS-1:0]            o_live_valid,
    input  logic [PORTS-1:0]            i_live_ready,
    output logic [PORTS-1:0][ONU_W-1:0] o_live_onu,
    output logic [PORTS-1:0][EQD_W-1:0] o_live_eqd,
    output logic [PORTS-1:0]            o_live_ranged,

    // Result register and port events
    output logic [PORTS-1:0][APB_DATA_W-1:0] o_result,
    output logic [PORTS-1:0]                 o_ranging_done,
    output logic [PORTS-1:0]                 o_ranging_failed,
    output logic [PORTS-1:0]                 o_event_error
);

  localparam int unsigned COUNTER_W = 8;
  localparam int unsigned TIMEOUT_W = 8;
  localparam int unsigned DELAY_W = 24;

  localparam logic [EQD_W-1:0] DELAY_CEILING = '1;

  typedef enum logic [1:0] {
    OUTCOME_NONE         = 2'd0,
    OUTCOME_DONE         = 2'd1,
    OUTCOME_OUT_OF_RANGE = 2'd2,
    OUTCOME_TIMEOUT      = 2'd3
  } outcome_e;

  // Layout of the ranging result register
  typedef struct packed {
    logic [5:0]       reserved;
    logic [1:0]       outcome;
    logic [ONU_W-1:0] onu;
    logic [EQD_W-1:0] delay;
  } result_word_t;

  for (genvar port = 0; port < PORTS; port++) begin : g_port

    // Only the strobes, two settings and the ONU and delay of an event are read.
    /* verilator lint_off UNUSEDSIGNAL */
    frame_status_t                     status;
    port_cfg_t                         cfg;
    burst_event_t                      event_word;
    /* verilator lint_on UNUSEDSIGNAL */

    // Discovery schedule
    logic          [    COUNTER_W-1:0] period_count_r;
    logic          [    COUNTER_W-1:0] period_count_nxt;
    logic          [      COUNTER_W:0] period_next;
    logic                              discovery_frame;

    // Command queue
    logic                              queue_push;
    logic                              queue_push_ready;
    logic                              queue_pop;
    logic                              queue_head_valid;
    logic          [        ONU_W-1:0] queue_head;
    logic          [QUEUE_COUNT_W-1:0] queue_count;

    // Window flags of the scheduled frame
    logic                              serial_open_r;
    logic                              ranging_open_r;
    logic          [        ONU_W-1:0] ranging_onu_r;
    logic                              taken_r;
    logic                              take;
    logic                              publish_good;
    logic                              start_ranging;

    // Ranging in progress
    logic                              busy_r;
    logic          [        ONU_W-1:0] busy_onu_r;
    logic                              received_r;
    logic          [      DELAY_W-1:0] delay_r;
    logic          [    TIMEOUT_W-1:0] frames_left_r;
    logic          [    TIMEOUT_W-1:0] timeout_frames;
    logic                              accept;
    logic                              match;
    logic                              timeout;
    logic                              in_range;
    logic                              apply;
    logic          [        EQD_W-1:0] shown_delay;

    // Result register
    result_word_t                      result_r;
    logic                              done_r;
    logic                              failed_r;
    logic                              error_r;

    assign status          = i_frame_status[port];
    assign cfg             = i_port_cfg[port];
    assign event_word      = i_event[port];

    // =========================================================================
    // Discovery schedule
    // =========================================================================

    assign discovery_frame = (cfg.discovery_period != '0) && (period_count_r == '0);
    assign period_next     = {1'b0, period_count_r} + 1'b1;

    always_comb begin
      period_count_nxt = period_count_r;
      if (status.cutoff) begin
        if (period_next < {1'b0, cfg.discovery_period}) begin
          period_count_nxt = period_next[COUNTER_W-1:0];
        end else begin
          period_count_nxt = '0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        period_count_r <= '0;
      end else begin
        period_count_r <= period_count_nxt;
      end
    end

    // =========================================================================
    // Command queue
    // =========================================================================

    assign queue_push            = i_command_valid[port] && queue_push_ready;
    assign o_command_ready[port] = queue_push_ready;

    gdb_fifo #(
        .WIDTH(ONU_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(queue_push),
        .o_push_ready(queue_push_ready),
        .i_push_data (i_command_onu),
        .o_pop_valid (queue_head_valid),
        .i_pop_ready (queue_pop),
        .o_pop_data  (queue_head),
        .o_count     (queue_count)
    );

    // =========================================================================
    // Window flags
    // =========================================================================

    // The head command is taken at a discovery cutoff and leaves the queue
    // only when a complete list carries its window.
    assign take          = status.cutoff && discovery_frame && !busy_r && queue_head_valid;
    assign publish_good  = status.deadline && !i_fallback_event[port];
    assign start_ranging = publish_good && taken_r;
    assign queue_pop     = start_ranging;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        serial_open_r  <= 1'b0;
        ranging_open_r <= 1'b0;
        taken_r        <= 1'b0;
      end else begin
        if (status.cutoff) begin
          serial_open_r  <= discovery_frame;
          ranging_open_r <= take;
          taken_r        <= take;
        end else if (status.deadline) begin
          taken_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (take) begin
        ranging_onu_r <= queue_head;
      end
    end

    assign o_serial_open[port] = serial_open_r;
    assign o_ranging_open[port] = ranging_open_r;
    assign o_ranging_onu[port] = ranging_onu_r;

    // =========================================================================
    // Ranging result
    // =========================================================================

    // The router holds the block's burst-event ready low in reset.
    assign o_event_ready[port] = 1'b1;
    assign accept = i_event_valid[port];
    assign match = accept && busy_r && !received_r && (event_word.onu == busy_onu_r);

    // A result accepted in the cycle of the deciding frame start still counts.
    assign timeout = status.frame_start && busy_r && !received_r && !match && (frames_left_r == '0);

    assign timeout_frames = (cfg.ranging_timeout == '0) ? TIMEOUT_W'(1) : cfg.ranging_timeout;

    assign in_range = delay_r <= DELAY_W'(i_eqd_limit[port]);
    assign apply = busy_r && received_r && i_live_ready[port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r        <= 1'b0;
        received_r    <= 1'b0;
        frames_left_r <= '0;
      end else begin
        if (start_ranging) begin
          busy_r        <= 1'b1;
          received_r    <= 1'b0;
          frames_left_r <= timeout_frames;
        end else if (timeout || apply) begin
          busy_r     <= 1'b0;
          received_r <= 1'b0;
        end else begin
          if (match) begin
            received_r <= 1'b1;
          end
          if (status.frame_start && busy_r && !received_r && !match) begin
            frames_left_r <= frames_left_r - 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (start_ranging) begin
        busy_onu_r <= ranging_onu_r;
      end
      if (match) begin
        delay_r <= event_word.value_b;
      end
    end

    // =========================================================================
    // Write-back and outcome
    // =========================================================================

    assign o_live_valid[port] = busy_r && received_r && in_range;
    assign o_live_onu[port] = busy_onu_r;
    assign o_live_eqd[port] = delay_r[EQD_W-1:0];
    assign o_live_ranged[port] = 1'b1;

    assign shown_delay = (delay_r[DELAY_W-1:EQD_W] != '0) ? DELAY_CEILING : delay_r[EQD_W-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        result_r <= '0;
        done_r   <= 1'b0;
        failed_r <= 1'b0;
        error_r  <= 1'b0;
      end else begin
        done_r   <= apply && in_range;
        failed_r <= (apply && !in_range) || timeout;
        error_r  <= accept && !match;
        if (apply) begin
          result_r.onu     <= busy_onu_r;
          result_r.delay   <= shown_delay;
          result_r.outcome <= in_range ? OUTCOME_DONE : OUTCOME_OUT_OF_RANGE;
        end else if (timeout) begin
          result_r.onu     <= busy_onu_r;
          result_r.delay   <= '0;
          result_r.outcome <= OUTCOME_TIMEOUT;
        end
      end
    end

    assign o_result[port]         = result_r;
    assign o_ranging_done[port]   = done_r;
    assign o_ranging_failed[port] = failed_r;
    assign o_event_error[port]    = error_r;

    // =========================================================================
    // Assertions
    // =========================================================================

`ifndef SYNTHESIS
    a_write_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_live_valid[port] |-> (o_live_eqd[port] <= i_eqd_limit[port]))
    else $error("gdb_discovery: write-back above the delay limit on port %0d", port);

    a_taken_has_command :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r |-> queue_head_valid)
    else $error("gdb_discovery: taken command missing from the queue on port %0d", port);

    a_one_ranging :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_ranging |-> !busy_r)
    else $error("gdb_discovery: second ranging started on port %0d", port);

    a_outcome_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(apply && timeout))
    else $error("gdb_discovery: two outcomes in one cycle on port %0d", port);

    a_received_in_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) received_r |-> busy_r)
    else $error("gdb_discovery: result held without a ranging on port %0d", port);

    a_queue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) <= QUEUE_DEPTH)
    else $error("gdb_discovery: queue past its depth on port %0d", port);

`endif

  end

endmodule
