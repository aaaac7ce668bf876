// =============================================================================
// gdb_regs_store_rams.sv : ONU, fallback and window table RAM copies
// =============================================================================

module gdb_regs_store_rams #(
    parameter  int unsigned NUM_PORTS        = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ONUS_PER_PORT    = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT = gdb_pkg::WINDOWS_PER_PORT,
    parameter  int unsigned SWEEP_W          = 9,
    localparam int unsigned PORT_W           = gdb_pkg::PORT_W,
    localparam int unsigned ONU_W            = $clog2(ONUS_PER_PORT),
    localparam int unsigned WINDOW_W         = $clog2(WINDOWS_PER_PORT),
    localparam int unsigned LANES            = 4,
    localparam int unsigned LANE_W           = 16,
    localparam int unsigned LANE_SEL_W       = $clog2(LANES),
    localparam int unsigned WORD_W           = LANES * LANE_W,
    localparam int unsigned ONU_ADDR_W       = PORT_W + 1 + ONU_W - LANE_SEL_W,
    localparam int unsigned WINDOW_ADDR_W    = PORT_W + 1 + WINDOW_W,
    localparam int unsigned FALLBACK_ADDR_W  = 1 + ONU_W - LANE_SEL_W,
    localparam int unsigned ONU_COPIES       = 3,
    localparam int unsigned ONU_TABLE_COPIES = ONU_COPIES + 1,
    localparam int unsigned WINDOW_COPIES    = 2,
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
    input logic [  SWEEP_W-1:0] i_sweep_address,
    input logic                 i_sleep,
    input logic [NUM_PORTS-1:0] i_active_bank,

    // Reads of each copy, and the fallback reads of each port
    input logic [   ONU_COPIES-1:0]                    i_onu_read,
    input logic [   ONU_COPIES-1:0][   ONU_ADDR_W-1:0] i_onu_read_address,
    input logic [WINDOW_COPIES-1:0]                    i_window_read,
    input logic [WINDOW_COPIES-1:0][WINDOW_ADDR_W-1:0] i_window_read_address,
    input logic [    NUM_PORTS-1:0]                    i_fallback_read,
    input logic [    NUM_PORTS-1:0][        ONU_W-1:0] i_fallback_index,

    // Scrub slot reads in s
    input logic                        i_onu_slot_read,
    input logic [      ONU_ADDR_W-1:0] i_onu_slot_word,
    input logic [ONU_TABLE_COPIES-1:0] i_onu_slot_copies,
    input logic                        i_window_slot_read,
    input logic [   WINDOW_ADDR_W-1:0] i_window_slot_word,
    input logic [   WINDOW_COPIES-1:0] i_window_slot_copies,

    // Write port of each table, to every copy
    input logic                     i_onu_write,
    input logic [   ONU_ADDR_W-1:0] i_onu_write_address,
    input logic [       WORD_W-1:0] i_onu_wdata,
    input logic [       WORD_W-1:0] i_onu_wmask,
    input logic [        LANES-1:0] i_onu_wraw,
    input logic [   ONU_CODE_W-1:0] i_onu_wcode,
    input logic                     i_window_write,
    input logic [WINDOW_ADDR_W-1:0] i_window_write_address,
    input logic [       WORD_W-1:0] i_window_wdata,
    input logic [       WORD_W-1:0] i_window_wmask,
    input logic [ WINDOW_LANES-1:0] i_window_wraw,
    input logic [WINDOW_CODE_W-1:0] i_window_wcode,

    // Scrub writes of s + 2, and the copies they reach in s + 3
    input logic [      ONU_ADDR_W-1:0]                   i_onu_scrub_word,
    input logic [ONU_TABLE_COPIES-1:0]                   i_onu_scrub_write,
    input logic [ONU_TABLE_COPIES-1:0][       LANES-1:0] i_onu_scrub_lanes,
    input logic [          WORD_W-1:0]                   i_onu_scrub_data,
    input logic [      ONU_CODE_W-1:0]                   i_onu_scrub_code,
    input logic                                          i_onu_scrub_raw,
    input logic [ONU_TABLE_COPIES-1:0]                   i_onu_scrub_landing,
    input logic [      ONU_COPIES-1:0]                   i_onu_scrub_word_read,
    input logic [   WINDOW_ADDR_W-1:0]                   i_window_scrub_word,
    input logic [   WINDOW_COPIES-1:0]                   i_window_scrub_write,
    input logic [   WINDOW_COPIES-1:0][WINDOW_LANES-1:0] i_window_scrub_lanes,
    input logic [          WORD_W-1:0]                   i_window_scrub_data,
    input logic [   WINDOW_CODE_W-1:0]                   i_window_scrub_code,
    input logic                                          i_window_scrub_raw,
    input logic [   WINDOW_COPIES-1:0]                   i_window_scrub_landing,
    input logic [   WINDOW_COPIES-1:0]                   i_window_scrub_word_read,

    // Read data, one cycle after the read
    output logic [   ONU_COPIES-1:0][   ONU_ADDR_W-1:0] o_onu_ram_address,
    output logic [   ONU_COPIES-1:0][       WORD_W-1:0] o_onu_rdata,
    output logic [   ONU_COPIES-1:0][        LANES-1:0] o_onu_rcorrected,
    output logic [   ONU_COPIES-1:0][        LANES-1:0] o_onu_runcorrectable,
    output logic [   ONU_COPIES-1:0][   ONU_CODE_W-1:0] o_onu_rcode,
    output logic [WINDOW_COPIES-1:0][WINDOW_ADDR_W-1:0] o_window_ram_address,
    output logic [WINDOW_COPIES-1:0][       WORD_W-1:0] o_window_rdata,
    output logic [WINDOW_COPIES-1:0][ WINDOW_LANES-1:0] o_window_rcorrected,
    output logic [WINDOW_COPIES-1:0][ WINDOW_LANES-1:0] o_window_runcorrectable,
    output logic [WINDOW_COPIES-1:0][WINDOW_CODE_W-1:0] o_window_rcode,

    output logic [NUM_PORTS-1:0]                      o_fallback_slot_read,
    output logic [NUM_PORTS-1:0][FALLBACK_ADDR_W-1:0] o_fallback_ram_address,
    output logic [NUM_PORTS-1:0][     LANE_SEL_W-1:0] o_fallback_lane,
    output logic [NUM_PORTS-1:0][         WORD_W-1:0] o_fallback_rdata,
    output logic [NUM_PORTS-1:0][          LANES-1:0] o_fallback_rcorrected,
    output logic [NUM_PORTS-1:0][          LANES-1:0] o_fallback_runcorrectable,
    output logic [NUM_PORTS-1:0][     ONU_CODE_W-1:0] o_fallback_rcode,

    // Scrub writes that reached their copy
    output logic [ONU_TABLE_COPIES-1:0] o_onu_landed,
    output logic [   WINDOW_COPIES-1:0] o_window_landed
);

  localparam int unsigned ONU_WORDS = NUM_PORTS * 2 * (ONUS_PER_PORT / LANES);
  localparam int unsigned WINDOW_WORDS = NUM_PORTS * 2 * WINDOWS_PER_PORT;
  localparam int unsigned FALLBACK_WORDS = 2 * (ONUS_PER_PORT / LANES);
  localparam int unsigned FALLBACK_COPY = ONU_COPIES;

  logic [ONU_COPIES-1:0]    onu_ram_read;
  logic [WINDOW_COPIES-1:0] window_ram_read;
  logic [PORT_W-1:0]        onu_slot_port;
  logic [PORT_W-1:0]        onu_write_port;

  assign onu_slot_port  = i_onu_slot_word[ONU_ADDR_W-1-:PORT_W];
  assign onu_write_port = i_onu_scrub_word[ONU_ADDR_W-1-:PORT_W];

  // ===========================================================================
  // Reads and landing-cycle drops
  // ===========================================================================

  // A slot reads the copies that no reader takes in s.
  always_comb begin
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_ram_read[copy]    = i_onu_read[copy] || (i_onu_slot_read && i_onu_slot_copies[copy]);
      o_onu_ram_address[copy] = i_onu_read[copy] ? i_onu_read_address[copy] : i_onu_slot_word;
    end
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      window_ram_read[copy]    = i_window_read[copy] ||
                                 (i_window_slot_read && i_window_slot_copies[copy]);
      o_window_ram_address[copy] = i_window_read[copy] ? i_window_read_address[copy] :
                                                     i_window_slot_word;
    end
  end

  // A scrub write is dropped when its word is read in the cycle in which it
  // would reach the array, so the read returns the word as stored before.
  // The readers' own address matches come in, because the read selects come
  // late in the cycle and the cancel drives the macros' write enables.
  logic [   ONU_COPIES-1:0] onu_cancel;
  logic [WINDOW_COPIES-1:0] window_cancel;
  logic [    NUM_PORTS-1:0] fallback_cancel;

  assign onu_cancel      = i_onu_scrub_landing[ONU_COPIES-1:0] & i_onu_scrub_word_read;
  assign window_cancel   = i_window_scrub_landing & i_window_scrub_word_read;
  assign o_onu_landed    = i_onu_scrub_landing & ~{|fallback_cancel, onu_cancel};
  assign o_window_landed = i_window_scrub_landing & ~window_cancel;

  // ===========================================================================
  // ONU and window copies
  // ===========================================================================

  // Write mask of whole lanes
  function automatic logic [WORD_W-1:0] lane_mask(logic [LANES-1:0] lanes);
    logic [WORD_W-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane*LANE_W+:LANE_W] = {LANE_W{lanes[lane]}};
    end
    return mask;
  endfunction

  function automatic logic [WORD_W-1:0] window_lane_mask(logic [WINDOW_LANES-1:0] lanes);
    logic [WORD_W-1:0] mask;
    for (int lane = 0; lane < WINDOW_LANES; lane++) begin
      mask[lane*WINDOW_LANE_W+:WINDOW_LANE_W] = {WINDOW_LANE_W{lanes[lane]}};
    end
    return mask;
  endfunction

  for (genvar copy = 0; copy < ONU_COPIES; copy++) begin : g_onu
    logic                  write;
    logic [ONU_ADDR_W-1:0] write_address;
    logic [    WORD_W-1:0] wdata;
    logic [    WORD_W-1:0] wmask;
    logic [     LANES-1:0] wraw;
    logic [ONU_CODE_W-1:0] wcode;

    always_comb begin
      write         = i_onu_write || i_onu_scrub_write[copy];
      write_address = i_onu_write ? i_onu_write_address : i_onu_scrub_word;
      wdata         = i_onu_write ? i_onu_wdata : i_onu_scrub_data;
      wmask         = i_onu_write ? i_onu_wmask : lane_mask(i_onu_scrub_lanes[copy]);
      wraw          = i_onu_write ? i_onu_wraw : (i_onu_scrub_raw ? i_onu_scrub_lanes[copy] : '0);
      wcode         = i_onu_write ? i_onu_wcode : i_onu_scrub_code;
    end

    gdb_ram_1r1w_mask #(
        .DEPTH (ONU_WORDS),
        .WIDTH (WORD_W),
        .SECDED(1'b1),
        .LANE_W(LANE_W)
    ) u_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (i_sleep),
        .i_read              (onu_ram_read[copy]),
        .i_read_addr         (o_onu_ram_address[copy]),
        .o_read_data         (o_onu_rdata[copy]),
        .o_read_corrected    (o_onu_rcorrected[copy]),
        .o_read_uncorrectable(o_onu_runcorrectable[copy]),
        .o_read_code         (o_onu_rcode[copy]),
        .i_write             (write),
        .i_write_addr        (write_address),
        .i_write_data        (wdata),
        .i_write_mask        (wmask),
        .i_write_raw         (wraw),
        .i_write_code        (wcode),
        .i_write_cancel      (onu_cancel[copy])
    );
  end

  for (genvar copy = 0; copy < WINDOW_COPIES; copy++) begin : g_window
    logic                     write;
    logic [WINDOW_ADDR_W-1:0] write_address;
    logic [       WORD_W-1:0] wdata;
    logic [       WORD_W-1:0] wmask;
    logic [ WINDOW_LANES-1:0] wraw;
    logic [WINDOW_CODE_W-1:0] wcode;

    always_comb begin
      write         = i_window_write || i_window_scrub_write[copy];
      write_address = i_window_write ? i_window_write_address : i_window_scrub_word;
      wdata         = i_window_write ? i_window_wdata : i_window_scrub_data;
      wmask         = i_window_write ? i_window_wmask :
                                       window_lane_mask(i_window_scrub_lanes[copy]);
      wraw          = i_window_write ? i_window_wraw :
                      (i_window_scrub_raw ? i_window_scrub_lanes[copy] : '0);
      wcode         = i_window_write ? i_window_wcode : i_window_scrub_code;
    end

    gdb_ram_1r1w_mask #(
        .DEPTH (WINDOW_WORDS),
        .WIDTH (WORD_W),
        .SECDED(1'b1),
        .LANE_W(WINDOW_LANE_W)
    ) u_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (i_sleep),
        .i_read              (window_ram_read[copy]),
        .i_read_addr         (o_window_ram_address[copy]),
        .o_read_data         (o_window_rdata[copy]),
        .o_read_corrected    (o_window_rcorrected[copy]),
        .o_read_uncorrectable(o_window_runcorrectable[copy]),
        .o_read_code         (o_window_rcode[copy]),
        .i_write             (write),
        .i_write_addr        (write_address),
        .i_write_data        (wdata),
        .i_write_mask        (wmask),
        .i_write_raw         (wraw),
        .i_write_code        (wcode),
        .i_write_cancel      (window_cancel[copy])
    );
  end

  // ===========================================================================
  // Fallback copies
  // ===========================================================================

  // The fallbacks of all ports stream in the same cycles and cannot wait, so
  // each port has its own copy of the ONU table, which takes the ONU writes
  // of its port. Its 4,096 bits are at the wrapper's flop limit, but one
  // register file is much smaller than that many flops.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fallback
    logic                       write;
    logic                       scrub_write;
    logic [FALLBACK_ADDR_W-1:0] write_address;
    logic [FALLBACK_ADDR_W-1:0] read_address;
    logic                       read;
    logic [         WORD_W-1:0] wdata;
    logic [         WORD_W-1:0] wmask;
    logic [          LANES-1:0] wraw;
    logic [     ONU_CODE_W-1:0] wcode;
    logic                       port_write;

    assign o_fallback_slot_read[port] = i_onu_slot_read && i_onu_slot_copies[FALLBACK_COPY] &&
                                      (onu_slot_port == PORT_W'(port));
    assign scrub_write = i_onu_scrub_write[FALLBACK_COPY] &&
                         (i_onu_scrub_word[ONU_ADDR_W-1-:PORT_W] == PORT_W'(port));
    assign port_write = i_onu_write && (i_onu_write_address[ONU_ADDR_W-1-:PORT_W] == PORT_W'(port));
    assign fallback_cancel[port] = i_onu_scrub_landing[FALLBACK_COPY] &&
                                   (onu_write_port == PORT_W'(port)) && read &&
                                   (read_address == i_onu_scrub_word[FALLBACK_ADDR_W-1:0]);

    // Held at zero between reads, as for the solver and placer copies
    assign read = i_fallback_read[port] || o_fallback_slot_read[port];
    assign o_fallback_ram_address[port] = read_address;
    assign read_address = i_fallback_read[port] ?
        {i_active_bank[port], i_fallback_index[port][ONU_W-1:LANE_SEL_W]} :
        o_fallback_slot_read[port] ? i_onu_slot_word[FALLBACK_ADDR_W-1:0] : '0;

    always_comb begin
      wdata = i_onu_wdata;
      wmask = i_onu_wmask;
      wraw  = i_onu_wraw;
      wcode = i_onu_wcode;
      if (i_sweep) begin
        write         = (32'(i_sweep_address) < FALLBACK_WORDS);
        write_address = FALLBACK_ADDR_W'(i_sweep_address);
      end else if (port_write) begin
        write         = 1'b1;
        write_address = i_onu_write_address[FALLBACK_ADDR_W-1:0];
      end else begin
        write         = scrub_write;
        write_address = i_onu_scrub_word[FALLBACK_ADDR_W-1:0];
        wdata         = i_onu_scrub_data;
        wmask         = lane_mask(i_onu_scrub_lanes[FALLBACK_COPY]);
        wraw          = i_onu_scrub_raw ? i_onu_scrub_lanes[FALLBACK_COPY] : '0;
        wcode         = i_onu_scrub_code;
      end
    end

    gdb_ram_1r1w_mask #(
        .DEPTH        (FALLBACK_WORDS),
        .WIDTH        (WORD_W),
        .FLOP_MAX_BITS(0),
        .SECDED       (1'b1),
        .LANE_W       (LANE_W)
    ) u_ram (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_sleep             (i_sleep),
        .i_read              (read),
        .i_read_addr         (read_address),
        .o_read_data         (o_fallback_rdata[port]),
        .o_read_corrected    (o_fallback_rcorrected[port]),
        .o_read_uncorrectable(o_fallback_runcorrectable[port]),
        .o_read_code         (o_fallback_rcode[port]),
        .i_write             (write),
        .i_write_addr        (write_address),
        .i_write_data        (wdata),
        .i_write_mask        (wmask),
        .i_write_raw         (wraw),
        .i_write_code        (wcode),
        .i_write_cancel      (fallback_cancel[port])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_fallback_lane[port] <= '0;
      end else if (i_fallback_read[port]) begin
        o_fallback_lane[port] <= i_fallback_index[port][LANE_SEL_W-1:0];
      end
    end
  end

endmodule
