// =============================================================================
// gdb_ram_code_merge.sv : write data and raw lanes in codeword layout
// =============================================================================

module gdb_ram_code_merge
  import gdb_ram_code_pkg::*;
#(
    parameter  bit          SECDED = 1'b0,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned LANE_W = 64,
    localparam int unsigned LANES  = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W = code_width(SECDED, WIDTH, LANE_W)
) (
    input  logic [ WIDTH-1:0] i_data,
    input  logic [ LANES-1:0] i_raw,
    input  logic [CODE_W-1:0] i_code,
    output logic [CODE_W-1:0] o_word
);

  // A raw lane is copied whole. Any other lane takes its data bits from
  // i_data and leaves its check bits at zero for the encoder to fill.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
    localparam int unsigned CODE_OFFSET = lane_code_offset(SECDED, WIDTH, LANE_W, lane);
    localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
    localparam int unsigned CHECK_W = lane_check_width(SECDED, WIDTH, LANE_W, lane);

    assign o_word[CODE_OFFSET+:DATA_W] = i_raw[lane] ? i_code[CODE_OFFSET+:DATA_W] :
        i_data[DATA_OFFSET+:DATA_W];

    if (CHECK_W > 0) begin : g_check
      assign o_word[CODE_OFFSET+DATA_W+:CHECK_W] = i_raw[lane] ?
          i_code[CODE_OFFSET+DATA_W+:CHECK_W] : '0;
    end
  end

endmodule
