// =============================================================================
// gdb_solver_writeback.sv : grant write-back, token debits and rotation
// =============================================================================

module gdb_solver_writeback
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 5
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic        [WORK_COUNT_W-1:0] i_work_count,
    input  logic        [       TAG_W-1:0] i_tag,
    input  rotation_t                      i_rotation,
    // Work RAM
    output logic                           o_work_read,
    output logic        [ WORK_ADDR_W-1:0] o_work_read_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // Write-back reads the grant, the poll flags and the assured part
    input  work_entry_t                    i_work_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_work_bad,
    output logic                           o_work_used,
    // Ingress and credit engine
    output logic                           o_writeback_valid,
    input  logic                           i_writeback_ready,
    output writeback_t                     o_writeback,
    output logic                           o_debit_valid,
    input  logic                           i_debit_ready,
    output debit_t                         o_debit,
    output logic                           o_rotation_valid,
    input  logic                           i_rotation_ready,
    output rotation_t                      o_rotation,
    // Status
    output logic                           o_busy,
    output logic                           o_done
);

  typedef enum logic [1:0] {
    BACK_IDLE,
    BACK_RUN,
    BACK_ROTATE
  } back_state_e;

  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WRITEBACK_W = $bits(writeback_t);
  localparam int unsigned DEBIT_W = $bits(debit_t);

  back_state_e                    state_r;
  logic        [WORK_COUNT_W-1:0] issue_index_r;
  logic                           read_valid_r;
  logic                           data_valid_r;
  logic                           entry_valid;
  logic        [FIFO_COUNT_W-1:0] writeback_count;
  logic        [FIFO_COUNT_W-1:0] debit_count;
  logic                           writeback_push_ready;
  logic                           debit_push_ready;
  logic                           issue;
  logic                           issue_done;
  logic                           fifos_empty;
  writeback_t                     writeback;
  debit_t                         debit;
  logic        [      WORD_W-1:0] assured_part;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  // A read is issued only while both FIFOs can take it and the two reads
  // before it, whose data come out of the decode stage of the work RAM
  assign issue_done = (issue_index_r == i_work_count);
  assign issue = (state_r == BACK_RUN) && !issue_done
      && ((32'(writeback_count) + 32'(read_valid_r) + 32'(data_valid_r) + 1) < FIFO_DEPTH)
      && ((32'(debit_count) + 32'(read_valid_r) + 32'(data_valid_r) + 1) < FIFO_DEPTH);
  assign fifos_empty = (writeback_count == '0) && (debit_count == '0);

  assign o_work_read = issue;
  assign o_work_read_addr = WORK_ADDR_W'(issue_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= BACK_IDLE;
      issue_index_r <= '0;
      read_valid_r  <= 1'b0;
      data_valid_r  <= 1'b0;
    end else begin
      read_valid_r <= issue;
      data_valid_r <= read_valid_r;
      if (issue) begin
        issue_index_r <= issue_index_r + 1'b1;
      end
      case (state_r)
        BACK_IDLE: begin
          if (i_start) begin
            state_r       <= BACK_RUN;
            issue_index_r <= '0;
          end
        end
        BACK_RUN: begin
          if (issue_done && !read_valid_r && !data_valid_r && fifos_empty) begin
            state_r <= BACK_ROTATE;
          end
        end
        default: begin
          if (i_rotation_ready) begin
            state_r <= BACK_IDLE;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Write-back and debit words
  // ===========================================================================

  // An uncorrectable work entry gives no write-back word and no debit
  assign entry_valid  = data_valid_r && !i_work_bad;
  assign o_work_used  = data_valid_r;

  assign assured_part = i_work_data.base + i_work_data.catchup;

  always_comb begin
    writeback           = '0;
    writeback.alloc     = i_work_data.alloc;
    writeback.words     = i_work_data.granted;
    writeback.poll_done = i_work_data.poll_mark && (i_work_data.granted != '0);
    writeback.tag       = i_tag;
  end

  // A poll grant is not drawn from the buckets
  always_comb begin
    debit       = '0;
    debit.alloc = i_work_data.alloc;
    if (!i_work_data.poll_grant) begin
      debit.assured_words = DEPTH_W'((i_work_data.granted < assured_part) ? i_work_data.granted
                                                                           : assured_part);
      debit.peak_words = DEPTH_W'(i_work_data.granted);
    end
  end

  gdb_fifo #(
      .WIDTH(WRITEBACK_W),
      .DEPTH(FIFO_DEPTH)
  ) u_writeback_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(entry_valid),
      .o_push_ready(writeback_push_ready),
      .i_push_data (writeback),
      .o_pop_valid (o_writeback_valid),
      .i_pop_ready (i_writeback_ready),
      .o_pop_data  (o_writeback),
      .o_count     (writeback_count)
  );

  gdb_fifo #(
      .WIDTH(DEBIT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_debit_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(entry_valid),
      .o_push_ready(debit_push_ready),
      .i_push_data (debit),
      .o_pop_valid (o_debit_valid),
      .i_pop_ready (i_debit_ready),
      .o_pop_data  (o_debit),
      .o_count     (debit_count)
  );

  assign o_rotation_valid = (state_r == BACK_ROTATE);
  assign o_rotation       = i_rotation;
  assign o_busy           = (state_r != BACK_IDLE);
  assign o_done           = (state_r == BACK_ROTATE) && i_rotation_ready;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_writeback_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_valid |-> writeback_push_ready)
  else $error("gdb_solver_writeback: write-back FIFO full");

  a_debit_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_valid |-> debit_push_ready)
  else $error("gdb_solver_writeback: debit FIFO full");

  a_rotation_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rotation_valid && !i_rotation_ready |=> o_rotation_valid && $stable(
      o_rotation
  ))
  else $error("gdb_solver_writeback: rotation changed before it was taken");
`endif

endmodule
