// =============================================================================
// gdb_ram_scrub_slot.sv : scrub and injection of one coded RAM by slot start
// =============================================================================

module gdb_ram_scrub_slot
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned WIDTH       = 64,
    parameter  int unsigned LANE_W      = 64,
    parameter  int unsigned INSTANCE    = 0,
    parameter  int unsigned LATENCY     = 1,
    parameter  bit          SINGLE_PORT = 1'b0,
    localparam int unsigned ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LANES       = lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W      = code_width(1'b1, WIDTH, LANE_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // First cycle of a scrub slot
    input  logic              i_slot_start,
    input  logic              i_sleep,
    // Other accesses of the RAM in this cycle
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_addr,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_addr,
    // Injection command
    input  logic              i_inject_valid,
    input  logic [       6:0] i_inject_instance,
    input  logic [      11:0] i_inject_word,
    input  logic [       1:0] i_inject_lane,
    input  logic [       6:0] i_inject_first,
    input  logic [       6:0] i_inject_second,
    input  logic              i_inject_two,
    // Read data of the wrapper
    input  logic [ WIDTH-1:0] i_read_data,
    input  logic [ LANES-1:0] i_read_corrected,
    input  logic [CODE_W-1:0] i_read_code,
    // Scrub access, taken only in cycles without another access
    output logic              o_read,
    output logic [ADDR_W-1:0] o_read_addr,
    output logic              o_write,
    output logic [ADDR_W-1:0] o_write_addr,
    output logic [ WIDTH-1:0] o_write_data,
    output logic [ LANES-1:0] o_write_raw,
    output logic [CODE_W-1:0] o_write_code,
    // Outcomes
    output logic              o_counted,
    output logic [ADDR_W-1:0] o_counted_addr,
    output logic              o_scrub_written,
    output logic              o_inject_done
);

  localparam int unsigned STEP_W = $clog2(LATENCY + 2);
  localparam logic [STEP_W-1:0] DATA_STEP = STEP_W'(LATENCY);
  localparam logic [STEP_W-1:0] WRITE_STEP = STEP_W'(LATENCY + 1);

  // ===========================================================================
  // Slot read
  // ===========================================================================

  logic              inject_here;
  logic              other_access;
  logic              word_written;
  logic              slot_read;
  logic [ADDR_W-1:0] target_addr;
  logic [ADDR_W-1:0] scrub_addr_r;

  assign inject_here  = i_inject_valid && (32'(i_inject_instance) == INSTANCE);
  assign target_addr  = inject_here ? ADDR_W'(i_inject_word) : scrub_addr_r;
  assign other_access = SINGLE_PORT ? (i_read || i_write) : i_read;
  assign word_written = i_write && (i_write_addr == target_addr);
  assign slot_read    = i_slot_start && !i_sleep && !other_access && !word_written;

  assign o_read       = slot_read;
  assign o_read_addr  = target_addr;

  // ===========================================================================
  // Read to write-back
  // ===========================================================================

  logic              busy_r;
  logic [STEP_W-1:0] step_r;
  logic              inject_r;
  logic [ADDR_W-1:0] addr_r;
  logic              dropped_r;
  logic              data_step;
  logic              write_step;
  logic              same_word_write;
  logic              write_blocked;

  assign data_step = busy_r && (step_r == DATA_STEP);
  assign write_step = busy_r && (step_r == WRITE_STEP);
  assign same_word_write = i_write && (i_write_addr == addr_r);
  assign write_blocked = i_sleep || i_write || (i_read && (SINGLE_PORT || (i_read_addr == addr_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      step_r       <= '0;
      scrub_addr_r <= '0;
    end else begin
      if (slot_read) begin
        busy_r <= 1'b1;
        step_r <= STEP_W'(1);
      end else if (write_step) begin
        busy_r <= 1'b0;
      end else if (busy_r) begin
        step_r <= step_r + 1'b1;
      end

      if (slot_read && !inject_here) begin
        scrub_addr_r <= (32'(scrub_addr_r) == DEPTH - 1) ? '0 : scrub_addr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_read) begin
      inject_r  <= inject_here;
      addr_r    <= target_addr;
      dropped_r <= 1'b0;
    end else if (busy_r && same_word_write) begin
      dropped_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Write-back word
  // ===========================================================================

  // A scrub rewrites its correctable lanes and keeps every other lane as it
  // was stored. An injection keeps every lane and flips the named bits.
  logic [CODE_W-1:0] flip;
  logic [ WIDTH-1:0] data_r;
  logic [ LANES-1:0] raw_r;
  logic [CODE_W-1:0] code_r;
  logic              needed_r;

  always_comb begin
    flip = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (32'(i_inject_lane) == lane) begin
        flip[lane_code_offset(1'b1, WIDTH, LANE_W, lane)+32'(i_inject_first)] = 1'b1;
        if (i_inject_two) begin
          flip[lane_code_offset(1'b1, WIDTH, LANE_W, lane)+32'(i_inject_second)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_step) begin
      data_r   <= i_read_data;
      raw_r    <= inject_r ? '1 : ~i_read_corrected;
      code_r   <= inject_r ? (i_read_code ^ flip) : i_read_code;
      needed_r <= inject_r || (i_read_corrected != '0);
    end
  end

  logic write_made;

  assign write_made      = write_step && needed_r && !dropped_r && !same_word_write && !write_blocked
                           && (!inject_r || i_inject_valid);

  assign o_write = write_made;
  assign o_write_addr = addr_r;
  assign o_write_data = data_r;
  assign o_write_raw = raw_r;
  assign o_write_code = code_r;

  assign o_counted = data_step && !inject_r;
  assign o_counted_addr = addr_r;
  assign o_scrub_written = write_made && !inject_r;
  assign o_inject_done = write_made && inject_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_slot_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_start |-> !busy_r)
  else $error("gdb_ram_scrub_slot: slot start while the last slot's write is due");

  a_inject_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   inject_here |-> (32'(i_inject_word) < DEPTH) && (32'(i_inject_lane) < LANES))
  else
    $error(
        "gdb_ram_scrub_slot: injection of word %0d lane %0d past the RAM", i_inject_word, i_inject_lane
    );
`endif

endmodule
