// =============================================================================
// gdb_regs_walk_window.sv : commit walk window checks and circuit-emulation size
// =============================================================================

module gdb_regs_walk_window
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned FRAME_WORDS     = gdb_pkg::FRAME_WORDS,
    parameter  int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned ONUS_PER_PORT   = gdb_pkg::ONUS_PER_PORT,
    localparam int unsigned ALLOC_W         = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned CE_W            = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_check,
    input logic i_valid,

    // Entries as read, one stage apart: window, its SLA entry, then its ONU
    input gdb_pkg::window_entry_t        i_window,
    input logic                          i_window_bad,
    // The window pipeline reads a few fields of the SLA entry.
    /* verilator lint_off UNUSEDSIGNAL */
    input gdb_pkg::sla_entry_t           i_sla,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_sla_bad,
    input logic                   [17:0] i_onu_overhead,
    input logic                          i_onu_bad,

    output logic               o_onu_due,
    output logic               o_failed,
    output logic [        4:0] o_error,
    // An unreadable SLA or ONU entry gives its own index
    output logic               o_entry_other,
    output logic [        8:0] o_entry,
    output logic [        7:0] o_window_count,
    output logic [        2:0] o_period_max,
    output logic               o_ce_write,
    output logic [ALLOC_W-1:0] o_ce_alloc,
    output logic [   CE_W-1:0] o_ce_data
);

  // Stage data. Each stage keeps whole entries and reads a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_pkg::window_entry_t                       window_s2_r;
  gdb_pkg::window_entry_t                       window_s3_r;
  gdb_pkg::window_entry_t                       window_s4_r;
  gdb_pkg::sla_entry_t                          sla_s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [                7:0] ce_circuits_s4_r;
  logic                                         alloc_ok_s2_r;
  logic                                         alloc_ok_s3_r;
  logic                                         alloc_ok_s4_r;
  logic                   [ gdb_pkg::ONU_W-1:0] alloc_onu_s4_r;
  logic                   [               17:0] overhead_s4_r;
  logic                   [               19:0] ce_words_s4_r;
  logic                   [               17:0] window_end_s4_r;
  logic                                         window_bad_s2_r;
  logic                                         window_bad_s3_r;
  logic                                         window_bad_s4_r;
  logic                                         sla_bad_s3_r;
  logic                                         sla_bad_s4_r;
  logic                                         onu_read_s3_r;
  logic                                         onu_bad_s4_r;

  // Window list state
  logic                   [ALLOCS_PER_PORT-1:0] has_window_r;
  logic                   [                7:0] window_count_r;
  logic                   [                2:0] period_max_r;
  logic                                         previous_valid_r;
  logic                   [               17:0] previous_start_r;
  logic                   [               17:0] previous_end_r;

  logic                                         checked;
  logic                                         accept;
  logic                   [                9:0] ce_overhead_bytes;
  logic                   [                9:0] ce_overhead_words;

  assign ce_overhead_bytes = 10'(sla_s3_r.ce_overhead) + 10'd3;
  assign ce_overhead_words = ce_overhead_bytes >> 2;

  // ===========================================================================
  // Checks, four stages after the window read
  // ===========================================================================

  // Check 24 covers disabled windows too, since a bad word cannot show its
  // enable.
  assign checked = i_check && i_valid && window_s4_r.enable && !window_bad_s4_r;

  always_comb begin
    o_failed      = 1'b0;
    o_error       = ERROR_NONE;
    o_entry_other = 1'b0;
    o_entry       = '0;
    if (i_check && i_valid && window_bad_s4_r) begin
      o_failed = 1'b1;
      o_error  = ERROR_WINDOW_UNREADABLE;
    end else if (checked) begin
      o_failed = 1'b1;
      if (sla_bad_s4_r) begin
        o_error       = ERROR_SLA_UNREADABLE;
        o_entry_other = 1'b1;
        o_entry       = 9'(window_s4_r.alloc);
      end else if (onu_bad_s4_r) begin
        o_error       = ERROR_ONU_UNREADABLE;
        o_entry_other = 1'b1;
        o_entry       = 9'(alloc_onu_s4_r);
      end else if (!alloc_ok_s4_r) begin
        o_error = ERROR_WINDOW_ALLOC;
      end else if (window_s4_r.onu != alloc_onu_s4_r) begin
        o_error = ERROR_WINDOW_ONU;
      end else if (has_window_r[ALLOC_W'(window_s4_r.alloc)]) begin
        o_error = ERROR_WINDOW_SHARED;
      end else if (8'(window_s4_r.phase) >= (8'd1 << window_s4_r.period_log2)) begin
        o_error = ERROR_WINDOW_PHASE;
      end else if (previous_valid_r && (18'(window_s4_r.start) < previous_start_r)) begin
        o_error = ERROR_WINDOW_ORDER;
      end else if (previous_valid_r && (18'(window_s4_r.start) < previous_end_r)) begin
        o_error = ERROR_WINDOW_OVERLAP;
      end else if (32'(window_end_s4_r) > FRAME_WORDS) begin
        o_error = ERROR_WINDOW_FRAME;
      end else if (20'(window_s4_r.size) < (20'(overhead_s4_r) + ce_words_s4_r)) begin
        o_error = ERROR_WINDOW_SIZE;
      end else begin
        o_failed = 1'b0;
      end
    end
  end

  assign accept = checked && !o_failed;

  // ===========================================================================
  // Pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_s2_r      <= '0;
      window_s3_r      <= '0;
      window_s4_r      <= '0;
      sla_s3_r         <= '0;
      ce_circuits_s4_r <= '0;
      alloc_ok_s2_r    <= 1'b0;
      alloc_ok_s3_r    <= 1'b0;
      alloc_ok_s4_r    <= 1'b0;
      alloc_onu_s4_r   <= '0;
      overhead_s4_r    <= '0;
      ce_words_s4_r    <= '0;
      window_end_s4_r  <= '0;
      window_bad_s2_r  <= 1'b0;
      window_bad_s3_r  <= 1'b0;
      window_bad_s4_r  <= 1'b0;
      sla_bad_s3_r     <= 1'b0;
      sla_bad_s4_r     <= 1'b0;
      onu_read_s3_r    <= 1'b0;
      onu_bad_s4_r     <= 1'b0;
      has_window_r     <= '0;
      window_count_r   <= '0;
      period_max_r     <= '0;
      previous_valid_r <= 1'b0;
      previous_start_r <= '0;
      previous_end_r   <= '0;
    end else begin
      if (i_clear) begin
        has_window_r     <= '0;
        window_count_r   <= '0;
        period_max_r     <= '0;
        previous_valid_r <= 1'b0;
      end

      // Read flags, each with the read that the walk made
      window_bad_s2_r  <= i_window_bad;
      window_bad_s3_r  <= window_bad_s2_r;
      window_bad_s4_r  <= window_bad_s3_r;
      sla_bad_s3_r     <= alloc_ok_s2_r && i_sla_bad;
      sla_bad_s4_r     <= sla_bad_s3_r;
      onu_read_s3_r    <= window_s2_r.enable && alloc_ok_s2_r &&
                          (32'(i_sla.onu) < ONUS_PER_PORT);
      onu_bad_s4_r     <= onu_read_s3_r && i_onu_bad;
      // Stage 2: window entry, allocation read issued
      window_s2_r      <= i_window;
      alloc_ok_s2_r    <= i_window.enable && (32'(i_window.alloc) < ALLOCS_PER_PORT);

      // Stage 3: SLA entry, ONU read issued
      window_s3_r      <= window_s2_r;
      sla_s3_r         <= i_sla;
      alloc_ok_s3_r    <= alloc_ok_s2_r && i_sla.enable && (32'(i_sla.onu) < ONUS_PER_PORT);

      // Stage 4: overhead and payload
      window_s4_r      <= window_s3_r;
      ce_circuits_s4_r <= sla_s3_r.ce_circuits;
      alloc_ok_s4_r    <= alloc_ok_s3_r;
      alloc_onu_s4_r   <= sla_s3_r.onu;
      overhead_s4_r    <= i_onu_overhead;
      window_end_s4_r  <= 18'(window_s3_r.start) + 18'(window_s3_r.size);
      if ((window_s3_r.kind == gdb_pkg::WINDOW_FIXED) && (sla_s3_r.ce_circuits != '0)) begin
        ce_words_s4_r <= 20'(sla_s3_r.ce_circuits) *
                         ((20'd8 << window_s3_r.period_log2) + 20'(ce_overhead_words));
      end else begin
        ce_words_s4_r <= 20'(sla_s3_r.fixed_words);
      end

      // Stage 5: checked, list state advanced
      if (accept) begin
        has_window_r[ALLOC_W'(window_s4_r.alloc)] <= 1'b1;
        window_count_r <= window_count_r + 1'b1;
        previous_valid_r <= 1'b1;
        previous_start_r <= 18'(window_s4_r.start);
        previous_end_r <= window_end_s4_r;
        if (window_s4_r.period_log2 > period_max_r) begin
          period_max_r <= window_s4_r.period_log2;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_onu_due      = window_s2_r.enable && alloc_ok_s2_r;
  assign o_window_count = window_count_r;
  assign o_period_max   = period_max_r;

  always_comb begin
    o_ce_write = accept;
    o_ce_alloc = ALLOC_W'(window_s4_r.alloc);
    o_ce_data  = (ce_words_s4_r > 20'hFFFF) ? '1 : CE_W'(ce_words_s4_r);
    if ((window_s4_r.kind != gdb_pkg::WINDOW_FIXED) || (ce_circuits_s4_r == '0)) begin
      o_ce_data = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ce_write_checked :
  assert property (@(posedge i_clk) i_rst_n && o_ce_write |-> i_check && window_s4_r.enable)
  else $error("gdb_regs_walk_window: size written for an unchecked window");
`endif

endmodule
