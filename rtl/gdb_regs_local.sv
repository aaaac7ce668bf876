// =============================================================================
// gdb_regs_local.sv : top-level registers and host reads of other units
// =============================================================================

module gdb_regs_local
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS         = gdb_pkg::NUM_PORTS,
    parameter  int unsigned FRAME_WORDS       = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned ALLOCS_PER_PORT   = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned ONUS_PER_PORT     = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned GRANTS_PER_LIST   = gdb_pkg::GRANTS_PER_LIST,
    parameter  int unsigned PROFILES_PER_PORT = gdb_pkg::PROFILES_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT  = gdb_pkg::WINDOWS_PER_PORT,
    localparam int unsigned PORT_W            = gdb_pkg::PORT_W,
    localparam int unsigned ONU_W             = gdb_pkg::ONU_W,
    localparam int unsigned DATA_W            = gdb_pkg::APB_DATA_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    // Host
    input  logic           i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t  i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t o_response,

    // Status
    input gdb_pkg::frame_status_t [NUM_PORTS-1:0]             i_frame_status,
    input logic                   [NUM_PORTS-1:0]             i_solve_busy,
    input logic                   [NUM_PORTS-1:0]             i_commit_busy,
    input logic                   [NUM_PORTS-1:0]             i_active_bank,
    input logic                   [NUM_PORTS-1:0]             i_port_pending,
    input logic                                               i_global_pending,
    input logic                   [NUM_PORTS-1:0][DATA_W-1:0] i_ranging_result,

    // Discovery commands
    output logic [NUM_PORTS-1:0] o_ranging_command_valid,
    input  logic [NUM_PORTS-1:0] i_ranging_command_ready,
    output logic [    ONU_W-1:0] o_ranging_command_onu,

    // Host reads of other units
    output logic                                o_host_read_valid,
    output logic [             2:0]             o_host_read_target,
    output logic [      PORT_W-1:0]             o_host_read_port,
    output logic [             8:0]             o_host_read_index,
    output logic                                o_host_read_word,
    input  logic [HOST_TARGETS-1:0]             i_host_read_done,
    input  logic [HOST_TARGETS-1:0][DATA_W-1:0] i_host_read_data,
    input  logic [HOST_TARGETS-1:0]             i_host_read_error,
    output logic [   NUM_PORTS-1:0]             o_timeout_event,
    output logic                                o_activity_clear
);

  localparam int unsigned TIMEOUT_W = $clog2(HOST_READ_TIMEOUT);

  logic                 host_read_valid_r;
  logic [TIMEOUT_W-1:0] host_read_timer_r;
  logic                 host_read_request;
  logic                 host_read_answer;
  logic                 host_read_timeout;
  logic                 host_read_done;
  logic [   DATA_W-1:0] host_read_data;
  logic                 host_read_error;
  logic                 activity_clear_r;

  // ===========================================================================
  // Host reads of other units
  // ===========================================================================

  // The owner answers at its lowest priority. A read that waits too long is
  // withdrawn, so a stuck owner cannot hang the bus.
  assign host_read_request = i_request_valid && (region_e'(i_request.region) == REGION_HOST_READ);
  always_comb begin
    host_read_done  = 1'b0;
    host_read_data  = '0;
    host_read_error = 1'b0;
    for (int target = 0; target < HOST_TARGETS; target++) begin
      if (32'(i_request.target) == target) begin
        host_read_done  = i_host_read_done[target];
        host_read_data  = i_host_read_data[target];
        host_read_error = i_host_read_error[target];
      end
    end
  end

  assign host_read_answer = host_read_valid_r && host_read_done;
  assign host_read_timeout = host_read_valid_r && !host_read_answer &&
                             (32'(host_read_timer_r) == HOST_READ_TIMEOUT - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_read_valid_r <= 1'b0;
      host_read_timer_r <= '0;
    end else begin
      if (host_read_answer || host_read_timeout) begin
        host_read_valid_r <= 1'b0;
      end else if (host_read_request && !host_read_valid_r) begin
        host_read_valid_r <= 1'b1;
        host_read_timer_r <= '0;
      end else if (host_read_valid_r) begin
        host_read_timer_r <= host_read_timer_r + 1'b1;
      end
    end
  end

  assign o_host_read_valid  = host_read_valid_r;
  assign o_host_read_target = i_request.target;
  assign o_host_read_port   = i_request.port;
  assign o_host_read_index  = i_request.index;
  assign o_host_read_word   = i_request.word[0];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_timeout_event[port] = host_read_timeout && (32'(i_request.port) == port) &&
                              (host_target_e'(i_request.target) != TARGET_ACTIVITY);
    end
  end

  // ===========================================================================
  // Registers of the top level
  // ===========================================================================

  always_comb begin
    o_response = '0;
    case (region_e'(i_request.region))
      REGION_GLOBAL: begin
        o_response.done = 1'b1;
        case (i_request.index[5:0])
          GLOBAL_BLOCK_ID: o_response.rdata = BLOCK_ID;
          GLOBAL_VERSION:  o_response.rdata = VERSION;
          GLOBAL_SIZES0: begin
            o_response.rdata = {8'd0, 8'(WINDOWS_PER_PORT), 8'(PROFILES_PER_PORT), 8'(NUM_PORTS)};
          end
          GLOBAL_SIZES1:   o_response.rdata = {16'(ONUS_PER_PORT), 16'(ALLOCS_PER_PORT)};
          GLOBAL_SIZES2:   o_response.rdata = {16'(GRANTS_PER_LIST), 16'(FRAME_WORDS)};
          GLOBAL_STATUS: begin
            o_response.rdata[0]     = i_ready;
            o_response.rdata[8+:4]  = 4'(i_commit_busy);
            o_response.rdata[16+:4] = 4'(i_port_pending);
            o_response.rdata[20]    = i_global_pending;
          end
          default:         o_response.rdata = '0;
        endcase
        if (i_request.write) begin
          o_response.rdata = '0;
        end
      end
      REGION_PORT_MISC: begin
        case (i_request.index[5:0])
          PORT_STATUS: begin
            o_response.done        = 1'b1;
            o_response.rdata[15:0] = i_frame_status[i_request.port].count;
            o_response.rdata[16]   = i_frame_status[i_request.port].in_sync;
            o_response.rdata[17]   = i_solve_busy[i_request.port];
            o_response.rdata[18]   = i_active_bank[i_request.port];
          end
          PORT_RANGING_RESULT: begin
            o_response.done  = 1'b1;
            o_response.rdata = i_ranging_result[i_request.port];
          end
          default: begin
            o_response.done  = 1'b1;
            o_response.error = i_request.strobe[0] && !i_ranging_command_ready[i_request.port];
          end
        endcase
      end
      REGION_HOST_READ: begin
        o_response.done  = host_read_answer || host_read_timeout;
        o_response.error = host_read_timeout || (host_read_answer && host_read_error);
        o_response.rdata = host_read_data;
      end
      default: ;
    endcase
  end

  always_comb begin
    o_ranging_command_valid = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_ranging_command_valid[port] = i_request_valid && (32'(i_request.port) == port) &&
          (region_e'(i_request.region) == REGION_PORT_MISC) &&
          (i_request.index[5:0] == PORT_RANGING_COMMAND) && i_request.write && i_request.strobe[0] &&
          i_ranging_command_ready[port];
    end
  end

  assign o_ranging_command_onu = ONU_W'(i_request.wdata[6:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      activity_clear_r <= 1'b0;
    end else begin
      activity_clear_r <= i_request_valid && (region_e'(i_request.region) == REGION_GLOBAL) &&
                          (i_request.index[5:0] == GLOBAL_ACTIVITY_CLEAR) && i_request.write &&
                          i_request.strobe[0] && i_request.wdata[0];
    end
  end

  assign o_activity_clear = activity_clear_r;


  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_host_answer_held :
  assert property (@(posedge i_clk) i_rst_n && (|i_host_read_done) |-> host_read_valid_r)
  else $error("gdb_regs_local: host read answered without a request");

  a_host_error_with_answer :
  assert property (@(posedge i_clk) i_rst_n |-> ((i_host_read_error & ~i_host_read_done) == '0))
  else $error("gdb_regs_local: host read error without its answer");
`endif

endmodule
