// =============================================================================
// gdb_ram_scrub.sv : scrub and injection agent of one coded RAM
// =============================================================================

module gdb_ram_scrub
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned DEPTH       = 512,
    parameter  int unsigned WIDTH       = 64,
    parameter  int unsigned LANE_W      = 64,
    parameter  int unsigned LATENCY     = 1,
    parameter  int unsigned INSTANCE    = 0,
    parameter  bit          SINGLE_PORT = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LANES       = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W      = code_width(1'b1, WIDTH, LANE_W),
    localparam int unsigned INSTANCE_W  = 7,
    localparam int unsigned WORD_ADDR_W = 12,
    localparam int unsigned LANE_SEL_W  = 2,
    localparam int unsigned BIT_W       = 7
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // First cycle of a scrub slot
    input  logic                   i_slot_start,
    input  logic                   i_sleep,
    // Injection command
    input  logic                   i_inject_valid,
    input  logic [ INSTANCE_W-1:0] i_inject_instance,
    input  logic [WORD_ADDR_W-1:0] i_inject_word,
    input  logic [ LANE_SEL_W-1:0] i_inject_lane,
    input  logic [      BIT_W-1:0] i_inject_first,
    input  logic [      BIT_W-1:0] i_inject_second,
    input  logic                   i_inject_two,
    // Other accesses of the RAM in this cycle
    input  logic                   i_read,
    input  logic [     ADDR_W-1:0] i_read_addr,
    input  logic                   i_write,
    input  logic [     ADDR_W-1:0] i_write_addr,
    // Read result, LATENCY cycles after the read
    input  logic [      WIDTH-1:0] i_read_data,
    input  logic [      LANES-1:0] i_read_corrected,
    input  logic [      LANES-1:0] i_read_uncorrectable,
    input  logic [     CODE_W-1:0] i_read_code,
    // Own accesses
    output logic                   o_read,
    output logic [     ADDR_W-1:0] o_read_addr,
    output logic                   o_write,
    output logic [     ADDR_W-1:0] o_write_addr,
    output logic [      WIDTH-1:0] o_write_data,
    output logic [      LANES-1:0] o_write_raw,
    output logic [     CODE_W-1:0] o_write_code,
    // Outcomes
    output logic                   o_counted,
    output logic [     ADDR_W-1:0] o_counted_addr,
    output logic                   o_scrub_write,
    output logic                   o_inject_done
);

  localparam int unsigned AGE_W = 2;
  localparam logic [AGE_W-1:0] DATA_AGE = AGE_W'(LATENCY);
  localparam logic [AGE_W-1:0] WRITE_AGE = AGE_W'(LATENCY + 1);

  // ===========================================================================
  // Read in the slot's first cycle
  // ===========================================================================

  logic [ADDR_W-1:0] scrub_addr_r;
  logic              inject_here;
  logic [ADDR_W-1:0] target_addr;
  logic              other_access;
  logic              take;

  assign inject_here = i_inject_valid && (i_inject_instance == INSTANCE_W'(INSTANCE));
  assign target_addr = inject_here ? ADDR_W'(i_inject_word) : scrub_addr_r;
  assign other_access = SINGLE_PORT ? (i_read || i_write) : i_read;

  // Every other access comes first, and a word is never read in the cycle in
  // which it is written.
  assign take = i_slot_start && !i_sleep && !other_access
                && !(i_write && (i_write_addr == target_addr));

  assign o_read = take;
  assign o_read_addr = target_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_addr_r <= '0;
    end else if (take && !inject_here) begin
      scrub_addr_r <= (32'(scrub_addr_r) == DEPTH - 1) ? '0 : scrub_addr_r + 1'b1;
    end
  end

  // ===========================================================================
  // Operation in flight
  // ===========================================================================

  logic              busy_r;
  logic [ AGE_W-1:0] age_r;
  logic              inject_r;
  logic [ADDR_W-1:0] addr_r;
  logic              dropped_r;
  logic              same_word_write;
  logic              capture;
  logic              write_cycle;

  assign same_word_write = i_write && (i_write_addr == addr_r);
  assign capture = busy_r && (age_r == DATA_AGE);
  assign write_cycle = busy_r && (age_r == WRITE_AGE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      age_r  <= '0;
    end else if (take) begin
      busy_r <= 1'b1;
      age_r  <= AGE_W'(1);
    end else if (write_cycle) begin
      busy_r <= 1'b0;
      age_r  <= '0;
    end else if (busy_r) begin
      age_r <= age_r + 1'b1;
    end
  end

  // A newer write of the word before the write-back wins over it
  always_ff @(posedge i_clk) begin
    if (take) begin
      inject_r  <= inject_here;
      addr_r    <= target_addr;
      dropped_r <= 1'b0;
    end else if (busy_r && same_word_write) begin
      dropped_r <= 1'b1;
    end
  end

  // Scrub reads count their lanes, injection reads do not
  assign o_counted = capture && !inject_r;
  assign o_counted_addr = addr_r;

  // ===========================================================================
  // Write-back word
  // ===========================================================================

  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] lane_base;
  logic [CODE_W-1:0] lane_bits;
  logic [ LANES-1:0] raw;
  logic [CODE_W-1:0] word;
  logic              needed_r;
  logic [ LANES-1:0] raw_r;
  logic [CODE_W-1:0] word_r;

  always_comb begin
    lane_base = '0;
    lane_bits = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (i_inject_lane == LANE_SEL_W'(lane)) begin
        lane_base = CODE_W'(lane_code_offset(1'b1, WIDTH, LANE_W, lane));
        lane_bits = CODE_W
            '(lane_data_width(WIDTH, LANE_W, lane) + lane_check_width(1'b1, WIDTH, LANE_W, lane));
      end
    end
    flip = (CODE_W'(1) << (lane_base + CODE_W'(i_inject_first)));
    if (i_inject_two) begin
      flip = flip | (CODE_W'(1) << (lane_base + CODE_W'(i_inject_second)));
    end
  end

  // A scrub rewrites correctable lanes and keeps the stored bits of the
  // others. An injection keeps every stored bit but the flipped ones. One
  // register holds both: a raw lane keeps its codeword, and any other lane
  // its corrected data bits, which the encoder takes.
  assign raw = inject_r ? '1 : i_read_uncorrectable;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned DATA_OFFSET = lane_data_offset(LANE_W, lane);
    localparam int unsigned CODE_OFFSET = lane_code_offset(1'b1, WIDTH, LANE_W, lane);
    localparam int unsigned DATA_W = lane_data_width(WIDTH, LANE_W, lane);
    localparam int unsigned CHECK_W = lane_check_width(1'b1, WIDTH, LANE_W, lane);

    assign word[CODE_OFFSET+:DATA_W] = raw[lane] ? i_read_code[CODE_OFFSET+:DATA_W]
                                                 : i_read_data[DATA_OFFSET+:DATA_W];
    assign word[CODE_OFFSET+DATA_W+:CHECK_W] = i_read_code[CODE_OFFSET+DATA_W+:CHECK_W];
    assign o_write_data[DATA_OFFSET+:DATA_W] = word_r[CODE_OFFSET+:DATA_W];
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      needed_r <= inject_r || (|i_read_corrected);
      raw_r    <= raw;
      word_r   <= inject_r ? (i_read_code ^ flip) : word;
    end
  end

  // The write-back gives way to any other write, to a read of its word, to
  // any access of a single-port RAM and to sleep, and a cancelled injection
  // writes nothing.
  logic write_blocked;

  assign write_blocked = i_sleep || i_write || (i_read && (SINGLE_PORT || (i_read_addr == addr_r)));

  assign o_write = write_cycle && needed_r && !dropped_r && !write_blocked
                   && (!inject_r || i_inject_valid);
  assign o_write_addr = addr_r;
  assign o_write_raw = raw_r;
  assign o_write_code = word_r;
  assign o_scrub_write = o_write && !inject_r;
  assign o_inject_done = o_write && inject_r;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if ((LATENCY < 1) || (LATENCY > 2)) begin : g_latency_check
    $error("gdb_ram_scrub: read latency %0d is not 1 or 2", LATENCY);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> $past(
      i_slot_start, LATENCY + 1
  ))
  else $error("gdb_ram_scrub: write-back not in the slot of its read");

  a_one_operation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_start |-> !busy_r)
  else $error("gdb_ram_scrub: slot starts while a write-back is pending");

  // The register unit refuses a command that names a lane or bit the RAM
  // does not have
  a_inject_bits_in_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && inject_here |-> (32'(i_inject_lane) < LANES)
                   && (CODE_W'(i_inject_first) < lane_bits)
                   && (!i_inject_two || (CODE_W'(i_inject_second) < lane_bits)))
  else $error("gdb_ram_scrub: injection names a lane or bit past the codeword");

  a_inject_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take && inject_here |-> (32'(i_inject_word) < DEPTH))
  else $error("gdb_ram_scrub: injection word %0d past depth %0d", i_inject_word, DEPTH);
`endif

endmodule
