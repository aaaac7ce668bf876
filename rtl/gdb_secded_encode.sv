// =============================================================================
// gdb_secded_encode.sv : Hsiao SECDED check bits of one word
// =============================================================================

module gdb_secded_encode
  import gdb_secded_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam columns_t COLUMNS = data_columns(DATA_W);

  // ===========================================================================
  // Check bits
  // ===========================================================================

  // Check bit i is the parity of the data bits whose column has bit i set
  for (genvar row = 0; row < CHECK_W; row++) begin : g_row
    logic [DATA_W-1:0] row_mask;

    for (genvar column = 0; column < DATA_W; column++) begin : g_column
      assign row_mask[column] = COLUMNS[column][row];
    end

    assign o_check[row] = ^(i_data & row_mask);
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if ((DATA_W < 1) || (DATA_W > MAX_DATA_W)) begin : g_width_check
    $error("gdb_secded_encode: DATA_W %0d is outside 1 to %0d", DATA_W, MAX_DATA_W);
  end else if (!columns_valid(DATA_W)) begin : g_column_check
    $error("gdb_secded_encode: the columns for DATA_W %0d are not distinct odd weights", DATA_W);
  end

endmodule
