// =============================================================================
// gdb_regs_place.sv : first-fit placement of one discovery window
// =============================================================================

module gdb_regs_place (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_load,
    input  logic                   [17:0] i_offset,
    input  logic                   [17:0] i_size,
    input  logic                          i_valid,
    // Placement looks at the position of a window only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_pkg::window_entry_t        i_window,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [17:0] o_candidate,
    output logic                   [17:0] o_candidate_end
);

  logic        valid_s1_r;
  logic        enable_s1_r;
  logic [17:0] start_s1_r;
  logic [17:0] end_s1_r;
  logic        valid_s2_r;
  logic        enable_s2_r;
  logic [17:0] start_s2_r;
  logic [17:0] end_s2_r;
  logic [17:0] end_plus_s2_r;
  logic [17:0] candidate_r;
  logic [17:0] candidate_end_r;
  logic        meets;

  // ===========================================================================
  // Window ends
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s1_r    <= 1'b0;
      enable_s1_r   <= 1'b0;
      start_s1_r    <= '0;
      end_s1_r      <= '0;
      valid_s2_r    <= 1'b0;
      enable_s2_r   <= 1'b0;
      start_s2_r    <= '0;
      end_s2_r      <= '0;
      end_plus_s2_r <= '0;
    end else begin
      valid_s1_r    <= i_valid;
      enable_s1_r   <= i_window.enable;
      start_s1_r    <= 18'(i_window.start);
      end_s1_r      <= 18'(i_window.start) + 18'(i_window.size);
      valid_s2_r    <= valid_s1_r;
      enable_s2_r   <= enable_s1_r;
      start_s2_r    <= start_s1_r;
      end_s2_r      <= end_s1_r;
      end_plus_s2_r <= end_s1_r + i_size;
    end
  end

  // ===========================================================================
  // Candidate
  // ===========================================================================

  // The windows arrive in ascending order, so a window that meets the
  // candidate moves it to the window's end and no earlier window can meet it
  // again.
  assign meets = valid_s2_r && enable_s2_r && (start_s2_r < candidate_end_r) &&
                 (end_s2_r > candidate_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      candidate_r     <= '0;
      candidate_end_r <= '0;
    end else if (i_load) begin
      candidate_r     <= i_offset;
      candidate_end_r <= i_offset + i_size;
    end else if (meets) begin
      candidate_r     <= end_s2_r;
      candidate_end_r <= end_plus_s2_r;
    end
  end

  assign o_candidate     = candidate_r;
  assign o_candidate_end = candidate_end_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_candidate_moves_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meets |=> (candidate_r > $past(
      candidate_r
  )))
  else $error("gdb_regs_place: candidate moved backwards");

  a_no_load_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !valid_s2_r)
  else $error("gdb_regs_place: new pass before the last one drained");
`endif

endmodule
