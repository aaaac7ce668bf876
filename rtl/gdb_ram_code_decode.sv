// =============================================================================
// gdb_ram_code_decode.sv : corrected data and flags of every lane
// =============================================================================

module gdb_ram_code_decode
  import gdb_ram_code_pkg::*;
#(
    parameter  bit          SECDED = 1'b0,
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned LANE_W = 64,
    localparam int unsigned LANES  = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W = code_width(SECDED, WIDTH, LANE_W)
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [ WIDTH-1:0] o_data,
    output logic [ LANES-1:0] o_corrected,
    output logic [ LANES-1:0] o_uncorrectable
);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
    localparam int unsigned CODE_OFFSET = lane_code_offset(SECDED, WIDTH, LANE_W, lane);
    localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
    localparam int unsigned CHECK_W = lane_check_width(SECDED, WIDTH, LANE_W, lane);

    if (CHECK_W > 0) begin : g_check
      /* verilator lint_off UNUSEDSIGNAL */
      // The syndrome is not used by the wrappers.
      logic [CHECK_W-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      gdb_secded_decode #(
          .DATA_W(DATA_W)
      ) u_decode (
          .i_data         (i_code[CODE_OFFSET+:DATA_W]),
          .i_check        (i_code[CODE_OFFSET+DATA_W+:CHECK_W]),
          .o_data         (o_data[DATA_OFFSET+:DATA_W]),
          .o_corrected    (o_corrected[lane]),
          .o_uncorrectable(o_uncorrectable[lane]),
          .o_syndrome     (syndrome)
      );
    end else begin : g_plain
      assign o_data[DATA_OFFSET+:DATA_W] = i_code[CODE_OFFSET+:DATA_W];
      assign o_corrected[lane]           = 1'b0;
      assign o_uncorrectable[lane]       = 1'b0;
    end
  end

endmodule
