// =============================================================================
// gdb_ecc_report.sv : error and scrub write report of a unit's RAMs
// =============================================================================

module gdb_ecc_report #(
    parameter  int unsigned RAMS          = 1,
    parameter  int unsigned LANES         = 1,
    parameter  int unsigned ADDR_W        = 9,
    parameter  int unsigned INSTANCE_BASE = 0,
    localparam int unsigned INSTANCE_W    = 7,
    localparam int unsigned WORD_ADDR_W   = 12,
    localparam int unsigned LANE_SEL_W    = 2,
    localparam int unsigned COUNT_W       = 5
) (
    // Reads whose data leave the RAMs in this cycle
    input  logic [       RAMS-1:0]             i_counted,
    input  logic [       RAMS-1:0][ADDR_W-1:0] i_addr,
    input  logic [       RAMS-1:0][ LANES-1:0] i_corrected,
    input  logic [       RAMS-1:0][ LANES-1:0] i_uncorrectable,
    input  logic [       RAMS-1:0]             i_scrub_write,
    output logic [    COUNT_W-1:0]             o_ecc_corrected,
    output logic [    COUNT_W-1:0]             o_ecc_uncorrectable,
    output logic                               o_ecc_first_valid,
    output logic [ INSTANCE_W-1:0]             o_ecc_first_instance,
    output logic [WORD_ADDR_W-1:0]             o_ecc_first_word,
    output logic [ LANE_SEL_W-1:0]             o_ecc_first_lane,
    output logic [    COUNT_W-1:0]             o_scrub_writes
);

  // ===========================================================================
  // Lane counts
  // ===========================================================================

  always_comb begin
    o_ecc_corrected     = '0;
    o_ecc_uncorrectable = '0;
    o_scrub_writes      = '0;
    for (int unsigned ram = 0; ram < RAMS; ram++) begin
      o_scrub_writes = o_scrub_writes + COUNT_W'(i_scrub_write[ram]);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        o_ecc_corrected = o_ecc_corrected + COUNT_W'(i_counted[ram] && i_corrected[ram][lane]);
        o_ecc_uncorrectable = o_ecc_uncorrectable
                              + COUNT_W'(i_counted[ram] && i_uncorrectable[ram][lane]);
      end
    end
  end

  // ===========================================================================
  // First uncorrectable lane
  // ===========================================================================

  // Lowest instance, then lowest lane
  always_comb begin
    o_ecc_first_valid    = 1'b0;
    o_ecc_first_instance = '0;
    o_ecc_first_word     = '0;
    o_ecc_first_lane     = '0;
    for (int ram = int'(RAMS) - 1; ram >= 0; ram--) begin
      for (int lane = int'(LANES) - 1; lane >= 0; lane--) begin
        if (i_counted[ram] && i_uncorrectable[ram][lane]) begin
          o_ecc_first_valid    = 1'b1;
          o_ecc_first_instance = INSTANCE_W'(INSTANCE_BASE + ram);
          o_ecc_first_word     = WORD_ADDR_W'(i_addr[ram]);
          o_ecc_first_lane     = LANE_SEL_W'(lane);
        end
      end
    end
  end

endmodule
