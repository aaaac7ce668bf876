// =============================================================================
// gdb_regs_table_scrub.sv : scrub, repair and injection slot of one table
// =============================================================================

module gdb_regs_table_scrub
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned COPIES      = 2,
    parameter  int unsigned LANES       = 2,
    parameter  int unsigned LANE_W      = 32,
    parameter  int unsigned WORDS       = 512,
    localparam int unsigned ADDR_W      = $clog2(WORDS),
    localparam int unsigned WORD_W      = LANES * LANE_W,
    localparam int unsigned CODE_LANE_W = LANE_W + gdb_secded_pkg::check_width(LANE_W),
    localparam int unsigned CODE_W      = LANES * CODE_LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep,
    input logic i_sleep,
    input logic i_scrub_first,

    // Injection into one copy, its bits already placed in the codeword
    input logic                  i_inject_valid,
    input logic [    COPIES-1:0] i_inject_copies,
    input logic [    ADDR_W-1:0] i_inject_word,
    input logic [ECC_LANE_W-1:0] i_inject_lane,
    input logic [    CODE_W-1:0] i_inject_flip,

    // Readers of each copy and the table's write port in this cycle
    input logic [COPIES-1:0] i_copy_busy,
    input logic              i_write,
    input logic [ADDR_W-1:0] i_write_address,
    input logic              i_landing,
    input logic [ADDR_W-1:0] i_landing_address,

    // Repair request of a reader that found a lane uncorrectable
    input  logic              i_repair_request,
    input  logic [ADDR_W-1:0] i_repair_word,

    // Read data of every copy, one cycle after the read
    input logic [COPIES-1:0][WORD_W-1:0] i_read_data,
    input logic [COPIES-1:0][ LANES-1:0] i_read_corrected,
    input logic [COPIES-1:0][ LANES-1:0] i_read_uncorrectable,
    input logic [COPIES-1:0][CODE_W-1:0] i_read_code,

    // Slot read in s
    output logic              o_read,
    output logic [ADDR_W-1:0] o_read_word,
    output logic [COPIES-1:0] o_read_copies,

    // Write of s + 2, to the word of the slot
    output logic [ADDR_W-1:0]             o_word,
    output logic [COPIES-1:0]             o_write,
    output logic [COPIES-1:0][ LANES-1:0] o_write_lanes,
    output logic [WORD_W-1:0]             o_write_data,
    output logic [CODE_W-1:0]             o_write_code,
    output logic                          o_write_raw,

    // The write of the cycle before, as it reaches the arrays
    output logic [COPIES-1:0] o_landing,
    output logic              o_landing_inject
);

  logic [ADDR_W-1:0]             scrub_address_r;
  logic                          repair_pending_r;
  logic [ADDR_W-1:0]             repair_address_r;
  logic                          inject;
  logic                          data_r;
  logic                          stage_r;
  logic                          inject_r;
  logic                          dropped_r;
  logic [ADDR_W-1:0]             word_r;
  logic [COPIES-1:0]             copies_r;
  logic [COPIES-1:0][ LANES-1:0] lanes_r;
  logic [WORD_W-1:0]             data_word_r;
  logic [CODE_W-1:0]             code_r;
  logic [COPIES-1:0]             landing_r;
  logic                          landing_inject_r;

  // ===========================================================================
  // Read in s
  // ===========================================================================

  // An injection takes the slot of its copy, then a pending repair, then the
  // scrub word. Every copy read must be free, and no write of the word may
  // land in s.
  assign inject        = |i_inject_copies;
  assign o_read_word   = inject ? i_inject_word : repair_pending_r ? repair_address_r :
                                                                     scrub_address_r;
  assign o_read_copies = inject ? i_inject_copies : '1;
  assign o_read        = i_scrub_first && !i_sleep && !i_sweep &&
                         ((i_copy_busy & o_read_copies) == '0) &&
                         !(i_landing && (i_landing_address == o_read_word));

  // ===========================================================================
  // Lane decision in s + 1
  // ===========================================================================

  // A correctable lane is written with its own corrected data, and one that
  // is uncorrectable in this copy with the data of a copy that reads it.
  logic [ LANES-1:0]             readable;
  logic [WORD_W-1:0]             good;
  logic [COPIES-1:0][ LANES-1:0] lanes;
  logic [CODE_W-1:0]             inject_code;

  always_comb begin
    readable = '0;
    good     = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int copy = COPIES - 1; copy >= 0; copy--) begin
        if (copies_r[copy] && !i_read_uncorrectable[copy][lane]) begin
          readable[lane]               = 1'b1;
          good[lane*LANE_W+:LANE_W] = i_read_data[copy][lane*LANE_W+:LANE_W];
        end
      end
    end

    inject_code = '0;
    for (int copy = 0; copy < COPIES; copy++) begin
      lanes[copy] = '0;
      if (copies_r[copy]) begin
        if (inject_r) begin
          lanes[copy] = LANES'(1) << i_inject_lane;
          inject_code = i_read_code[copy] ^ i_inject_flip;
        end else begin
          lanes[copy] = i_read_corrected[copy] | (i_read_uncorrectable[copy] & readable);
        end
      end
    end
  end

  // ===========================================================================
  // Write in s + 2
  // ===========================================================================

  // The write yields to every other write, and a write of the word taken
  // from s on lands before it, so it is dropped.
  always_comb begin
    o_write = '0;
    if (stage_r && !i_write && !dropped_r && !i_sleep && (!inject_r || i_inject_valid)) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        o_write[copy] = (lanes_r[copy] != '0);
      end
    end
  end

  assign o_word           = word_r;
  assign o_write_lanes    = lanes_r;
  assign o_write_data     = data_word_r;
  assign o_write_code     = code_r;
  assign o_write_raw      = inject_r;
  assign o_landing        = landing_r;
  assign o_landing_inject = landing_inject_r;

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_address_r  <= '0;
      repair_pending_r <= 1'b0;
      repair_address_r <= '0;
      data_r           <= 1'b0;
      stage_r          <= 1'b0;
      inject_r         <= 1'b0;
      dropped_r        <= 1'b0;
      word_r           <= '0;
      copies_r         <= '0;
      lanes_r          <= '0;
      landing_r        <= '0;
      landing_inject_r <= 1'b0;
    end else begin
      data_r           <= o_read;
      stage_r          <= data_r;
      landing_r        <= o_write;
      landing_inject_r <= inject_r;

      if (o_read) begin
        inject_r  <= inject;
        word_r    <= o_read_word;
        copies_r  <= o_read_copies;
        dropped_r <= i_write && (i_write_address == o_read_word);
        if (!inject && !repair_pending_r) begin
          scrub_address_r <= (32'(scrub_address_r) == WORDS - 1) ? '0 : scrub_address_r + 1'b1;
        end
      end else if (i_write && (i_write_address == word_r)) begin
        dropped_r <= 1'b1;
      end

      if (data_r) begin
        lanes_r <= lanes;
      end

      // A repair is no longer pending from the cycle after its read, and a
      // request that finds one pending is dropped.
      if (o_read && !inject && repair_pending_r) begin
        repair_pending_r <= 1'b0;
      end else if (!repair_pending_r && i_repair_request) begin
        repair_pending_r <= 1'b1;
        repair_address_r <= i_repair_word;
      end

      if (i_sweep) begin
        scrub_address_r  <= '0;
        repair_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_r) begin
      data_word_r <= inject_r ? '0 : good;
      code_r      <= inject_code;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_copy_injected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(i_inject_copies) <= 1)
  else $error("gdb_regs_table_scrub: injection names two copies");

  a_injection_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject |-> i_inject_valid)
  else $error("gdb_regs_table_scrub: injection target without a command");

  a_no_slot_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep |-> !o_read && (o_write == '0))
  else $error("gdb_regs_table_scrub: slot access during the initialization sweep");
`endif

endmodule
