// =============================================================================
// gdb_ram_sp.sv : single-port RAM wrapper over ASAP7 macros or flops
// =============================================================================

module gdb_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_sleep,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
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
    columns = (WIDTH + macro_width(macro) - 1) / macro_width(macro);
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
  // Array
  // ===========================================================================

  // The ASAP7 macros have no power-down pin, so sleep only holds their chip
  // enables low.
  logic access;

  assign access = i_enable && !i_sleep;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge i_clk) begin
      if (access && i_write) begin
        memory[i_addr] <= i_wdata;
      end
      if (access && !i_write) begin
        o_rdata <= memory[i_addr];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row_r;
    logic [MACRO_ADDR_W-1:0] macro_addr;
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

    assign padded_wdata = PADDED_W'(i_wdata);

    // Read row select
    always_ff @(posedge i_clk) begin
      if (access && !i_write) begin
        read_row_r <= row;
      end
    end

    /* verilator lint_off UNUSED */
    // The pad bits above WIDTH in the last column are never read.
    logic [PADDED_W-1:0] read_word;
    /* verilator lint_on UNUSED */

    assign read_word = row_rdata[read_row_r];
    assign o_rdata   = read_word[WIDTH-1:0];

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
`endif

endmodule
