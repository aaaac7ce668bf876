// =============================================================================
// gdb_ingress_scrub.sv : scrub and injection of one ingress RAM
// =============================================================================

module gdb_ingress_scrub
  import gdb_ingress_pkg::*;
#(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 40,
    parameter  int unsigned CODE_W = 47,
    parameter  bit          CODED  = 1'b1,
    parameter  bit          STAGED = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_slot_start,
    input  logic                  i_inject_valid,
    input  logic [    ADDR_W-1:0] i_inject_addr,
    input  logic [CODE_BIT_W-1:0] i_inject_first,
    input  logic [CODE_BIT_W-1:0] i_inject_second,
    input  logic                  i_inject_two,
    input  logic                  i_read_busy,
    input  logic [    ADDR_W-1:0] i_read_addr,
    input  logic                  i_write_busy,
    input  logic                  i_land_valid,
    input  logic [    ADDR_W-1:0] i_land_addr,
    input  logic                  i_land_read,
    output logic                  o_read,
    output logic [    ADDR_W-1:0] o_read_addr,
    input  logic [     WIDTH-1:0] i_read_data,
    input  logic                  i_read_corrected,
    input  logic                  i_read_uncorrectable,
    input  logic [    CODE_W-1:0] i_read_code,
    output logic                  o_write,
    output logic [    ADDR_W-1:0] o_write_addr,
    output logic [     WIDTH-1:0] o_write_data,
    output logic                  o_write_raw,
    output logic [    CODE_W-1:0] o_write_code,
    output logic                  o_corrected,
    output logic                  o_uncorrectable,
    output logic [    ADDR_W-1:0] o_counted_addr,
    output logic                  o_scrub_write,
    output logic                  o_inject_done,
    output logic [     WIDTH-1:0] o_before_data,
    output logic                  o_before_corrected,
    output logic                  o_before_uncorrectable
);

  // ===========================================================================
  // Read in the first slot cycle
  // ===========================================================================

  // An injection takes the slot in place of the scrub word. The RAM skips
  // the slot when its read port is taken or a write of the word lands.
  logic [ADDR_W-1:0] scrub_addr_r;
  logic              read_r;
  logic              write_due_r;
  logic              inject_r;
  logic [ADDR_W-1:0] addr_r;

  assign o_read_addr = i_inject_valid ? i_inject_addr : scrub_addr_r;
  assign o_read      = CODED && i_slot_start && !i_read_busy
                       && !(i_land_valid && (i_land_addr == o_read_addr));

  always_ff @(posedge i_clk) begin
    if (o_read) begin
      addr_r   <= o_read_addr;
      inject_r <= i_inject_valid;
    end
  end

  // ===========================================================================
  // Decode in the next cycle
  // ===========================================================================

  logic [ WIDTH-1:0] data_r;
  logic              corrected_r;
  logic              uncorrectable_r;
  logic [CODE_W-1:0] code_r;
  logic              overwritten_r;
  logic              word_landing;

  assign word_landing = i_land_valid && (i_land_addr == addr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r       <= 1'b0;
      write_due_r  <= 1'b0;
      scrub_addr_r <= '0;
    end else begin
      read_r      <= o_read;
      write_due_r <= read_r;
      if (read_r && !inject_r) begin
        scrub_addr_r <= (scrub_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : scrub_addr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      data_r          <= i_read_data;
      corrected_r     <= i_read_corrected;
      uncorrectable_r <= i_read_uncorrectable;
      code_r          <= i_read_code;
      overwritten_r   <= word_landing;
    end
  end

  assign o_corrected     = read_r && !inject_r && i_read_corrected;
  assign o_uncorrectable = read_r && !inject_r && i_read_uncorrectable;
  assign o_counted_addr  = addr_r;

  // ===========================================================================
  // Write back
  // ===========================================================================

  // A newer write of the word, a write taken by the port or a read of the
  // word in the cycle the write reaches the array drops it. A staged RAM
  // learns of that read only in the landing cycle, so the owner withdraws
  // the staged write there and serves the read from the word as it was read.
  logic [CODE_W-1:0] flip;
  logic              wanted;
  logic              dropped;

  always_comb begin
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      flip[bit_index] = (32'(i_inject_first) == bit_index)
                        || (i_inject_two && (32'(i_inject_second) == bit_index));
    end
  end

  assign wanted = inject_r ? i_inject_valid : corrected_r;
  assign dropped = overwritten_r || word_landing || i_write_busy
                   || (!STAGED && i_read_busy && (i_read_addr == addr_r));

  assign o_write = write_due_r && wanted && !dropped;
  assign o_write_addr = addr_r;
  assign o_write_data = data_r;
  assign o_write_raw = inject_r;
  assign o_write_code = code_r ^ flip;

  if (STAGED) begin : g_staged
    logic landing_r;
    logic landing_inject_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        landing_r <= 1'b0;
      end else begin
        landing_r <= o_write;
      end
    end

    always_ff @(posedge i_clk) begin
      if (o_write) begin
        landing_inject_r <= inject_r;
      end
    end

    assign o_scrub_write = landing_r && !landing_inject_r && !i_land_read;
    assign o_inject_done = landing_r && landing_inject_r && !i_land_read;
  end else begin : g_direct
    assign o_scrub_write = o_write && !inject_r;
    assign o_inject_done = o_write && inject_r;

    /* verilator lint_off UNUSEDSIGNAL */
    // A direct write sees its read in the write cycle through i_read_busy
    logic unused_land_read;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_land_read = i_land_read;
  end

  assign o_before_data          = data_r;
  assign o_before_corrected     = corrected_r;
  assign o_before_uncorrectable = uncorrectable_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_slot_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read |-> !read_r && !write_due_r)
  else $error("gdb_ingress_scrub: slot read while the last slot still runs");

  if (STAGED) begin : g_staged_checks
    a_land_read_staged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_land_read |-> g_staged.landing_r)
    else $error("gdb_ingress_scrub: landing read without a staged scrub write");
  end

  a_inject_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_read && i_inject_valid |-> (32'(i_inject_addr) < DEPTH))
  else $error("gdb_ingress_scrub: injection past the depth");
`endif

endmodule
