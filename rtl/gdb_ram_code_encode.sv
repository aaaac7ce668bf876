// =============================================================================
// gdb_ram_code_encode.sv : check bits of every lane not written raw
// =============================================================================

module gdb_ram_code_encode
  import gdb_ram_code_pkg::*;
#(
    parameter  bit          SECDED = 1'b0,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned LANE_W = 64,
    localparam int unsigned LANES  = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W = code_width(SECDED, WIDTH, LANE_W)
) (
    input  logic [CODE_W-1:0] i_word,
    input  logic [ LANES-1:0] i_raw,
    output logic [CODE_W-1:0] o_code
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned CODE_OFFSET = lane_code_offset(SECDED, WIDTH, LANE_W, lane);
    localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
    localparam int unsigned CHECK_W = lane_check_width(SECDED, WIDTH, LANE_W, lane);

    assign o_code[CODE_OFFSET+:DATA_W] = i_word[CODE_OFFSET+:DATA_W];

    if (CHECK_W > 0) begin : g_check
      logic [CHECK_W-1:0] check;

      gdb_secded_encode #(
          .DATA_W(DATA_W)
      ) u_encode (
          .i_data (i_word[CODE_OFFSET+:DATA_W]),
          .o_check(check)
      );

      assign o_code[CODE_OFFSET+DATA_W+:CHECK_W] = i_raw[lane] ?
          i_word[CODE_OFFSET+DATA_W+:CHECK_W] : check;
    end else begin : g_plain
      /* verilator lint_off UNUSEDSIGNAL */
      // Without check bits a raw lane is stored like any other.
      logic unused_raw;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unused_raw = i_raw[lane];
    end
  end

endmodule
