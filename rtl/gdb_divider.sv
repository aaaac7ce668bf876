// =============================================================================
// gdb_divider.sv : restoring divider, one quotient bit per cycle
// =============================================================================

module gdb_divider #(
    parameter int unsigned NUM_W = 24,
    parameter int unsigned DEN_W = 16,
    parameter int unsigned QUO_W = 24
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_start,
    input  logic [NUM_W-1:0] i_numerator,
    input  logic [DEN_W-1:0] i_denominator,
    output logic             o_busy,
    output logic             o_done,
    output logic [QUO_W-1:0] o_quotient
);

  // Only the low STEPS bits of the quotient are worked out. A numerator whose
  // quotient needs more bits saturates, as does a zero denominator.
  localparam int unsigned STEPS = (QUO_W < NUM_W) ? QUO_W : NUM_W;
  localparam int unsigned HIGH_W = NUM_W - STEPS;
  localparam int unsigned COMPARE_W = (HIGH_W > DEN_W) ? HIGH_W : DEN_W;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(STEPS - 1);

  logic                 start;
  logic [COMPARE_W-1:0] numerator_high;
  logic                 saturate;

  logic                 busy_r;
  logic                 done_r;
  logic [   STEP_W-1:0] step_r;
  logic                 saturate_r;
  logic [    DEN_W-1:0] denominator_r;
  logic [    DEN_W-1:0] remainder_r;
  logic [    STEPS-1:0] work_r;

  logic [      DEN_W:0] shifted;
  logic [    DEN_W+1:0] difference;
  logic                 quotient_bit;
  logic [    DEN_W-1:0] remainder_nxt;
  logic [    STEPS-1:0] work_nxt;

  assign start = i_start && !busy_r;

  // Overflow check
  if (HIGH_W > 0) begin : g_high
    assign numerator_high = COMPARE_W'(i_numerator[NUM_W-1:STEPS]);
  end else begin : g_no_high
    assign numerator_high = '0;
  end

  assign saturate = (i_denominator == '0) || (numerator_high >= COMPARE_W'(i_denominator));

  // Trial subtract
  assign shifted = {remainder_r, work_r[STEPS-1]};
  assign difference = {1'b0, shifted} - {2'b00, denominator_r};
  assign quotient_bit = !difference[DEN_W+1];
  assign remainder_nxt = quotient_bit ? difference[DEN_W-1:0] : shifted[DEN_W-1:0];

  if (STEPS > 1) begin : g_shift
    assign work_nxt = {work_r[STEPS-2:0], quotient_bit};
  end else begin : g_single
    assign work_nxt = quotient_bit;
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else begin
      done_r <= busy_r && (step_r == LAST_STEP);
      if (start) begin
        busy_r <= 1'b1;
        step_r <= '0;
      end else if (busy_r) begin
        busy_r <= (step_r != LAST_STEP);
        step_r <= step_r + 1'b1;
      end
    end
  end

  // Datapath
  // The remainder starts from the numerator bits above the quotient, which
  // are below the denominator whenever the result does not saturate.
  always_ff @(posedge i_clk) begin
    if (start) begin
      saturate_r    <= saturate;
      denominator_r <= i_denominator;
      remainder_r   <= DEN_W'(numerator_high);
      work_r        <= i_numerator[STEPS-1:0];
    end else if (busy_r) begin
      remainder_r <= remainder_nxt;
      work_r      <= work_nxt;
    end
  end

  assign o_busy     = busy_r;
  assign o_done     = done_r;
  assign o_quotient = saturate_r ? '1 : QUO_W'(work_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The reset is named in each property rather than in disable iff, which
  // reads its value after the edge and so misses a reset of one cycle.
  a_start_when_idle :
  assert property (@(posedge i_clk) i_rst_n && i_start |-> !busy_r)
  else $error("gdb_divider: start while busy");

  a_start_taken :
  assert property (@(posedge i_clk) i_rst_n && start |=> busy_r && (step_r == '0))
  else $error("gdb_divider: start not taken");

  a_step_advances :
  assert property (@(posedge i_clk) i_rst_n && busy_r && (step_r != LAST_STEP)
                   |=> busy_r && !done_r && (step_r == $past(
      step_r
  ) + 1'b1))
  else $error("gdb_divider: step did not advance");

  a_done_after_last_step :
  assert property (@(posedge i_clk) i_rst_n && busy_r && (step_r == LAST_STEP)
                   |=> done_r && !busy_r)
  else $error("gdb_divider: done not after the last step");

  a_done_pulse :
  assert property (@(posedge i_clk) done_r |=> !done_r)
  else $error("gdb_divider: done held");

  a_remainder_below_denominator :
  assert property (@(posedge i_clk) i_rst_n && busy_r && !saturate_r
                   |-> (remainder_r < denominator_r))
  else $error("gdb_divider: partial remainder not below the denominator");
`endif

endmodule
