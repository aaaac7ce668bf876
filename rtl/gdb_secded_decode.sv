// =============================================================================
// gdb_secded_decode.sv : Hsiao SECDED syndrome, correction and flags
// =============================================================================

module gdb_secded_decode
  import gdb_secded_pkg::*;
#(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_corrected,
    output logic               o_uncorrectable,
    output logic [CHECK_W-1:0] o_syndrome
);

  localparam columns_t COLUMNS = data_columns(DATA_W);

  logic [CHECK_W-1:0] expected_check;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_match;
  logic [CHECK_W-1:0] check_match;
  logic               any_match;

  // ===========================================================================
  // Syndrome
  // ===========================================================================

  gdb_secded_encode #(
      .DATA_W(DATA_W)
  ) u_encode (
      .i_data (i_data),
      .o_check(expected_check)
  );

  assign syndrome = expected_check ^ i_check;

  // ===========================================================================
  // Column match
  // ===========================================================================

  // A single flipped data bit leaves its own column as the syndrome, and a
  // flipped check bit leaves a syndrome of weight one.
  for (genvar column = 0; column < DATA_W; column++) begin : g_data_match
    assign data_match[column] = (syndrome == COLUMNS[column][CHECK_W-1:0]);
  end

  for (genvar row = 0; row < CHECK_W; row++) begin : g_check_match
    assign check_match[row] = (syndrome == CHECK_W'(1 << row));
  end

  assign any_match       = |{data_match, check_match};

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Every column has odd weight, so two flips leave an even syndrome that
  // matches no column. An odd syndrome outside the columns is three or more
  // flips and is flagged as well.
  assign o_data          = i_data ^ data_match;
  assign o_corrected     = any_match;
  assign o_uncorrectable = (syndrome != '0) && !any_match;
  assign o_syndrome      = syndrome;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_flags_exclusive :
  assert final ($isunknown({i_data, i_check}) || !(o_corrected && o_uncorrectable))
  else $error("gdb_secded_decode: corrected and uncorrectable both set");

  a_one_column :
  assert final ($isunknown({i_data, i_check}) || $onehot0({data_match, check_match}))
  else $error("gdb_secded_decode: syndrome %0h matches two columns", syndrome);

  a_outputs_known :
  assert final ($isunknown(
      {i_data, i_check}
  ) || !$isunknown(
      {o_data, o_corrected, o_uncorrectable}
  ))
  else $error("gdb_secded_decode: output unknown");
`endif

endmodule
