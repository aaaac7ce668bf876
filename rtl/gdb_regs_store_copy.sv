// =============================================================================
// gdb_regs_store_copy.sv : background copy of the ONU and window tables
// =============================================================================

module gdb_regs_store_copy #(
    parameter  int unsigned NUM_PORTS        = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ONUS_PER_PORT    = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT = gdb_pkg::WINDOWS_PER_PORT,
    localparam int unsigned PORT_W           = gdb_pkg::PORT_W,
    localparam int unsigned ONU_W            = $clog2(ONUS_PER_PORT),
    localparam int unsigned WINDOW_W         = $clog2(WINDOWS_PER_PORT),
    localparam int unsigned LANES            = 4,
    localparam int unsigned LANE_W           = 16,
    localparam int unsigned WORD_W           = LANES * LANE_W,
    localparam int unsigned ONU_WORD_W       = ONU_W - $clog2(LANES),
    localparam int unsigned ONU_ADDR_W       = PORT_W + 1 + ONU_WORD_W,
    localparam int unsigned WINDOW_ADDR_W    = PORT_W + 1 + WINDOW_W,
    localparam int unsigned WINDOW_LANES     = 2,
    localparam int unsigned WINDOW_LANE_W    = gdb_regs_pkg::WINDOW_LANE_W,
    localparam int unsigned ONU_CODE_W       =
        LANES * (LANE_W + gdb_secded_pkg::check_width(LANE_W)),
    localparam int unsigned WINDOW_CODE_W    =
        WINDOW_LANES * (WINDOW_LANE_W + gdb_secded_pkg::check_width(WINDOW_LANE_W))
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_sweep,
    input logic [NUM_PORTS-1:0] i_active_bank,

    // Start of the copy of one port
    input  logic                                        i_copy_start,
    input  logic [   PORT_W-1:0]                        i_copy_port,
    output logic [NUM_PORTS-1:0]                        o_copy_running,
    output logic [NUM_PORTS-1:0]                        o_lc_copy_valid,
    output logic [NUM_PORTS-1:0][gdb_pkg::ALLOC_W-1:0] o_lc_copy_alloc,

    // Readers and host writes that come first
    input logic i_walk_onu_read,
    input logic i_window_read,
    input logic i_host_onu_write,
    input logic i_host_window_write,

    // Reads of the active bank in the shared ONU copy and window copy 0
    output logic                     o_onu_read,
    output logic [   ONU_ADDR_W-1:0] o_onu_read_address,
    input  logic [       WORD_W-1:0] i_onu_rdata,
    input  logic [        LANES-1:0] i_onu_runcorrectable,
    input  logic [   ONU_CODE_W-1:0] i_onu_rcode,
    output logic                     o_window_read,
    output logic [WINDOW_ADDR_W-1:0] o_window_read_address,
    input  logic [       WORD_W-1:0] i_window_rdata,
    input  logic [ WINDOW_LANES-1:0] i_window_runcorrectable,
    input  logic [WINDOW_CODE_W-1:0] i_window_rcode,

    // Writes to the shadow bank of every copy
    output logic                     o_onu_write,
    output logic [   ONU_ADDR_W-1:0] o_onu_write_address,
    output logic [       WORD_W-1:0] o_onu_data,
    output logic [        LANES-1:0] o_onu_bad,
    output logic [   ONU_CODE_W-1:0] o_onu_code,
    output logic                     o_window_write,
    output logic [WINDOW_ADDR_W-1:0] o_window_write_address,
    output logic [       WORD_W-1:0] o_window_data,
    output logic [ WINDOW_LANES-1:0] o_window_bad,
    output logic [WINDOW_CODE_W-1:0] o_window_code
);

  logic [   PORT_W-1:0]                      copy_port_r;
  logic                                      copy_bank;
  logic                                      onu_copy_pending_r;
  logic [ ONU_WORD_W-1:0]                    onu_copy_address_r;
  logic                                      onu_copy_word_r;
  logic [ ONU_WORD_W-1:0]                    onu_copy_word_address_r;
  logic                                      onu_copy_held_r;
  logic [     WORD_W-1:0]                    onu_copy_held_data_r;
  logic [      LANES-1:0]                    onu_copy_held_bad_r;
  logic [ ONU_CODE_W-1:0]                    onu_copy_held_code_r;
  logic                                      onu_copy_write;
  logic                                      onu_copy_blocked;
  logic                                      onu_copy_read;
  logic [     WORD_W-1:0]                    onu_copy_data;
  logic [      LANES-1:0]                    onu_copy_bad;
  logic [ ONU_CODE_W-1:0]                    onu_copy_code;
  logic                                      window_copy_pending_r;
  logic [   WINDOW_W-1:0]                    window_copy_address_r;
  logic                                      window_copy_word_r;
  logic [   WINDOW_W-1:0]                    window_copy_word_address_r;
  logic                                      window_copy_held_r;
  logic [     WORD_W-1:0]                    window_copy_held_data_r;
  logic [WINDOW_LANES-1:0]                   window_copy_held_bad_r;
  logic [WINDOW_CODE_W-1:0]                  window_copy_held_code_r;
  logic                                      window_copy_write;
  logic                                      window_copy_blocked;
  logic                                      window_copy_read;
  logic [     WORD_W-1:0]                    window_copy_data;
  logic [WINDOW_LANES-1:0]                   window_copy_bad;
  logic [WINDOW_CODE_W-1:0]                  window_copy_code;
  logic                                      copy_running;


  // ===========================================================================
  // Copy
  // ===========================================================================

  // A copy reads a whole word of the active bank and writes it to the shadow
  // bank of every copy in the next cycle. A host write takes the write port
  // first, so the word is then held for a cycle and the copy reads nothing.
  // A lane that reads uncorrectable is written as stored.
  assign copy_bank = i_active_bank[copy_port_r];

  assign onu_copy_data = onu_copy_held_r ? onu_copy_held_data_r : i_onu_rdata;
  assign onu_copy_bad  = onu_copy_held_r ? onu_copy_held_bad_r : i_onu_runcorrectable;
  assign onu_copy_code = onu_copy_held_r ? onu_copy_held_code_r : i_onu_rcode;
  assign onu_copy_write = (onu_copy_word_r || onu_copy_held_r) && !i_sweep &&
                          !i_host_onu_write;
  assign onu_copy_blocked = (onu_copy_word_r || onu_copy_held_r) && !onu_copy_write;
  assign onu_copy_read = onu_copy_pending_r && !i_walk_onu_read && !onu_copy_blocked;

  assign window_copy_data = window_copy_held_r ? window_copy_held_data_r :
                                                 i_window_rdata;
  assign window_copy_bad = window_copy_held_r ? window_copy_held_bad_r :
                                                i_window_runcorrectable;
  assign window_copy_code = window_copy_held_r ? window_copy_held_code_r :
                                                 i_window_rcode;
  assign window_copy_write = (window_copy_word_r || window_copy_held_r) && !i_sweep &&
                             !i_host_window_write;
  assign window_copy_blocked = (window_copy_word_r || window_copy_held_r) && !window_copy_write;
  assign window_copy_read = window_copy_pending_r && !i_window_read && !window_copy_blocked;

  assign copy_running = onu_copy_pending_r || onu_copy_word_r || onu_copy_held_r ||
                        window_copy_pending_r || window_copy_word_r || window_copy_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_port_r                <= '0;
      onu_copy_pending_r         <= 1'b0;
      onu_copy_address_r         <= '0;
      onu_copy_word_r            <= 1'b0;
      onu_copy_word_address_r    <= '0;
      onu_copy_held_r            <= 1'b0;
      window_copy_pending_r      <= 1'b0;
      window_copy_address_r      <= '0;
      window_copy_word_r         <= 1'b0;
      window_copy_word_address_r <= '0;
      window_copy_held_r         <= 1'b0;
    end else begin
      onu_copy_word_r    <= onu_copy_read;
      onu_copy_held_r    <= onu_copy_blocked;
      window_copy_word_r <= window_copy_read;
      window_copy_held_r <= window_copy_blocked;
      if (onu_copy_read) begin
        onu_copy_word_address_r <= onu_copy_address_r;
      end
      if (window_copy_read) begin
        window_copy_word_address_r <= window_copy_address_r;
      end

      if (i_copy_start) begin
        copy_port_r           <= i_copy_port;
        onu_copy_pending_r    <= 1'b1;
        onu_copy_address_r    <= '0;
        window_copy_pending_r <= 1'b1;
        window_copy_address_r <= '0;
      end else begin
        if (onu_copy_read) begin
          onu_copy_address_r <= onu_copy_address_r + 1'b1;
          if (onu_copy_address_r == '1) begin
            onu_copy_pending_r <= 1'b0;
          end
        end
        if (window_copy_read) begin
          window_copy_address_r <= window_copy_address_r + 1'b1;
          if (window_copy_address_r == '1) begin
            window_copy_pending_r <= 1'b0;
          end
        end
      end
    end
  end

  // Held words
  always_ff @(posedge i_clk) begin
    if (onu_copy_blocked) begin
      onu_copy_held_data_r <= onu_copy_data;
      onu_copy_held_bad_r  <= onu_copy_bad;
      onu_copy_held_code_r <= onu_copy_code;
    end
    if (window_copy_blocked) begin
      window_copy_held_data_r <= window_copy_data;
      window_copy_held_bad_r  <= window_copy_bad;
      window_copy_held_code_r <= window_copy_code;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_copy_running[port] = copy_running && (copy_port_r == PORT_W'(port));
    end
  end

  // Latency-critical words leave as their window is written. A window with
  // an unreadable word sends none.
  // Only the enable, kind and allocation of a copied window are sent.
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_pkg::window_entry_t copy_window;
  /* verilator lint_on UNUSEDSIGNAL */

  assign copy_window = gdb_pkg::window_entry_t'(window_copy_data);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_lc_copy_valid[port] = window_copy_write && (copy_port_r == PORT_W'(port)) &&
                              (window_copy_bad == '0) && copy_window.enable &&
                              (copy_window.kind == gdb_pkg::WINDOW_LC);
      o_lc_copy_alloc[port] = copy_window.alloc;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_onu_read             = onu_copy_read;
  assign o_onu_read_address     = {copy_port_r, copy_bank, onu_copy_address_r};
  assign o_onu_write            = onu_copy_write;
  assign o_onu_write_address    = {copy_port_r, !copy_bank, onu_copy_word_address_r};
  assign o_onu_data             = onu_copy_data;
  assign o_onu_bad              = onu_copy_bad;
  assign o_onu_code             = onu_copy_code;
  assign o_window_read          = window_copy_read;
  assign o_window_read_address  = {copy_port_r, copy_bank, window_copy_address_r};
  assign o_window_write         = window_copy_write;
  assign o_window_write_address = {copy_port_r, !copy_bank, window_copy_word_address_r};
  assign o_window_data          = window_copy_data;
  assign o_window_bad           = window_copy_bad;
  assign o_window_code          = window_copy_code;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_copy_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_start |-> !copy_running)
  else $error("gdb_regs_store_copy: copy started while another runs");
`endif

endmodule
