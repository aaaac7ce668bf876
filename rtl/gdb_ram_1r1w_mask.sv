// =============================================================================
// gdb_ram_1r1w_mask.sv : one-read one-write RAM wrapper with write mask
// =============================================================================

module gdb_ram_1r1w_mask
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned DEPTH         = 256,
    parameter  int unsigned WIDTH         = 64,
    parameter  int unsigned FLOP_MAX_BITS = 4096,
    parameter  bit          SECDED        = 1'b0,
    parameter  int unsigned LANE_W        = 64,
    parameter  bit          DECODE_STAGE  = 1'b0,
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LANES         = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W        = code_width(SECDED, WIDTH, LANE_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_sleep,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [ WIDTH-1:0] o_read_data,
    output logic [ LANES-1:0] o_read_corrected,
    output logic [ LANES-1:0] o_read_uncorrectable,
    output logic [CODE_W-1:0] o_read_code,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [ WIDTH-1:0] i_write_data,
    // With the code every lane is written whole, so its mask bits are equal
    input  logic [ WIDTH-1:0] i_write_mask,
    // Lanes taken from i_write_code as they are, without encoding
    input  logic [ LANES-1:0] i_write_raw = '0,
    input  logic [CODE_W-1:0] i_write_code = '0,
    // Drops the staged write in the cycle in which it would reach the array
    input  logic              i_write_cancel = 1'b0
);

  // ===========================================================================
  // Macro catalogue
  // ===========================================================================

  // Footprints are the LEF sizes in units of 10 nm, grown by the 2 um halo.
  // Arrays of FLOP_MAX_BITS or fewer are flops.
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned HALO = 200;

  localparam int unsigned FAKEREGFILE_32X46 = 0;
  localparam int unsigned FAKEREGFILE_64X64 = 1;
  localparam int unsigned FAKEREGFILE_128X64 = 2;

  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      FAKEREGFILE_32X46: return 32;
      FAKEREGFILE_64X64: return 64;
      default:           return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      FAKEREGFILE_32X46: return 46;
      default:           return 64;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned macro);
    case (macro)
      FAKEREGFILE_32X46: return longint'(608 + 2 * HALO) * (1680 + 2 * HALO);
      FAKEREGFILE_64X64: return longint'(836 + 2 * HALO) * (2800 + 2 * HALO);
      default:           return longint'(836 + 2 * HALO) * (3360 + 2 * HALO);
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned macro);
    int unsigned rows;
    int unsigned columns;
    rows    = (DEPTH + macro_depth(macro) - 1) / macro_depth(macro);
    columns = (CODE_W + macro_width(macro) - 1) / macro_width(macro);
    return rows * columns;
  endfunction

  // Smallest total footprint, then fewest tiles, then catalogue order
  function automatic int unsigned best_macro();
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    bit fewer_tiles;
    best      = 0;
    best_cost = longint'(tile_count(0)) * macro_footprint(0);
    for (int unsigned macro = 1; macro < NUM_MACROS; macro++) begin
      cost        = longint'(tile_count(macro)) * macro_footprint(macro);
      fewer_tiles = tile_count(macro) < tile_count(best);
      if ((cost < best_cost) || ((cost == best_cost) && fewer_tiles)) begin
        best      = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Write path
  // ===========================================================================

  // The ASAP7 macros have no power-down pin, so sleep only holds their port
  // enables low.
  logic              read_access;
  logic              write_access;
  logic [CODE_W-1:0] write_word;
  logic [CODE_W-1:0] write_code_mask;

  assign read_access  = i_read && !i_sleep;
  assign write_access = i_write && !i_sleep;

  gdb_ram_code_merge #(
      .SECDED(SECDED),
      .WIDTH (WIDTH),
      .LANE_W(LANE_W)
  ) u_merge (
      .i_data(i_write_data),
      .i_raw (i_write_raw),
      .i_code(i_write_code),
      .o_word(write_word)
  );

  // Mask in codeword layout, one bit per data bit without the code and the
  // lowest mask bit of the lane over the whole lane with it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_mask
    localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
    localparam int unsigned CODE_OFFSET = lane_code_offset(SECDED, WIDTH, LANE_W, lane);
    localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
    localparam int unsigned CHECK_W = lane_check_width(SECDED, WIDTH, LANE_W, lane);

    if (CHECK_W > 0) begin : g_lane
      assign write_code_mask[CODE_OFFSET+:DATA_W+CHECK_W] = {
        (DATA_W + CHECK_W) {i_write_mask[DATA_OFFSET]}
      };
    end else begin : g_bits
      assign write_code_mask[CODE_OFFSET+:DATA_W] = i_write_mask[DATA_OFFSET+:DATA_W];
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // A write reaches the array one cycle after the port takes it, so each
  // copy of a table drives only the pins of its own tiles. The stage is kept
  // so that synthesis merges neither the stages of several copies nor the
  // equal bits of a mask. A write taken while awake completes whatever the
  // sleep input does in the next cycle. The encoder sits after the stage.
  // The raw lane selects are not kept, so that synthesis removes them from a
  // RAM that never writes raw. A cancel drops the staged write, so that a
  // scrub write yields to a read of its word in the cycle it would land.
  (* keep *)logic              write_r;
  (* keep *)logic [ADDR_W-1:0] write_addr_r;
  (* keep *)logic [CODE_W-1:0] write_word_r;
  (* keep *)logic [CODE_W-1:0] write_mask_r;
  logic [ LANES-1:0] write_raw_r;
  logic              array_write;

  assign array_write = write_r && !i_write_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= write_access;
    end
  end

  always_ff @(posedge i_clk) begin
    write_addr_r <= i_write_addr;
    write_word_r <= write_word;
    write_mask_r <= write_code_mask;
    write_raw_r  <= i_write_raw;
  end

  // ===========================================================================
  // Array
  // ===========================================================================

  logic [CODE_W-1:0] read_code;
  logic [ WIDTH-1:0] decoded_data;
  logic [ LANES-1:0] decoded_corrected;
  logic [ LANES-1:0] decoded_uncorrectable;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // Flops hold the data bits alone, so a raw lane keeps only its data bits
    // and every read is clean.
    logic [WIDTH-1:0] memory      [DEPTH];
    logic [WIDTH-1:0] write_data;
    logic [WIDTH-1:0] write_mask;
    logic [WIDTH-1:0] read_data_r;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
      localparam int unsigned CODE_OFFSET = lane_code_offset(SECDED, WIDTH, LANE_W, lane);
      localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
      localparam int unsigned CHECK_W = lane_check_width(SECDED, WIDTH, LANE_W, lane);

      assign write_data[DATA_OFFSET+:DATA_W] = write_word_r[CODE_OFFSET+:DATA_W];
      assign write_mask[DATA_OFFSET+:DATA_W] = write_mask_r[CODE_OFFSET+:DATA_W];
      assign read_code[CODE_OFFSET+:DATA_W]  = read_data_r[DATA_OFFSET+:DATA_W];

      if (CHECK_W > 0) begin : g_check
        assign read_code[CODE_OFFSET+DATA_W+:CHECK_W] = '0;
      end
    end

    // Write port
    always_ff @(posedge i_clk) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (array_write && write_mask[bit_index]) begin
          memory[write_addr_r][bit_index] <= write_data[bit_index];
        end
      end
    end

    // Read port
    always_ff @(posedge i_clk) begin
      if (read_access) begin
        read_data_r <= memory[i_read_addr];
      end
    end

    assign decoded_data          = read_data_r;
    assign decoded_corrected     = '0;
    assign decoded_uncorrectable = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    // Check bits and raw lanes have no use without stored check bits.
    logic unused_write;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_write = ^{write_word_r, write_mask_r, write_raw_r};

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (CODE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [       ROW_W-1:0] read_row;
    logic [        ROWS-1:0] read_rows_r;
    logic [       ROW_W-1:0] write_row;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [      CODE_W-1:0] write_code;
    logic [    PADDED_W-1:0] padded_write_data;
    logic [    PADDED_W-1:0] padded_write_mask;
    logic [    PADDED_W-1:0] row_read_data     [ROWS];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign read_row         = i_read_addr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row        = write_addr_r[ADDR_W-1:MACRO_ADDR_W];
      assign macro_read_addr  = i_read_addr[MACRO_ADDR_W-1:0];
      assign macro_write_addr = write_addr_r[MACRO_ADDR_W-1:0];
    end else begin : g_one
      assign read_row         = '0;
      assign write_row        = '0;
      assign macro_read_addr  = MACRO_ADDR_W'(i_read_addr);
      assign macro_write_addr = MACRO_ADDR_W'(write_addr_r);
    end

    // Encoder
    gdb_ram_code_encode #(
        .SECDED(SECDED),
        .WIDTH (WIDTH),
        .LANE_W(LANE_W)
    ) u_encode (
        .i_word(write_word_r),
        .i_raw (write_raw_r),
        .o_code(write_code)
    );

    assign padded_write_data = PADDED_W'(write_code);
    assign padded_write_mask = PADDED_W'(write_mask_r);

    // Read row select, one bit per row. The select is kept decoded so that
    // the read data path to the decoder starts at the flops, and a row past
    // the last tile selects nothing and reads as zero.
    always_ff @(posedge i_clk) begin
      if (read_access) begin
        read_rows_r <= ROWS'(1) << read_row;
      end
    end

    /* verilator lint_off UNUSED */
    // The pad bits above the codeword in the last column are never read.
    logic [PADDED_W-1:0] read_word;
    /* verilator lint_on UNUSED */

    always_comb begin
      read_word = '0;
      for (int row = 0; row < ROWS; row++) begin
        read_word = read_word | (row_read_data[row] & {PADDED_W{read_rows_r[row]}});
      end
    end

    assign read_code = read_word[CODE_W-1:0];

    // Decoder
    gdb_ram_code_decode #(
        .SECDED(SECDED),
        .WIDTH (WIDTH),
        .LANE_W(LANE_W)
    ) u_decode (
        .i_code         (read_code),
        .o_data         (decoded_data),
        .o_corrected    (decoded_corrected),
        .o_uncorrectable(decoded_uncorrectable)
    );

    // Tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = read_access && (read_row == ROW_W'(tile_row));
      assign write_enable = array_write && (write_row == ROW_W'(tile_row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] write_data;
        logic [MACRO_WIDTH-1:0] write_mask;
        logic [MACRO_WIDTH-1:0] read_data;

        assign write_data = padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign write_mask = padded_write_mask[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_read_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH] = read_data;

        case (MACRO)
          FAKEREGFILE_32X46: begin : g_macro
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (macro_read_addr),
                .rdata_out(read_data),
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (macro_write_addr),
                .wdata_in (write_data),
                .wmask_in (write_mask)
            );
          end
          FAKEREGFILE_64X64: begin : g_macro
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (macro_read_addr),
                .rdata_out(read_data),
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (macro_write_addr),
                .wdata_in (write_data),
                .wmask_in (write_mask)
            );
          end
          FAKEREGFILE_128X64: begin : g_macro
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (read_enable),
                .raddr_in (macro_read_addr),
                .rdata_out(read_data),
                .wclk     (i_clk),
                .wen_in   (write_enable),
                .waddr_in (macro_write_addr),
                .wdata_in (write_data),
                .wmask_in (write_mask)
            );
          end
        endcase
      end
    end

  end

  // ===========================================================================
  // Decode stage
  // ===========================================================================

  // The stage loads only in the cycle after a read, so the outputs hold until
  // the next read as the array's outputs do.
  if (DECODE_STAGE) begin : g_decode_stage
    logic read_taken_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_taken_r <= 1'b0;
      end else begin
        read_taken_r <= read_access;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_taken_r) begin
        o_read_data          <= decoded_data;
        o_read_corrected     <= decoded_corrected;
        o_read_uncorrectable <= decoded_uncorrectable;
        o_read_code          <= read_code;
      end
    end
  end else begin : g_decode_direct
    assign o_read_data          = decoded_data;
    assign o_read_corrected     = decoded_corrected;
    assign o_read_uncorrectable = decoded_uncorrectable;
    assign o_read_code          = read_code;
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (!lane_width_valid(LANE_W)) begin : g_lane_check
    $error("gdb_ram_1r1w_mask: LANE_W %0d is outside 1 to 64", LANE_W);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_read_asleep :
  assert property (@(posedge i_clk) i_sleep |-> !i_read)
  else $error("gdb_ram_1r1w_mask: read while asleep");

  a_no_write_asleep :
  assert property (@(posedge i_clk) i_sleep |-> !i_write)
  else $error("gdb_ram_1r1w_mask: write while asleep");

  a_read_in_range :
  assert property (@(posedge i_clk) i_read |-> (32'(i_read_addr) < DEPTH))
  else $error("gdb_ram_1r1w_mask: read address %0d past depth %0d", i_read_addr, DEPTH);

  a_write_in_range :
  assert property (@(posedge i_clk) i_write |-> (32'(i_write_addr) < DEPTH))
  else $error("gdb_ram_1r1w_mask: write address %0d past depth %0d", i_write_addr, DEPTH);

  a_read_known :
  assert property (@(posedge i_clk) i_read |-> !$isunknown(i_read_addr))
  else $error("gdb_ram_1r1w_mask: read address unknown");

  a_write_known :
  assert property (@(posedge i_clk) i_write |-> !$isunknown({i_write_addr, i_write_raw}))
  else $error("gdb_ram_1r1w_mask: write address or raw lanes unknown");

  // Unknown flags of a word never written are left to the reader. The
  // decode stage keeps its flags unreset until its first load, so they are
  // judged in the cycle after each load, and they hold until the next.
  if (DECODE_STAGE) begin : g_flags_staged
    a_flags_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_decode_stage.read_taken_r |=>
                     $countones(o_read_corrected & o_read_uncorrectable) == 0)
    else $error("gdb_ram_1r1w_mask: a lane reads corrected and uncorrectable");
  end else begin : g_flags_direct
    a_flags_exclusive :
    assert property (@(posedge i_clk) $countones(o_read_corrected & o_read_uncorrectable) == 0)
    else $error("gdb_ram_1r1w_mask: a lane reads corrected and uncorrectable");
  end

  if (DECODE_STAGE && (!SECDED || (DEPTH * WIDTH <= FLOP_MAX_BITS))) begin : g_clean_staged
    a_flags_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_decode_stage.read_taken_r |=>
                     $countones({o_read_corrected, o_read_uncorrectable}) == 0)
    else $error("gdb_ram_1r1w_mask: error flag without stored check bits");
  end else if (!SECDED || (DEPTH * WIDTH <= FLOP_MAX_BITS)) begin : g_clean_reads
    a_flags_zero :
    assert property (@(posedge i_clk) $countones({o_read_corrected, o_read_uncorrectable}) == 0)
    else $error("gdb_ram_1r1w_mask: error flag without stored check bits");
  end

  // A lane written in part would need the rest of its data to encode.
  if (SECDED) begin : g_whole_lanes
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
      localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);

      a_lane_written_whole :
      assert property (@(posedge i_clk) i_write |->
                       (i_write_mask[DATA_OFFSET+:DATA_W] inside {'0, '1}))
      else $error("gdb_ram_1r1w_mask: lane %0d written in part", lane);
    end
  end

  a_no_read_of_staged_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_access && array_write |-> (i_read_addr != write_addr_r))
  else $error("gdb_ram_1r1w_mask: read of word %0d in the cycle it is written", i_read_addr);

  a_cancel_of_staged_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write_cancel |-> write_r)
  else $error("gdb_ram_1r1w_mask: cancel without a staged write");
`endif

endmodule
