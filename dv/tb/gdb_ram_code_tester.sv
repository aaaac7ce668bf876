// =============================================================================
// gdb_ram_code_tester.sv : single and double flips through a RAM wrapper
// =============================================================================

module gdb_ram_code_tester
  import gdb_ram_code_tb_pkg::*;
#(
    parameter  string       NAME         = "ram",
    parameter  int unsigned DEPTH        = 256,
    parameter  int unsigned WIDTH        = 64,
    parameter  int unsigned LANE_W       = 64,
    // Cycles from a read to its data, and idle cycles after a write before
    // its word can be read
    parameter  int unsigned LATENCY      = 1,
    parameter  int unsigned WRITE_DELAY  = 0,
    // Flops store no check bits, so flips of check bits are lost and every
    // read is clean
    parameter  bit          STORES_CHECK = 1'b1,
    parameter  bit          MASKED       = 1'b0,
    parameter  int unsigned SWEEP_WORDS  = 4,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LANES        = tb_lane_count(WIDTH, LANE_W),
    localparam int unsigned CODE_W       = tb_code_width(WIDTH, LANE_W)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_read,
    output logic [ADDR_W-1:0] o_read_addr,
    output logic              o_write,
    output logic [ADDR_W-1:0] o_write_addr,
    output logic [ WIDTH-1:0] o_write_data,
    output logic [ WIDTH-1:0] o_write_mask,
    output logic [ LANES-1:0] o_write_raw,
    output logic [CODE_W-1:0] o_write_code,
    input  logic [ WIDTH-1:0] i_read_data,
    input  logic [ LANES-1:0] i_read_corrected,
    input  logic [ LANES-1:0] i_read_uncorrectable,
    input  logic [CODE_W-1:0] i_read_code,
    output logic [      31:0] o_passed,
    output logic [      31:0] o_failed,
    output logic              o_done
);

  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned ACCESS_CYCLES = 1 + WRITE_DELAY + LATENCY;

  // Cycles of the plan below, doubled for the watchdog
  function automatic longint unsigned planned_cycles();
    longint unsigned cycles;
    longint unsigned lane_code_w;
    cycles = longint'(DEPTH) * (2 + LATENCY);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_code_w = tb_lane_width(WIDTH, LANE_W, lane) +
          tb_check_width(tb_lane_width(WIDTH, LANE_W, lane));
      cycles += SWEEP_WORDS * (lane_code_w + lane_code_w * (lane_code_w - 1) / 2) * ACCESS_CYCLES;
    end
    return cycles + 64 * SWEEP_WORDS * ACCESS_CYCLES;
  endfunction

  localparam longint unsigned CYCLE_LIMIT = 2 * planned_cycles() + 1000;

  logic            [WIDTH-1:0] model  [DEPTH];
  int unsigned                 passed;
  int unsigned                 failed;
  longint unsigned             cycle;
  bit                          done;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
  end

  assign o_passed = passed;
  assign o_failed = failed;
  assign o_done   = done;

  // ===========================================================================
  // Layout
  // ===========================================================================

  function automatic int unsigned lane_code_width(int unsigned lane);
    return tb_lane_width(WIDTH, LANE_W, lane) + tb_check_width(tb_lane_width(WIDTH, LANE_W, lane));
  endfunction

  // Data bits of a codeword
  function automatic logic [WIDTH-1:0] data_of(input logic [CODE_W-1:0] code);
    logic        [WIDTH-1:0] data;
    int unsigned             offset;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offset = tb_code_offset(WIDTH, LANE_W, lane);
      for (
          int unsigned bit_index = 0; bit_index < tb_lane_width(WIDTH, LANE_W, lane); bit_index++
      ) begin
        data[lane*LANE_W+bit_index] = code[offset+bit_index];
      end
    end
    return data;
  endfunction

  // Codeword bits of data with zero check bits, as flops read back
  function automatic logic [CODE_W-1:0] plain_code(input logic [WIDTH-1:0] data);
    logic        [CODE_W-1:0] code;
    int unsigned              offset;
    code = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offset = tb_code_offset(WIDTH, LANE_W, lane);
      for (
          int unsigned bit_index = 0; bit_index < tb_lane_width(WIDTH, LANE_W, lane); bit_index++
      ) begin
        code[offset+bit_index] = data[lane*LANE_W+bit_index];
      end
    end
    return code;
  endfunction

  function automatic logic [WIDTH-1:0] lane_data_mask(input logic [LANES-1:0] lanes);
    logic [WIDTH-1:0] mask;
    mask = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (
          int unsigned bit_index = 0; bit_index < tb_lane_width(WIDTH, LANE_W, lane); bit_index++
      ) begin
        mask[lane*LANE_W+bit_index] = lanes[lane];
      end
    end
    return mask;
  endfunction

  function automatic logic [WIDTH-1:0] random_data();
    logic [127:0] value;
    value = {$urandom, $urandom, $urandom, $urandom};
    return WIDTH'(value);
  endfunction

  // ===========================================================================
  // Accesses
  // ===========================================================================

  // Every task starts and ends just after a falling edge.
  task automatic write_word(input logic [ADDR_W-1:0] addr, input logic [WIDTH-1:0] data,
                            input logic [WIDTH-1:0] mask, input logic [LANES-1:0] raw,
                            input logic [CODE_W-1:0] code, input bit wait_for_array);
    o_write      <= 1'b1;
    o_write_addr <= addr;
    o_write_data <= data;
    o_write_mask <= mask;
    o_write_raw  <= raw;
    o_write_code <= code;
    @(negedge i_clk);
    o_write <= 1'b0;
    if (wait_for_array) begin
      repeat (WRITE_DELAY) @(negedge i_clk);
    end
  endtask

  task automatic read_word(input logic [ADDR_W-1:0] addr, output logic [WIDTH-1:0] data,
                           output logic [LANES-1:0] corrected,
                           output logic [LANES-1:0] uncorrectable, output logic [CODE_W-1:0] code);
    o_read      <= 1'b1;
    o_read_addr <= addr;
    @(negedge i_clk);
    o_read <= 1'b0;
    repeat (LATENCY - 1) @(negedge i_clk);
    data          = i_read_data;
    corrected     = i_read_corrected;
    uncorrectable = i_read_uncorrectable;
    code          = i_read_code;
  endtask

  function automatic void check_that(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("ERROR %s (%0dx%0d, lanes of %0d) cycle %0d: %s", NAME, DEPTH, WIDTH, LANE_W,
                 cycle, what);
      end
    end
  endfunction

  // Reads a word and checks its data, flags and codeword
  task automatic expect_word(input logic [ADDR_W-1:0] addr, input logic [WIDTH-1:0] data,
                             input logic [LANES-1:0] corrected,
                             input logic [LANES-1:0] uncorrectable, input logic [CODE_W-1:0] code,
                             input bit code_known, input string what);
    logic [ WIDTH-1:0] read_data;
    logic [ LANES-1:0] read_corrected;
    logic [ LANES-1:0] read_uncorrectable;
    logic [CODE_W-1:0] read_code;
    read_word(addr, read_data, read_corrected, read_uncorrectable, read_code);
    check_that(read_data === data, $sformatf(
               "%s: word %0d data %h, expected %h", what, addr, read_data, data));
    check_that(read_corrected === corrected, $sformatf(
               "%s: word %0d corrected %b, expected %b", what, addr, read_corrected, corrected));
    check_that(
        read_uncorrectable === uncorrectable, $sformatf(
        "%s: word %0d uncorrectable %b, expected %b", what, addr, read_uncorrectable, uncorrectable
        ));
    check_that(data_of(read_code) === data_of(code), $sformatf(
               "%s: word %0d stored data bits %h, expected %h",
               what,
               addr,
               data_of(
                   read_code
               ),
               data_of(
                   code
               )
               ));
    if (code_known) begin
      check_that(read_code === code, $sformatf(
                 "%s: word %0d codeword %h, expected %h", what, addr, read_code, code));
    end
  endtask

  // Reads the stored codeword of a word that must read clean
  task automatic stored_code(input logic [ADDR_W-1:0] addr, output logic [CODE_W-1:0] code);
    logic [WIDTH-1:0] read_data;
    logic [LANES-1:0] read_corrected;
    logic [LANES-1:0] read_uncorrectable;
    read_word(addr, read_data, read_corrected, read_uncorrectable, code);
    check_that((read_data === model[addr]) && (data_of(code
               ) === model[addr]) && (read_corrected === '0) && (read_uncorrectable === '0),
               $sformatf(
               "word %0d before the flips: data %h code %h flags %b %b, expected data %h",
               addr,
               read_data,
               code,
               read_corrected,
               read_uncorrectable,
               model[addr]
               ));
    if (!STORES_CHECK) begin
      check_that(code === plain_code(model[addr]), $sformatf(
                 "word %0d in flops has check bits: %h", addr, code));
    end
  endtask

  // ===========================================================================
  // Flips
  // ===========================================================================

  // Writes the stored codeword of a word back raw with the flips given in
  // one lane, and checks the read. In flops the flipped data bits are stored
  // as they are, and flipped check bits are lost.
  task automatic flip_word(input logic [ADDR_W-1:0] addr, input logic [CODE_W-1:0] base,
                           input int unsigned lane, input logic [CODE_W-1:0] flips,
                           input int unsigned flip_count);
    logic [CODE_W-1:0] written;
    logic [ LANES-1:0] lane_bit;
    written  = base ^ flips;
    lane_bit = LANES'(1) << lane;
    write_word(addr, random_data(), '1, '1, written, 1'b1);
    if (!STORES_CHECK) begin
      expect_word(addr, data_of(written), '0, '0, plain_code(data_of(written)), 1'b1, $sformatf(
                  "%0d flips in lane %0d", flip_count, lane));
    end else if (flip_count == 1) begin
      expect_word(addr, model[addr], lane_bit, '0, written, 1'b1, $sformatf(
                  "single flip in lane %0d at %h", lane, flips));
    end else begin
      expect_word(addr, data_of(written), '0, lane_bit, written, 1'b1, $sformatf(
                  "double flip in lane %0d at %h", lane, flips));
    end
  endtask

  // Every single and every double flip of every lane of one word
  task automatic sweep_word(input logic [ADDR_W-1:0] addr);
    logic        [CODE_W-1:0] base;
    int unsigned              offset;
    int unsigned              lane_code_w;
    stored_code(addr, base);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      offset      = tb_code_offset(WIDTH, LANE_W, lane);
      lane_code_w = lane_code_width(lane);
      for (int unsigned first = 0; first < lane_code_w; first++) begin
        flip_word(addr, base, lane, CODE_W'(1) << (offset + first), 1);
      end
      for (int unsigned first = 0; first < lane_code_w; first++) begin
        for (int unsigned second = first + 1; second < lane_code_w; second++) begin
          flip_word(addr, base, lane,
                    (CODE_W'(1) << (offset + first)) | (CODE_W'(1) << (offset + second)), 2);
        end
      end
    end

    // The clean codeword written back raw reads clean
    write_word(addr, random_data(), '1, '1, base, 1'b1);
    expect_word(addr, model[addr], '0, '0, base, 1'b1, "clean codeword written raw");
  endtask

  // ===========================================================================
  // Mixed writes
  // ===========================================================================

  // Some lanes raw with one flip each and the others encoded from new data,
  // under a lane mask on the masked wrapper, as a scrub or copy writes
  task automatic mixed_write(input logic [ADDR_W-1:0] addr);
    logic        [CODE_W-1:0] base;
    logic        [CODE_W-1:0] code;
    logic        [ WIDTH-1:0] data;
    logic        [ WIDTH-1:0] expected;
    logic        [ LANES-1:0] raw;
    logic        [ LANES-1:0] written_lanes;
    logic        [ LANES-1:0] corrected;
    logic        [ WIDTH-1:0] raw_data;
    int unsigned              flip;
    stored_code(addr, base);
    raw           = LANES'({$urandom, $urandom});
    written_lanes = MASKED ? LANES'({$urandom, $urandom}) : '1;
    data          = random_data();
    code          = base;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (raw[lane]) begin
        flip = tb_code_offset(WIDTH, LANE_W, lane) + $urandom_range(0, lane_code_width(lane) - 1);
        code[flip] = !code[flip];
      end
    end
    write_word(addr, data, lane_data_mask(written_lanes), raw, code, 1'b1);
    raw_data  = data_of(code);
    expected  = model[addr];
    corrected = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (
          int unsigned bit_index = 0; bit_index < tb_lane_width(WIDTH, LANE_W, lane); bit_index++
      ) begin
        if (written_lanes[lane] && !raw[lane]) begin
          expected[lane*LANE_W+bit_index] = data[lane*LANE_W+bit_index];
        end else if (written_lanes[lane] && !STORES_CHECK) begin
          expected[lane*LANE_W+bit_index] = raw_data[lane*LANE_W+bit_index];
        end
      end
      corrected[lane] = STORES_CHECK && written_lanes[lane] && raw[lane];
    end
    read_and_check_mixed(addr, expected, corrected, $sformatf(
                         "raw lanes %b, written lanes %b", raw, written_lanes));

    // A whole encoded write cleans the word again
    data = random_data();
    write_word(addr, data, '1, '0, '0, 1'b1);
    model[addr] = data;
    expect_word(addr, data, '0, '0, plain_code(data), 1'b0, "encoded write after a mixed one");
  endtask

  task automatic read_and_check_mixed(input logic [ADDR_W-1:0] addr,
                                      input logic [WIDTH-1:0] expected,
                                      input logic [LANES-1:0] corrected, input string what);
    logic [ WIDTH-1:0] read_data;
    logic [ LANES-1:0] read_corrected;
    logic [ LANES-1:0] read_uncorrectable;
    logic [CODE_W-1:0] read_code;
    read_word(addr, read_data, read_corrected, read_uncorrectable, read_code);
    check_that(read_data === expected, $sformatf(
               "%s: word %0d data %h, expected %h", what, addr, read_data, expected));
    check_that((read_corrected === corrected) && (read_uncorrectable === '0), $sformatf(
               "%s: word %0d flags %b %b, expected %b 0",
               what,
               addr,
               read_corrected,
               read_uncorrectable,
               corrected
               ));
  endtask

  // ===========================================================================
  // Plan
  // ===========================================================================

  initial begin
    logic [ WIDTH-1:0] data;
    logic [ADDR_W-1:0] addr;
    passed       = 0;
    failed       = 0;
    done         = 1'b0;
    cycle        = 0;
    o_read       = 1'b0;
    o_read_addr  = '0;
    o_write      = 1'b0;
    o_write_addr = '0;
    o_write_data = '0;
    o_write_mask = '0;
    o_write_raw  = '0;
    o_write_code = '0;
    wait (i_rst_n === 1'b1);
    @(negedge i_clk);

    // Every word written and read clean
    for (int unsigned word = 0; word < DEPTH; word++) begin
      data        = random_data();
      model[word] = data;
      write_word(ADDR_W'(word), data, '1, '0, '0, 1'b0);
    end
    repeat (WRITE_DELAY) @(negedge i_clk);
    for (int unsigned word = 0; word < DEPTH; word++) begin
      expect_word(ADDR_W'(word), model[word], '0, '0, plain_code(model[word]), !STORES_CHECK,
                  "clean read");
    end

    // Flips of the first, the last and random words
    for (int unsigned sweep = 0; sweep < SWEEP_WORDS; sweep++) begin
      addr = (sweep == 0) ?
          '0 : (sweep == 1) ? ADDR_W'(DEPTH - 1) : ADDR_W'($urandom_range(0, DEPTH - 1));
      sweep_word(addr);
    end

    for (int unsigned round = 0; round < 16; round++) begin
      mixed_write(ADDR_W'($urandom_range(0, DEPTH - 1)));
    end

    done = 1'b1;
  end

  // Cycle watchdog
  always @(posedge i_clk) begin
    if (!done && (cycle > CYCLE_LIMIT)) begin
      $display("ERROR %s: watchdog expired after %0d cycles", NAME, cycle);
      failed++;
      done = 1'b1;
    end
  end

endmodule
