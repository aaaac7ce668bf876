// =============================================================================
// gdb_ram_sp.sv : single-port RAM wrapper over ASAP7 macros or flops
// =============================================================================

module gdb_ram_sp
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 32,
    parameter  bit          SECDED       = 1'b0,
    parameter  int unsigned LANE_W       = 64,
    parameter  bit          DECODE_STAGE = 1'b0,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LANES        = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W       = code_width(SECDED, WIDTH, LANE_W)
) (
    input  logic              i_clk,
    // Resets the decode stage, and is needed only with it
    input  logic              i_rst_n = 1'b1,
    input  logic              i_sleep,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    // Lanes taken from i_write_code as they are, without encoding
    input  logic [ LANES-1:0] i_write_raw = '0,
    input  logic [CODE_W-1:0] i_write_code = '0,
    output logic [ WIDTH-1:0] o_rdata,
    output logic [ LANES-1:0] o_read_corrected,
    output logic [ LANES-1:0] o_read_uncorrectable,
    output logic [CODE_W-1:0] o_read_code
);

  // ===========================================================================
  // Macro catalogue
  // ===========================================================================

  // Footprints are the LEF sizes in units of 10 nm, each grown by the 2 um
  // placement halo on every side, so that a wrapper prefers fewer and larger
  // macros where the bits come out alike.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned NUM_MACROS = 15;
  localparam int unsigned HALO = 200;

  localparam int unsigned FAKERAM7_64X21 = 0;
  localparam int unsigned FAKERAM7_64X25 = 1;
  localparam int unsigned FAKERAM7_64X28 = 2;
  localparam int unsigned FAKERAM7_64X256 = 3;
  localparam int unsigned FAKERAM7_128X64 = 4;
  localparam int unsigned FAKERAM7_256X32 = 5;
  localparam int unsigned FAKERAM7_256X34 = 6;
  localparam int unsigned FAKERAM7_256X256 = 7;
  localparam int unsigned FAKERAM7_2048X39 = 8;
  localparam int unsigned FAKERAM_32X46 = 9;
  localparam int unsigned FAKERAM_64X20 = 10;
  localparam int unsigned FAKERAM_64X22 = 11;
  localparam int unsigned FAKERAM_256X64 = 12;
  localparam int unsigned FAKERAM_256X128 = 13;
  localparam int unsigned FAKERAM_512X8 = 14;

  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      FAKERAM7_64X21:   return 64;
      FAKERAM7_64X25:   return 64;
      FAKERAM7_64X28:   return 64;
      FAKERAM7_64X256:  return 64;
      FAKERAM7_128X64:  return 128;
      FAKERAM7_256X32:  return 256;
      FAKERAM7_256X34:  return 256;
      FAKERAM7_256X256: return 256;
      FAKERAM7_2048X39: return 2048;
      FAKERAM_32X46:    return 32;
      FAKERAM_64X20:    return 64;
      FAKERAM_64X22:    return 64;
      FAKERAM_256X64:   return 256;
      FAKERAM_256X128:  return 256;
      default:          return 512;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      FAKERAM7_64X21:   return 21;
      FAKERAM7_64X25:   return 25;
      FAKERAM7_64X28:   return 28;
      FAKERAM7_64X256:  return 256;
      FAKERAM7_128X64:  return 64;
      FAKERAM7_256X32:  return 32;
      FAKERAM7_256X34:  return 34;
      FAKERAM7_256X256: return 256;
      FAKERAM7_2048X39: return 39;
      FAKERAM_32X46:    return 46;
      FAKERAM_64X20:    return 20;
      FAKERAM_64X22:    return 22;
      FAKERAM_256X64:   return 64;
      FAKERAM_256X128:  return 128;
      default:          return 8;
    endcase
  endfunction

  function automatic longint unsigned macro_footprint(int unsigned macro);
    case (macro)
      FAKERAM7_64X21:   return longint'(551 + 2 * HALO) * (1120 + 2 * HALO);
      FAKERAM7_64X25:   return longint'(1311 + 2 * HALO) * (600 + 2 * HALO);
      FAKERAM7_64X28:   return longint'(1463 + 2 * HALO) * (600 + 2 * HALO);
      FAKERAM7_64X256:  return longint'(3325 + 2 * HALO) * (4680 + 2 * HALO);
      FAKERAM7_128X64:  return longint'(1672 + 2 * HALO) * (2160 + 2 * HALO);
      FAKERAM7_256X32:  return longint'(836 + 2 * HALO) * (4200 + 2 * HALO);
      FAKERAM7_256X34:  return longint'(893 + 2 * HALO) * (4200 + 2 * HALO);
      FAKERAM7_256X256: return longint'(3325 + 2 * HALO) * (8400 + 2 * HALO);
      FAKERAM7_2048X39: return longint'(2033 + 2 * HALO) * (16660 + 2 * HALO);
      FAKERAM_32X46:    return longint'(608 + 2 * HALO) * (1120 + 2 * HALO);
      FAKERAM_64X20:    return longint'(532 + 2 * HALO) * (1120 + 2 * HALO);
      FAKERAM_64X22:    return longint'(589 + 2 * HALO) * (1120 + 2 * HALO);
      FAKERAM_256X64:   return longint'(1672 + 2 * HALO) * (4200 + 2 * HALO);
      FAKERAM_256X128:  return longint'(1672 + 2 * HALO) * (8400 + 2 * HALO);
      default:          return longint'(418 + 2 * HALO) * (4200 + 2 * HALO);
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

  // The ASAP7 macros have no power-down pin, so sleep only holds their chip
  // enables low.
  logic              access;
  logic              read_access;
  logic [CODE_W-1:0] write_word;

  assign access      = i_enable && !i_sleep;
  assign read_access = access && !i_write;

  gdb_ram_code_merge #(
      .SECDED(SECDED),
      .WIDTH (WIDTH),
      .LANE_W(LANE_W)
  ) u_merge (
      .i_data(i_wdata),
      .i_raw (i_write_raw),
      .i_code(i_write_code),
      .o_word(write_word)
  );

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
    logic [WIDTH-1:0] read_data_r;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
      localparam int unsigned CODE_OFFSET = lane_code_offset(SECDED, WIDTH, LANE_W, lane);
      localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
      localparam int unsigned CHECK_W = lane_check_width(SECDED, WIDTH, LANE_W, lane);

      assign write_data[DATA_OFFSET+:DATA_W] = write_word[CODE_OFFSET+:DATA_W];
      assign read_code[CODE_OFFSET+:DATA_W]  = read_data_r[DATA_OFFSET+:DATA_W];

      if (CHECK_W > 0) begin : g_check
        assign read_code[CODE_OFFSET+DATA_W+:CHECK_W] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (access && i_write) begin
        memory[i_addr] <= write_data;
      end
      if (read_access) begin
        read_data_r <= memory[i_addr];
      end
    end

    assign decoded_data          = read_data_r;
    assign decoded_corrected     = '0;
    assign decoded_uncorrectable = '0;

    /* verilator lint_off UNUSEDSIGNAL */
    // Check bits have no use without stored check bits.
    logic unused_write;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_write = ^write_word;

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (CODE_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_r;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [      CODE_W-1:0] write_code;
    logic [    PADDED_W-1:0] padded_wdata;
    logic [    PADDED_W-1:0] row_rdata    [2**ROW_W];

    // Address split
    if (ROWS > 1) begin : g_rows
      assign row        = i_addr[ADDR_W-1:MACRO_ADDR_W];
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
    end else begin : g_one
      assign row        = '0;
      assign macro_addr = MACRO_ADDR_W'(i_addr);
    end

    // Encoder
    gdb_ram_code_encode #(
        .SECDED(SECDED),
        .WIDTH (WIDTH),
        .LANE_W(LANE_W)
    ) u_encode (
        .i_word(write_word),
        .i_raw (i_write_raw),
        .o_code(write_code)
    );

    assign padded_wdata = PADDED_W'(write_code);

    // Read row select
    always_ff @(posedge i_clk) begin
      if (read_access) begin
        read_row_r <= row;
      end
    end

    /* verilator lint_off UNUSED */
    // The pad bits above the codeword in the last column are never read.
    logic [PADDED_W-1:0] read_word;
    /* verilator lint_on UNUSED */

    assign read_word = row_rdata[read_row_r];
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

    // Rows past the last tile read as zero, so the read mux has no index
    // past the end of the array.
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare
      assign row_rdata[spare] = '0;
    end

    // Tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic chip_enable;

      assign chip_enable = access && (row == ROW_W'(tile_row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [MACRO_WIDTH-1:0] wdata;
        logic [MACRO_WIDTH-1:0] rdata;

        assign wdata = padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        case (MACRO)
          FAKERAM7_64X21: begin : g_macro
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_64X25: begin : g_macro
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_64X28: begin : g_macro
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_64X256: begin : g_macro
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_128X64: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_256X32: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_256X34: begin : g_macro
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_256X256: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM7_2048X39: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM_32X46: begin : g_macro
            fakeram_32x46 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM_64X20: begin : g_macro
            fakeram_64x20 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM_64X22: begin : g_macro
            fakeram_64x22 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM_256X64: begin : g_macro
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM_256X128: begin : g_macro
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          FAKERAM_512X8: begin : g_macro
            fakeram_512x8 u_macro (
                .clk    (i_clk),
                .ce_in  (chip_enable),
                .we_in  (i_write),
                .addr_in(macro_addr),
                .wd_in  (wdata),
                .rd_out (rdata)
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
        o_rdata              <= decoded_data;
        o_read_corrected     <= decoded_corrected;
        o_read_uncorrectable <= decoded_uncorrectable;
        o_read_code          <= read_code;
      end
    end
  end else begin : g_decode_direct
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_reset;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_reset         = i_rst_n;
    assign o_rdata              = decoded_data;
    assign o_read_corrected     = decoded_corrected;
    assign o_read_uncorrectable = decoded_uncorrectable;
    assign o_read_code          = read_code;
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (!lane_width_valid(LANE_W)) begin : g_lane_check
    $error("gdb_ram_sp: LANE_W %0d is outside 1 to 64", LANE_W);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_access_asleep :
  assert property (@(posedge i_clk) i_sleep |-> !i_enable)
  else $error("gdb_ram_sp: access while asleep");

  a_address_in_range :
  assert property (@(posedge i_clk) i_enable |-> (32'(i_addr) < DEPTH))
  else $error("gdb_ram_sp: address %0d past depth %0d", i_addr, DEPTH);

  a_access_known :
  assert property (@(posedge i_clk) i_enable |-> !$isunknown({i_write, i_addr}))
  else $error("gdb_ram_sp: write or address unknown");

  a_raw_known :
  assert property (@(posedge i_clk) i_enable && i_write |-> !$isunknown(i_write_raw))
  else $error("gdb_ram_sp: raw lanes unknown");

  // Unknown flags of a word never written are left to the reader. The
  // decode stage keeps its flags unreset until its first load, so they are
  // judged in the cycle after each load, and they hold until the next.
  if (DECODE_STAGE) begin : g_flags_staged
    a_flags_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_decode_stage.read_taken_r |=>
                     $countones(o_read_corrected & o_read_uncorrectable) == 0)
    else $error("gdb_ram_sp: a lane reads corrected and uncorrectable");
  end else begin : g_flags_direct
    a_flags_exclusive :
    assert property (@(posedge i_clk) $countones(o_read_corrected & o_read_uncorrectable) == 0)
    else $error("gdb_ram_sp: a lane reads corrected and uncorrectable");
  end

  if (DECODE_STAGE && (!SECDED || (DEPTH * WIDTH <= FLOP_MAX_BITS))) begin : g_clean_staged
    a_flags_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     g_decode_stage.read_taken_r |=>
                     $countones({o_read_corrected, o_read_uncorrectable}) == 0)
    else $error("gdb_ram_sp: error flag without stored check bits");
  end else if (!SECDED || (DEPTH * WIDTH <= FLOP_MAX_BITS)) begin : g_clean_reads
    a_flags_zero :
    assert property (@(posedge i_clk) $countones({o_read_corrected, o_read_uncorrectable}) == 0)
    else $error("gdb_ram_sp: error flag without stored check bits");
  end
`endif

endmodule
