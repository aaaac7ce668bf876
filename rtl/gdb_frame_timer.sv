// =============================================================================
// gdb_frame_timer.sv : frame position, strobes and superframe count
// =============================================================================

module gdb_frame_timer #(
    parameter  int unsigned FRAME_WORDS      = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned SYNC_LOSS_FRAMES = 4,
    localparam int unsigned WORD_W           = gdb_pkg::WORD_W,
    localparam int unsigned SFC_W            = gdb_pkg::SFC_W
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_frame_sync,
    input  logic                                i_enable,
    input  logic                   [WORD_W-1:0] i_cutoff,
    input  logic                   [WORD_W-1:0] i_deadline,
    output gdb_pkg::frame_status_t              o_status,
    output logic                                o_sync_error,
    output logic                                o_sync_loss
);

  localparam int unsigned MISS_W = (SYNC_LOSS_FRAMES > 2) ? $clog2(SYNC_LOSS_FRAMES) : 1;
  localparam logic [WORD_W-1:0] LAST_POSITION = WORD_W'(FRAME_WORDS - 1);
  localparam logic [MISS_W-1:0] LAST_MISS = MISS_W'(SYNC_LOSS_FRAMES - 1);

  logic              sync_level_r;
  logic              sync_pulse;
  logic              frame_end;
  logic [WORD_W-1:0] position_step;

  logic [WORD_W-1:0] position_r;
  logic [WORD_W-1:0] position_nxt;
  logic [ SFC_W-1:0] count_r;
  logic [ SFC_W-1:0] count_nxt;
  logic [MISS_W-1:0] miss_r;
  logic [MISS_W-1:0] miss_nxt;
  logic              in_sync_r;
  logic              in_sync_nxt;
  logic              frame_start_r;
  logic              frame_start_nxt;
  logic              cutoff_r;
  logic              cutoff_nxt;
  logic              deadline_r;
  logic              deadline_nxt;
  logic              sync_error_r;
  logic              sync_error_nxt;
  logic              sync_loss_r;
  logic              sync_loss_nxt;

  // ===========================================================================
  // Sync pulse and free-running position
  // ===========================================================================

  // Only the first cycle of a high period is a pulse.
  assign sync_pulse    = i_frame_sync && !sync_level_r;
  assign frame_end     = (position_r == LAST_POSITION);
  assign position_step = frame_end ? '0 : position_r + 1'b1;

  // ===========================================================================
  // Sync check
  // ===========================================================================

  always_comb begin
    position_nxt    = position_step;
    in_sync_nxt     = in_sync_r;
    miss_nxt        = miss_r;
    frame_start_nxt = 1'b0;
    sync_error_nxt  = 1'b0;
    sync_loss_nxt   = 1'b0;

    if (!i_enable) begin
      position_nxt = '0;
      in_sync_nxt  = 1'b0;
      miss_nxt     = '0;
    end else if (!in_sync_r) begin
      // Acquisition
      if (sync_pulse) begin
        position_nxt    = '0;
        in_sync_nxt     = 1'b1;
        frame_start_nxt = 1'b1;
      end
    end else if (frame_end) begin
      if (sync_pulse) begin
        miss_nxt        = '0;
        frame_start_nxt = 1'b1;
      end else if (miss_r == LAST_MISS) begin
        in_sync_nxt    = 1'b0;
        miss_nxt       = '0;
        sync_error_nxt = 1'b1;
        sync_loss_nxt  = 1'b1;
      end else begin
        // Flywheel frame
        miss_nxt        = miss_r + 1'b1;
        frame_start_nxt = 1'b1;
        sync_error_nxt  = 1'b1;
      end
    end else if (sync_pulse) begin
      // Misplaced pulse, position kept
      sync_error_nxt = 1'b1;
    end
  end

  // ===========================================================================
  // Superframe count and strobes
  // ===========================================================================

  assign count_nxt    = frame_start_nxt ? count_r + 1'b1 : count_r;
  assign cutoff_nxt   = in_sync_nxt && (position_nxt == i_cutoff);
  assign deadline_nxt = in_sync_nxt && (position_nxt == i_deadline);

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_level_r  <= 1'b0;
      position_r    <= '0;
      count_r       <= '0;
      miss_r        <= '0;
      in_sync_r     <= 1'b0;
      frame_start_r <= 1'b0;
      cutoff_r      <= 1'b0;
      deadline_r    <= 1'b0;
      sync_error_r  <= 1'b0;
      sync_loss_r   <= 1'b0;
    end else begin
      sync_level_r  <= i_frame_sync;
      position_r    <= position_nxt;
      count_r       <= count_nxt;
      miss_r        <= miss_nxt;
      in_sync_r     <= in_sync_nxt;
      frame_start_r <= frame_start_nxt;
      cutoff_r      <= cutoff_nxt;
      deadline_r    <= deadline_nxt;
      sync_error_r  <= sync_error_nxt;
      sync_loss_r   <= sync_loss_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_status.frame_start = frame_start_r;
  assign o_status.cutoff      = cutoff_r;
  assign o_status.deadline    = deadline_r;
  assign o_status.in_sync     = in_sync_r;
  assign o_status.position    = position_r;
  assign o_status.count       = count_r;
  assign o_sync_error         = sync_error_r;
  assign o_sync_loss          = sync_loss_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (FRAME_WORDS > 1 && FRAME_WORDS <= 2 ** WORD_W)
    else $fatal(1, "gdb_frame_timer: FRAME_WORDS %0d out of range", FRAME_WORDS);
    assert (SYNC_LOSS_FRAMES >= 1 && SYNC_LOSS_FRAMES <= 2 ** MISS_W)
    else $fatal(1, "gdb_frame_timer: SYNC_LOSS_FRAMES %0d out of range", SYNC_LOSS_FRAMES);
  end

  a_sync_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_frame_sync))
  else $error("gdb_frame_timer: frame sync unknown");

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_status, o_sync_error, o_sync_loss}
  ))
  else $error("gdb_frame_timer: output unknown");

  a_position_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(position_r) < FRAME_WORDS)
  else $error("gdb_frame_timer: position %0d past the frame", position_r);

  a_frame_start_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start_r |-> in_sync_r && (position_r == '0))
  else $error("gdb_frame_timer: frame start away from word 0");

  a_strobes_in_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (frame_start_r || cutoff_r || deadline_r) |-> in_sync_r)
  else $error("gdb_frame_timer: strobe while out of sync");

  a_cutoff_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cutoff_r |-> (position_r == $past(
      i_cutoff
  )))
  else $error("gdb_frame_timer: cutoff away from its setting");

  a_deadline_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deadline_r |-> (position_r == $past(
      i_deadline
  )))
  else $error("gdb_frame_timer: deadline away from its setting");

  a_count_changes_at_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (count_r != $past(
      count_r
  )) |-> frame_start_r && (count_r == $past(
      count_r
  ) + 1'b1))
  else $error("gdb_frame_timer: superframe count moved outside a frame start");

  a_position_advances_in_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (in_sync_r && $past(
      in_sync_r
  ) && !frame_start_r) |-> (position_r == $past(
      position_r
  ) + 1'b1))
  else $error("gdb_frame_timer: position skipped while in sync");

  a_loss_is_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sync_loss_r |-> sync_error_r && !in_sync_r && !frame_start_r)
  else $error("gdb_frame_timer: sync loss without its error");
`endif

endmodule
