// =============================================================================
// gdb_regs_apb.sv : APB4 slave state machine and address decoder
// =============================================================================

module gdb_regs_apb
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS         = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ALLOCS_PER_PORT   = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned ONUS_PER_PORT     = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned PROFILES_PER_PORT = gdb_pkg::PROFILES_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT  = gdb_pkg::WINDOWS_PER_PORT,
    localparam int unsigned ADDR_W            = gdb_pkg::APB_ADDR_W,
    localparam int unsigned DATA_W            = gdb_pkg::APB_DATA_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_ready,
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic           [ADDR_W-1:0] i_paddr,
    input  logic           [DATA_W-1:0] i_pwdata,
    input  logic           [       3:0] i_pstrb,
    output logic           [DATA_W-1:0] o_prdata,
    output logic                        o_pready,
    output logic                        o_pslverr,
    output logic                        o_request_valid,
    output host_request_t               o_request,
    // The refused flag is counted by the unit top, not answered here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_response_t              i_response
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [1:0] {
    STATE_IDLE    = 2'd0,
    STATE_ACCESS  = 2'd1,
    STATE_RESPOND = 2'd2
  } state_e;

  typedef enum logic [1:0] {
    ACCESS_RW  = 2'd0,
    ACCESS_RO  = 2'd1,
    ACCESS_WO  = 2'd2,
    ACCESS_W1C = 2'd3
  } access_e;

  state_e                     state_r;
  state_e                     state_nxt;
  host_request_t              request_r;
  host_request_t              decoded;
  logic          [DATA_W-1:0] rdata_r;
  logic                       error_r;
  logic                       finish;
  logic                       finish_error;
  logic          [DATA_W-1:0] finish_rdata;

  // ===========================================================================
  // Address decoder
  // ===========================================================================

  function automatic host_request_t decode(logic [ADDR_W-1:2] address, logic write,
                                           logic [DATA_W-1:0] wdata, logic [3:0] strobe);
    host_request_t        request;
    logic                 mapped;
    logic                 whole_word;
    access_e              access;
    logic          [15:2] offset;
    logic          [ 5:0] word_index;

    request        = '0;
    request.write  = write;
    request.wdata  = wdata;
    request.strobe = strobe;
    request.port   = address[17:16];
    mapped         = 1'b0;
    whole_word     = 1'b0;
    access         = ACCESS_RW;
    offset         = address[15:2];
    word_index     = address[7:2];

    if (address[19:16] == 4'h0) begin
      // Global block
      request.port = '0;
      if (offset[15:8] == 8'h00) begin
        request.index = 9'(word_index);
        mapped        = 1'b1;
        case (word_index)
          GLOBAL_BLOCK_ID, GLOBAL_VERSION, GLOBAL_SIZES0, GLOBAL_SIZES1, GLOBAL_SIZES2,
              GLOBAL_STATUS: begin
            request.region = REGION_GLOBAL;
            access         = ACCESS_RO;
          end
          GLOBAL_ACTIVITY_CLEAR: begin
            request.region = REGION_GLOBAL;
            access         = ACCESS_WO;
          end
          GLOBAL_IRQ: begin
            request.region = REGION_GLOBAL_EVENTS;
            access         = ACCESS_W1C;
          end
          GLOBAL_IRQ_MASK: begin
            request.region = REGION_GLOBAL_EVENTS;
          end
          GLOBAL_MALFORMED_HINTS: begin
            request.region = REGION_GLOBAL_EVENTS;
            access         = ACCESS_RO;
          end
          GLOBAL_SCRUB_INTERVAL, GLOBAL_ECC_TARGET, GLOBAL_ECC_INJECT: begin
            request.region = REGION_ECC;
          end
          GLOBAL_ECC_CLEAR: begin
            request.region = REGION_ECC;
            access         = ACCESS_WO;
          end
          GLOBAL_ECC_FIRST, GLOBAL_SCRUB_WRITES: begin
            request.region = REGION_ECC;
            access         = ACCESS_RO;
          end
          default: begin
            if ((word_index[5:3] == GLOBAL_ECC_COUNT[5:3]) &&
                (32'(word_index[2:0]) < ECC_GROUPS)) begin
              request.region = REGION_ECC;
              access         = ACCESS_RO;
            end else begin
              mapped = 1'b0;
            end
          end
        endcase
      end else if ((offset[15:8] == 8'h01) && (32'(word_index) < ACTIVITY_COUNTERS)) begin
        request.region = REGION_HOST_READ;
        request.target = TARGET_ACTIVITY;
        request.index  = 9'(word_index);
        access         = ACCESS_RO;
        mapped         = 1'b1;
      end
    end else if ((address[19:18] == 2'b01) && (32'(address[17:16]) < NUM_PORTS)) begin
      // Port blocks
      if (offset[15:14] == 2'b01) begin
        request.region = REGION_SLA;
        request.index  = offset[13:5];
        request.word   = offset[4:2];
        whole_word     = 1'b1;
        mapped         = (offset[4:2] <= 3'd4) && (32'(offset[13:5]) < ALLOCS_PER_PORT);
      end else if (offset[15:14] != 2'b00) begin
        mapped = 1'b0;
      end else if (offset[13:12] != 2'b00) begin
        request.region = REGION_HOST_READ;
        request.index  = offset[11:3];
        request.word   = {2'b00, offset[2]};
        access         = ACCESS_RO;
        mapped         = 32'(offset[11:3]) < ALLOCS_PER_PORT;
        case (offset[13:12])
          2'd1:    request.target = TARGET_OCCUPANCY;
          2'd2:    request.target = TARGET_CREDIT;
          default: request.target = TARGET_ESTIMATE;
        endcase
      end else if (offset[11:10] == 2'b11) begin
        request.region = REGION_HOST_READ;
        request.target = TARGET_SUPERVISOR;
        request.index  = 9'(offset[9:3]);
        request.word   = {2'b00, offset[2]};
        access         = ACCESS_RO;
        mapped         = 32'(offset[9:3]) < ONUS_PER_PORT;
      end else if (offset[11:10] == 2'b10) begin
        request.region = REGION_LIVE;
        request.index  = 9'(offset[9:3]);
        request.word   = {2'b00, offset[2]};
        whole_word     = 1'b1;
        mapped         = 32'(offset[9:3]) < ONUS_PER_PORT;
      end else if (offset[11:9] == 3'b011) begin
        request.region = REGION_WINDOW;
        request.index  = 9'(offset[8:3]);
        request.word   = {2'b00, offset[2]};
        whole_word     = 1'b1;
        mapped         = 32'(offset[8:3]) < WINDOWS_PER_PORT;
      end else if (offset[11:9] == 3'b010) begin
        request.region = REGION_ONU;
        request.index  = 9'(offset[8:2]);
        whole_word     = 1'b1;
        mapped         = 32'(offset[8:2]) < ONUS_PER_PORT;
      end else if (offset[11:8] == 4'h1) begin
        request.region = REGION_PROFILE;
        request.index  = 9'(word_index);
        mapped         = 32'(word_index) < PROFILES_PER_PORT;
      end else if (offset[11:8] == 4'h0) begin
        request.index = 9'(word_index);
        mapped        = 1'b1;
        case (word_index)
          PORT_ENABLE, PORT_TIMING, PORT_EQD_MAX, PORT_GRANT_SIZES, PORT_POLL, PORT_PROBE,
              PORT_DISCOVERY, PORT_SERIAL_WINDOW, PORT_RANGING_WINDOW, PORT_WAKE_THRESHOLD,
              PORT_SUPERVISION: begin
            request.region = REGION_SETTINGS;
          end
          PORT_PLACED, PORT_EQD_LIMIT: begin
            request.region = REGION_SETTINGS;
            access         = ACCESS_RO;
          end
          PORT_STATUS, PORT_RANGING_RESULT: begin
            request.region = REGION_PORT_MISC;
            access         = ACCESS_RO;
          end
          PORT_RANGING_COMMAND: begin
            request.region = REGION_PORT_MISC;
            access         = ACCESS_WO;
          end
          PORT_COMMIT: begin
            request.region = REGION_COMMIT;
            access         = ACCESS_WO;
          end
          PORT_COMMIT_STATUS: begin
            request.region = REGION_COMMIT;
            access         = ACCESS_RO;
          end
          PORT_IRQ_STATUS: begin
            request.region = REGION_PORT_EVENTS;
            access         = ACCESS_W1C;
          end
          PORT_IRQ_MASK: begin
            request.region = REGION_PORT_EVENTS;
          end
          default: begin
            if (word_index[5:4] == 2'b10) begin
              request.region = REGION_PORT_EVENTS;
              access         = ACCESS_RO;
            end else begin
              mapped = 1'b0;
            end
          end
        endcase
      end
    end

    // Static outcomes, answered without a target
    if (!mapped) begin
      request.region = REGION_NONE;
      request.error  = 1'b1;
    end else if (write && (access == ACCESS_RO)) begin
      request.region = REGION_NONE;
      request.error  = 1'b1;
    end else if (write && whole_word && (strobe != 4'hF)) begin
      request.region = REGION_NONE;
      request.error  = 1'b1;
    end else if (!write && (access == ACCESS_WO)) begin
      request.region = REGION_NONE;
    end
    return request;
  endfunction

  assign decoded = decode(i_paddr[ADDR_W-1:2], i_pwrite, i_pwdata, i_pstrb);

  // ===========================================================================
  // Transfer state
  // ===========================================================================

  // The target answers in the first access cycle for registers and later for
  // RAMs. Nothing reaches a target before the initialization sweep ends.
  assign o_request = request_r;
  assign o_request_valid = (state_r == STATE_ACCESS) && i_penable && i_ready &&
                           (region_e'(request_r.region) != REGION_NONE);

  always_comb begin
    finish       = 1'b0;
    finish_error = 1'b0;
    finish_rdata = '0;
    if ((state_r == STATE_ACCESS) && i_penable && i_ready) begin
      if (region_e'(request_r.region) == REGION_NONE) begin
        finish       = 1'b1;
        finish_error = request_r.error;
      end else if (i_response.done) begin
        finish       = 1'b1;
        finish_error = i_response.error;
        finish_rdata = i_response.error ? '0 : i_response.rdata;
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (i_psel) begin
          state_nxt = STATE_ACCESS;
        end
      end
      STATE_ACCESS: begin
        if (finish) begin
          state_nxt = STATE_RESPOND;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= STATE_IDLE;
      request_r <= '0;
      rdata_r   <= '0;
      error_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if ((state_r == STATE_IDLE) && i_psel) begin
        request_r <= decoded;
      end
      if (finish) begin
        rdata_r <= finish_rdata;
        error_r <= finish_error;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The response is gated by the reset at the port only, so it is low from
  // the first reset cycle on.
  logic respond;

  assign respond   = (state_r == STATE_RESPOND) && i_rst_n;
  assign o_pready  = respond;
  assign o_pslverr = respond && error_r;
  assign o_prdata  = respond ? rdata_r : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_select_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != STATE_IDLE) |-> i_psel)
  else $error("gdb_regs_apb: PSEL dropped during a transfer");

  a_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == STATE_ACCESS) |-> $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ))
  else $error("gdb_regs_apb: address or direction changed during a transfer");

  a_ready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready)
  else $error("gdb_regs_apb: PREADY high for two cycles");

  a_no_response_unasked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_response.done |-> o_request_valid)
  else $error("gdb_regs_apb: response without a request");
`endif

endmodule
