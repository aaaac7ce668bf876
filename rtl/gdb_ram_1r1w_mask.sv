// =============================================================================
// gdb_ram_1r1w_mask.sv : one-read one-write RAM wrapper with write mask
// =============================================================================

module gdb_ram_1r1w_mask #(
    parameter  int unsigned DEPTH         = 256,
    parameter  int unsigned WIDTH         = 64,
    parameter  int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W        = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_sleep,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_addr,
    output logic [ WIDTH-1:0] o_read_data,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_addr,
    input  logic [ WIDTH-1:0] i_write_data,
    input  logic [ WIDTH-1:0] i_write_mask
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

  // The ASAP7 macros have no power-down pin, so sleep only holds their port
  // enables low.
  logic read_access;
  logic write_access;

  assign read_access  = i_read && !i_sleep;
  assign write_access = i_write && !i_sleep;

  // ===========================================================================
  // Write stage
  // ===========================================================================

  // A write reaches the array one cycle after the port takes it, so each
  // copy of a table drives only the pins of its own tiles. The stage is kept
  // so that synthesis merges neither the stages of several copies nor the
  // equal bits of a mask. A write taken while awake completes whatever the
  // sleep input does in the next cycle.
  (* keep *)logic              write_r;
  (* keep *)logic [ADDR_W-1:0] write_addr_r;
  (* keep *)logic [ WIDTH-1:0] write_data_r;
  (* keep *)logic [ WIDTH-1:0] write_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= write_access;
    end
  end

  always_ff @(posedge i_clk) begin
    write_addr_r <= i_write_addr;
    write_data_r <= i_write_data;
    write_mask_r <= i_write_mask;
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    // Write port
    always_ff @(posedge i_clk) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (write_r && write_mask_r[bit_index]) begin
          memory[write_addr_r][bit_index] <= write_data_r[bit_index];
        end
      end
    end

    // Read port
    always_ff @(posedge i_clk) begin
      if (read_access) begin
        o_read_data <= memory[i_read_addr];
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

    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] read_row_r;
    logic [       ROW_W-1:0] write_row;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [    PADDED_W-1:0] padded_write_data;
    logic [    PADDED_W-1:0] padded_write_mask;
    logic [    PADDED_W-1:0] row_read_data     [2**ROW_W];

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

    assign padded_write_data = PADDED_W'(write_data_r);
    assign padded_write_mask = PADDED_W'(write_mask_r);

    // Read row select
    always_ff @(posedge i_clk) begin
      if (read_access) begin
        read_row_r <= read_row;
      end
    end

    /* verilator lint_off UNUSED */
    // The pad bits above WIDTH in the last column are never read.
    logic [PADDED_W-1:0] read_word;
    /* verilator lint_on UNUSED */

    assign read_word   = row_read_data[read_row_r];
    assign o_read_data = read_word[WIDTH-1:0];

    // Rows past the last tile read as zero, so the read mux has no index
    // past the end of the array.
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare
      assign row_read_data[spare] = '0;
    end

    // Tiles
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = read_access && (read_row == ROW_W'(tile_row));
      assign write_enable = write_r && (write_row == ROW_W'(tile_row));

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
  assert property (@(posedge i_clk) i_write |-> !$isunknown(i_write_addr))
  else $error("gdb_ram_1r1w_mask: write address unknown");

  a_no_read_of_staged_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_access && write_r |-> (i_read_addr != write_addr_r))
  else $error("gdb_ram_1r1w_mask: read of word %0d in the cycle it is written", i_read_addr);
`endif

endmodule
