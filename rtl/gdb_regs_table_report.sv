// =============================================================================
// gdb_regs_table_report.sv : counted lanes and repair requests of one table
// =============================================================================

module gdb_regs_table_report
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned RAMS           = 2,
    parameter  int unsigned LANES          = 2,
    parameter  int unsigned ADDR_W         = 9,
    parameter  int unsigned FIRST_INSTANCE = 55,
    localparam int unsigned COUNT_W        = $clog2(RAMS * LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Reads of this cycle: the lanes their readers use, whether a reader
    // asks for a repair, the table address and the word address reported
    input logic [RAMS-1:0][     LANES-1:0] i_used,
    input logic [RAMS-1:0]                 i_repairs,
    input logic [RAMS-1:0][    ADDR_W-1:0] i_word,
    input logic [RAMS-1:0][ECC_WORD_W-1:0] i_ecc_word,

    // Flags of those reads, one cycle later
    input logic [RAMS-1:0][LANES-1:0] i_corrected,
    input logic [RAMS-1:0][LANES-1:0] i_uncorrectable,

    output logic [   COUNT_W-1:0] o_corrected,
    output logic [   COUNT_W-1:0] o_uncorrectable,
    output logic                  o_first_valid,
    output logic [INSTANCE_W-1:0] o_first_instance,
    output logic [ECC_WORD_W-1:0] o_first_word,
    output logic [ECC_LANE_W-1:0] o_first_lane,
    output logic                  o_repair_request,
    output logic [    ADDR_W-1:0] o_repair_word
);

  logic [RAMS-1:0][     LANES-1:0] used_r;
  logic [RAMS-1:0]                 repairs_r;
  logic [RAMS-1:0][    ADDR_W-1:0] word_r;
  logic [RAMS-1:0][ECC_WORD_W-1:0] ecc_word_r;
  logic [RAMS-1:0][     LANES-1:0] corrected;
  logic [RAMS-1:0][     LANES-1:0] uncorrectable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r     <= '0;
      repairs_r  <= '0;
      word_r     <= '0;
      ecc_word_r <= '0;
    end else begin
      used_r    <= i_used;
      repairs_r <= i_repairs;
      for (int ram = 0; ram < RAMS; ram++) begin
        if (i_used[ram] != '0) begin
          word_r[ram]     <= i_word[ram];
          ecc_word_r[ram] <= i_ecc_word[ram];
        end
      end
    end
  end

  // ===========================================================================
  // Counted lanes and the first uncorrectable one
  // ===========================================================================

  always_comb begin
    o_corrected      = '0;
    o_uncorrectable  = '0;
    o_first_valid    = 1'b0;
    o_first_instance = '0;
    o_first_word     = '0;
    o_first_lane     = '0;
    for (int ram = RAMS - 1; ram >= 0; ram--) begin
      corrected[ram]     = i_corrected[ram] & used_r[ram];
      uncorrectable[ram] = i_uncorrectable[ram] & used_r[ram];
      o_corrected += COUNT_W'($countones(corrected[ram]));
      o_uncorrectable += COUNT_W'($countones(uncorrectable[ram]));
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (uncorrectable[ram][lane]) begin
          o_first_valid    = 1'b1;
          o_first_instance = INSTANCE_W'(FIRST_INSTANCE + ram);
          o_first_word     = ecc_word_r[ram];
          o_first_lane     = ECC_LANE_W'(lane);
        end
      end
    end
  end

  // ===========================================================================
  // Repair request
  // ===========================================================================

  // A reader that finds a lane it uses uncorrectable asks for a repair of
  // its word. Scrub and repair reads ask for none.
  always_comb begin
    o_repair_request = 1'b0;
    o_repair_word    = '0;
    for (int ram = RAMS - 1; ram >= 0; ram--) begin
      if (repairs_r[ram] && (uncorrectable[ram] != '0)) begin
        o_repair_request = 1'b1;
        o_repair_word    = word_r[ram];
      end
    end
  end

endmodule
