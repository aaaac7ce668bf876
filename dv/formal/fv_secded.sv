// =============================================================================
// fv_secded.sv : SECDED correction and detection over a width range
// =============================================================================

module fv_secded
  import gdb_secded_pkg::*;
#(
    parameter  int unsigned LOW_W        = 1,
    parameter  int unsigned HIGH_W       = 8,
    parameter  bit          CHECK_FLIP   = 1'b1,
    parameter  bit          CHECK_DECODE = 1'b1,
    localparam int unsigned LANES        = HIGH_W - LOW_W + 1,
    localparam int unsigned POSITION_W   = $clog2(MAX_DATA_W + MAX_CHECK_W),
    localparam int unsigned COUNT_W      = 2
) (
    input logic [LANES-1:0][MAX_DATA_W+MAX_CHECK_W-1:0] i_word,
    input logic [LANES-1:0][               COUNT_W-1:0] i_flips,
    input logic [LANES-1:0][            POSITION_W-1:0] i_first,
    input logic [LANES-1:0][            POSITION_W-1:0] i_second
);

  // One lane for every data width of the range, each with inputs of its own
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DATA_W = LOW_W + lane;
    localparam int unsigned CHECK_W = check_width(DATA_W);
    localparam int unsigned CODE_W = DATA_W + CHECK_W;
    localparam columns_t COLUMNS = data_columns(DATA_W);

    logic [CODE_W-1:0][CHECK_W-1:0] code_columns;

    // Syndrome of a flip at each codeword position, data bits first
    for (genvar position = 0; position < CODE_W; position++) begin : g_column
      if (position < DATA_W) begin : g_data
        assign code_columns[position] = COLUMNS[position][CHECK_W-1:0];
      end else begin : g_check
        assign code_columns[position] = CHECK_W'(1) << (position - DATA_W);
      end
    end

    always_comb begin
      assume (32'(i_first[lane]) < CODE_W);
      assume (32'(i_second[lane]) < CODE_W);
    end

    // =========================================================================
    // Flip lemma
    // =========================================================================

    // Flipping one bit of any word, codeword or not, changes the syndrome by
    // the column of that bit and by nothing else.
    if (CHECK_FLIP) begin : g_flip
      logic [ CODE_W-1:0] word;
      logic [ CODE_W-1:0] flipped;
      logic [CHECK_W-1:0] syndrome;
      logic [CHECK_W-1:0] flipped_syndrome;

      assign word    = i_word[lane][CODE_W-1:0];
      assign flipped = word ^ (CODE_W'(1) << i_first[lane]);

      gdb_secded_decode #(
          .DATA_W(DATA_W)
      ) u_word (
          .i_data         (word[DATA_W-1:0]),
          .i_check        (word[CODE_W-1:DATA_W]),
          .o_data         (),
          .o_corrected    (),
          .o_uncorrectable(),
          .o_syndrome     (syndrome)
      );

      gdb_secded_decode #(
          .DATA_W(DATA_W)
      ) u_flipped (
          .i_data         (flipped[DATA_W-1:0]),
          .i_check        (flipped[CODE_W-1:DATA_W]),
          .o_data         (),
          .o_corrected    (),
          .o_uncorrectable(),
          .o_syndrome     (flipped_syndrome)
      );

      always_comb begin
        assert (flipped_syndrome == (syndrome ^ code_columns[i_first[lane]]));
      end
    end

    // =========================================================================
    // Decoding
    // =========================================================================

    // The codeword of free data takes zero, one or two flips. The syndrome
    // after each flip is taken from the flip lemma, which the flip task
    // proves for every word, so the solver is left with the decode of a known
    // syndrome. The lemma names the package's columns, so a fault in them
    // fails these tasks.
    if (CHECK_DECODE) begin : g_decode
      logic [ DATA_W-1:0] data;
      logic [CHECK_W-1:0] check;
      logic [ CODE_W-1:0] codeword;
      logic               first_flip;
      logic               second_flip;
      logic [ CODE_W-1:0] once;
      logic [ CODE_W-1:0] twice;
      logic [CHECK_W-1:0] codeword_syndrome;
      logic [CHECK_W-1:0] once_syndrome;
      logic [CHECK_W-1:0] twice_syndrome;
      logic [ DATA_W-1:0] decoded;
      logic               corrected;
      logic               uncorrectable;

      assign data = i_word[lane][DATA_W-1:0];

      gdb_secded_encode #(
          .DATA_W(DATA_W)
      ) u_encode (
          .i_data (data),
          .o_check(check)
      );

      // Channel
      assign codeword    = {check, data};
      assign first_flip  = (i_flips[lane] != 2'd0);
      assign second_flip = (i_flips[lane] == 2'd2);
      assign once        = codeword ^ (first_flip ? (CODE_W'(1) << i_first[lane]) : '0);
      assign twice       = once ^ (second_flip ? (CODE_W'(1) << i_second[lane]) : '0);

      always_comb begin
        assume (i_flips[lane] <= 2'd2);
        assume (!second_flip || (i_first[lane] != i_second[lane]));
      end

      gdb_secded_decode #(
          .DATA_W(DATA_W)
      ) u_codeword (
          .i_data         (codeword[DATA_W-1:0]),
          .i_check        (codeword[CODE_W-1:DATA_W]),
          .o_data         (),
          .o_corrected    (),
          .o_uncorrectable(),
          .o_syndrome     (codeword_syndrome)
      );

      gdb_secded_decode #(
          .DATA_W(DATA_W)
      ) u_once (
          .i_data         (once[DATA_W-1:0]),
          .i_check        (once[CODE_W-1:DATA_W]),
          .o_data         (),
          .o_corrected    (),
          .o_uncorrectable(),
          .o_syndrome     (once_syndrome)
      );

      gdb_secded_decode #(
          .DATA_W(DATA_W)
      ) u_twice (
          .i_data         (twice[DATA_W-1:0]),
          .i_check        (twice[CODE_W-1:DATA_W]),
          .o_data         (decoded),
          .o_corrected    (corrected),
          .o_uncorrectable(uncorrectable),
          .o_syndrome     (twice_syndrome)
      );

      // Flip lemma, once for each flip
      always_comb begin
        assume (once_syndrome ==
                (codeword_syndrome ^ (first_flip ? code_columns[i_first[lane]] : '0)));
        assume (twice_syndrome ==
                (once_syndrome ^ (second_flip ? code_columns[i_second[lane]] : '0)));
      end

      always_comb begin
        assert (codeword_syndrome == '0);
        if (i_flips[lane] == 2'd0) begin
          assert (decoded == data);
          assert (!corrected && !uncorrectable);
        end
        if (i_flips[lane] == 2'd1) begin
          assert (decoded == data);
          assert (corrected && !uncorrectable);
        end
        if (i_flips[lane] == 2'd2) begin
          assert (uncorrectable && !corrected);
        end
      end
    end
  end

endmodule
