// =============================================================================
// gdb_regs_commit.sv : per-port commit sequence and walk arbitration
// =============================================================================

module gdb_regs_commit
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = gdb_pkg::NUM_PORTS,
    parameter  int unsigned COMMIT_SLOT = 10_000,
    localparam int unsigned PORT_W      = gdb_pkg::PORT_W,
    localparam int unsigned SLOT_W      = $clog2(COMMIT_SLOT + 1)
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t                          i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t                         o_response,
    input  gdb_pkg::frame_status_t [NUM_PORTS-1:0] i_frame_status,
    input  logic                   [NUM_PORTS-1:0] i_solve_busy,

    // Walk
    output logic              o_walk_start,
    output logic [PORT_W-1:0] o_walk_start_port,
    output logic [PORT_W-1:0] o_walk_port,
    input  logic              i_walk_busy,
    input  logic              i_walk_done,
    input  logic              i_walk_pass,
    input  logic [       4:0] i_walk_error,
    input  logic [       8:0] i_walk_entry,

    // Swap and copy
    input  logic [NUM_PORTS-1:0] i_copy_done,
    output logic [NUM_PORTS-1:0] o_swap,
    output logic [NUM_PORTS-1:0] o_bank_swap,
    output logic [NUM_PORTS-1:0] o_placed_valid,
    output logic [NUM_PORTS-1:0] o_busy,
    output logic [NUM_PORTS-1:0] o_walking,
    output logic                 o_active,
    output logic [NUM_PORTS-1:0] o_event_done,
    output logic [NUM_PORTS-1:0] o_event_rejected
);

  typedef enum logic [2:0] {
    PORT_IDLE      = 3'd0,
    PORT_QUEUED    = 3'd1,
    PORT_WALK      = 3'd2,
    PORT_SWAP_WAIT = 3'd3,
    PORT_COPY      = 3'd4,
    PORT_DONE      = 3'd5,
    PORT_REJECTED  = 3'd6
  } port_state_e;

  port_state_e                 state_r         [NUM_PORTS];
  logic        [          4:0] error_r         [NUM_PORTS];
  logic        [          8:0] entry_r         [NUM_PORTS];
  logic        [   PORT_W-1:0] walk_port_r;
  logic        [NUM_PORTS-1:0] bank_swap_r;
  logic        [   SLOT_W-1:0] slot_count_r;
  logic                        slot_busy_r;
  logic                        result_valid_r;
  logic                        result_pass_r;
  logic        [          4:0] result_error_r;
  logic        [          8:0] result_entry_r;
  logic                        slot_end;
  logic                        walk_pass;
  logic        [          4:0] walk_error;
  logic        [          8:0] walk_entry;

  logic                        commit_access;
  logic                        commit_request;
  logic                        request_refused;
  logic        [NUM_PORTS-1:0] queued;
  logic                        start;
  logic        [   PORT_W-1:0] start_port;
  logic        [         31:0] status_word;

  // ===========================================================================
  // Host access
  // ===========================================================================

  assign commit_access = i_request_valid && (region_e'(i_request.region) == REGION_COMMIT);
  assign commit_request  = commit_access && i_request.write &&
                           (i_request.index[5:0] == PORT_COMMIT) &&
                           i_request.strobe[0] && i_request.wdata[0];
  assign request_refused = commit_request && o_busy[i_request.port];

  always_comb begin
    commit_state_e state;
    commit_step_e  step;
    state = COMMIT_IDLE;
    step  = STEP_QUEUED;
    case (state_r[i_request.port])
      PORT_QUEUED:   state = COMMIT_BUSY;
      PORT_WALK: begin
        state = COMMIT_BUSY;
        step  = STEP_WALK;
      end
      PORT_SWAP_WAIT: begin
        state = COMMIT_BUSY;
        step  = STEP_SWAP_WAIT;
      end
      PORT_COPY: begin
        state = COMMIT_BUSY;
        step  = STEP_COPY;
      end
      PORT_DONE:     state = COMMIT_DONE;
      PORT_REJECTED: state = COMMIT_REJECTED;
      default:       state = COMMIT_IDLE;
    endcase
    status_word        = '0;
    status_word[1:0]   = state;
    status_word[3:2]   = (state == COMMIT_BUSY) ? step : STEP_QUEUED;
    status_word[12:8]  = (state == COMMIT_REJECTED) ? error_r[i_request.port] : '0;
    status_word[24:16] = (state == COMMIT_REJECTED) ? entry_r[i_request.port] : '0;
  end

  always_comb begin
    o_response = '0;
    if (commit_access) begin
      o_response.done    = 1'b1;
      o_response.error   = request_refused;
      o_response.refused = request_refused;
      o_response.rdata   = i_request.write ? '0 : status_word;
    end
  end

  // ===========================================================================
  // Walk arbitration
  // ===========================================================================

  // Queued ports are walked one at a time, lowest port first.
  always_comb begin
    start_port = '0;
    start      = 1'b0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      queued[port] = (state_r[port] == PORT_QUEUED);
      if (queued[port]) begin
        start_port = PORT_W'(port);
      end
    end
    start = (|queued) && !slot_busy_r && !i_walk_busy && !i_walk_done;
  end

  assign o_walk_start = start;
  assign o_walk_start_port = start_port;
  assign o_walk_port = walk_port_r;

  // ===========================================================================
  // Walk slot
  // ===========================================================================

  // Every walk holds the slot for exactly COMMIT_SLOT cycles, from its start
  // cycle on, and its outcome is acted on only when the slot ends. So the
  // swap frame follows from the request cycles and not from the length of
  // the checks. A walk that overran its slot would be acted on when it ends.
  assign slot_end = slot_busy_r && (slot_count_r == SLOT_W'(COMMIT_SLOT - 1))
                    && (result_valid_r || i_walk_done);

  assign walk_pass = result_valid_r ? result_pass_r : i_walk_pass;
  assign walk_error = result_valid_r ? result_error_r : i_walk_error;
  assign walk_entry = result_valid_r ? result_entry_r : i_walk_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r    <= 1'b0;
      slot_count_r   <= '0;
      result_valid_r <= 1'b0;
      result_pass_r  <= 1'b0;
      result_error_r <= '0;
      result_entry_r <= '0;
    end else begin
      if (start) begin
        slot_busy_r  <= 1'b1;
        slot_count_r <= SLOT_W'(1);
      end else if (slot_end) begin
        slot_busy_r    <= 1'b0;
        result_valid_r <= 1'b0;
      end else if (slot_busy_r && (slot_count_r != SLOT_W'(COMMIT_SLOT - 1))) begin
        slot_count_r <= slot_count_r + 1'b1;
      end
      if (i_walk_done) begin
        result_valid_r <= !slot_end;
        result_pass_r  <= i_walk_pass;
        result_error_r <= i_walk_error;
        result_entry_r <= i_walk_entry;
      end
    end
  end

  // ===========================================================================
  // Port sequences
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_busy[port]    = (state_r[port] == PORT_QUEUED) || (state_r[port] == PORT_WALK) ||
                        (state_r[port] == PORT_SWAP_WAIT) || (state_r[port] == PORT_COPY);
      o_walking[port] = (state_r[port] == PORT_WALK);
      // A port without frame timing swaps without waiting for a frame start.
      o_swap[port]    = (state_r[port] == PORT_SWAP_WAIT) && !i_solve_busy[port] &&
                        (i_frame_status[port].frame_start || !i_frame_status[port].in_sync);
      o_placed_valid[port] = i_walk_done && i_walk_pass && (32'(walk_port_r) == port) &&
                             (state_r[port] == PORT_WALK);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        state_r[port] <= PORT_IDLE;
        error_r[port] <= '0;
        entry_r[port] <= '0;
      end
      walk_port_r      <= '0;
      bank_swap_r      <= '0;
      o_event_done     <= '0;
      o_event_rejected <= '0;
    end else begin
      o_event_done     <= '0;
      o_event_rejected <= '0;
      bank_swap_r      <= o_swap;
      if (start) begin
        walk_port_r <= start_port;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        case (state_r[port])
          PORT_QUEUED: begin
            if (start && (32'(start_port) == port)) begin
              state_r[port] <= PORT_WALK;
            end
          end
          PORT_WALK: begin
            if (slot_end && (32'(walk_port_r) == port)) begin
              if (walk_pass) begin
                state_r[port] <= PORT_SWAP_WAIT;
              end else begin
                state_r[port]          <= PORT_REJECTED;
                error_r[port]          <= walk_error;
                entry_r[port]          <= walk_entry;
                o_event_rejected[port] <= 1'b1;
              end
            end
          end
          PORT_SWAP_WAIT: begin
            if (o_swap[port]) begin
              state_r[port] <= PORT_COPY;
            end
          end
          PORT_COPY: begin
            if (i_copy_done[port]) begin
              state_r[port]      <= PORT_DONE;
              o_event_done[port] <= 1'b1;
            end
          end
          default: begin
            if (commit_request && !request_refused && (32'(i_request.port) == port)) begin
              state_r[port] <= PORT_QUEUED;
            end
          end
        endcase
      end
    end
  end

  assign o_bank_swap = bank_swap_r;

  // Walk, swap wait or copy of any port, for the table RAM sleep
  always_comb begin
    o_active = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if ((state_r[port] == PORT_WALK) || (state_r[port] == PORT_SWAP_WAIT) ||
          (state_r[port] == PORT_COPY)) begin
        o_active = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_walking))
  else $error("gdb_regs_commit: two ports walking");

  a_walk_within_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   slot_busy_r && (slot_count_r == SLOT_W'(COMMIT_SLOT - 1))
                   |-> result_valid_r || i_walk_done)
  else $error("gdb_regs_commit: walk of port %0d overran its slot", walk_port_r);

  a_one_result_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_done |-> !result_valid_r)
  else $error("gdb_regs_commit: second walk result in one slot");

  a_done_for_walker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_done |-> o_walking[walk_port_r])
  else $error("gdb_regs_commit: walk result without a walking port");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_assert
    a_swap_outside_solve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap[port] |-> !i_solve_busy[port])
    else $error("gdb_regs_commit: swap during a solve of port %0d", port);

    a_copy_done_in_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_copy_done[port] |-> (state_r[port] == PORT_COPY))
    else $error("gdb_regs_commit: copy done outside the copy of port %0d", port);

    // Check 1 places every cutoff at least CUTOFF_MIN cycles after the frame
    // start, which is after the end of the copy of a swap at that start.
    a_copy_before_cutoff :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[port] == PORT_COPY) |-> !i_frame_status[port].cutoff)
    else $error("gdb_regs_commit: cutoff of port %0d during its configuration copy", port);
  end
`endif

endmodule
