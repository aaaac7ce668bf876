// =============================================================================
// gdb_regs_store_scrub.sv : scrub, repair, injection and counts of the tables
// =============================================================================

module gdb_regs_store_scrub
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS        = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ONUS_PER_PORT    = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned WINDOWS_PER_PORT = gdb_pkg::WINDOWS_PER_PORT,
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
    localparam int unsigned ONU_RAMS         = ONU_COPIES + NUM_PORTS,
    localparam int unsigned WINDOW_COPIES    = 2,
    localparam int unsigned WINDOW_LANES     = 2,
    localparam int unsigned ONU_CODE_LANE_W  = LANE_W + gdb_secded_pkg::check_width(LANE_W),
    localparam int unsigned WINDOW_CODE_LANE_W =
        WINDOW_LANE_W + gdb_secded_pkg::check_width(WINDOW_LANE_W),
    localparam int unsigned ONU_CODE_W       = LANES * ONU_CODE_LANE_W,
    localparam int unsigned WINDOW_CODE_W    = WINDOW_LANES * WINDOW_CODE_LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sweep,
    input logic i_sleep,
    input logic i_scrub_first,

    // Injection command
    input logic                  i_inject_valid,
    input logic [INSTANCE_W-1:0] i_inject_instance,
    input logic [ECC_WORD_W-1:0] i_inject_word,
    input logic [ECC_LANE_W-1:0] i_inject_lane,
    input logic [ ECC_BIT_W-1:0] i_inject_first,
    input logic [ ECC_BIT_W-1:0] i_inject_second,
    input logic                  i_inject_two,

    // Readers of each copy in this cycle, and the lanes that they use
    input logic [     ONU_COPIES-1:0]                   i_onu_busy,
    input logic [  WINDOW_COPIES-1:0]                   i_window_busy,
    input logic [      NUM_PORTS-1:0]                   i_fallback_read,
    input logic [       ONU_RAMS-1:0][       LANES-1:0] i_onu_read_lanes,
    input logic [  WINDOW_COPIES-1:0][WINDOW_LANES-1:0] i_window_read_lanes,

    // Write ports and the writes that reach the arrays in this cycle
    input logic                     i_onu_write,
    input logic [   ONU_ADDR_W-1:0] i_onu_write_address,
    input logic                     i_onu_landing,
    input logic [   ONU_ADDR_W-1:0] i_onu_landing_address,
    input logic                     i_window_write,
    input logic [WINDOW_ADDR_W-1:0] i_window_write_address,
    input logic                     i_window_landing,
    input logic [WINDOW_ADDR_W-1:0] i_window_landing_address,

    // RAM addresses and read data of every copy
    input logic [   ONU_COPIES-1:0][   ONU_ADDR_W-1:0] i_onu_ram_address,
    input logic [   ONU_COPIES-1:0][       WORD_W-1:0] i_onu_rdata,
    input logic [   ONU_COPIES-1:0][        LANES-1:0] i_onu_rcorrected,
    input logic [   ONU_COPIES-1:0][        LANES-1:0] i_onu_runcorrectable,
    input logic [   ONU_COPIES-1:0][   ONU_CODE_W-1:0] i_onu_rcode,
    input logic [WINDOW_COPIES-1:0][WINDOW_ADDR_W-1:0] i_window_ram_address,
    input logic [WINDOW_COPIES-1:0][       WORD_W-1:0] i_window_rdata,
    input logic [WINDOW_COPIES-1:0][ WINDOW_LANES-1:0] i_window_rcorrected,
    input logic [WINDOW_COPIES-1:0][ WINDOW_LANES-1:0] i_window_runcorrectable,
    input logic [WINDOW_COPIES-1:0][WINDOW_CODE_W-1:0] i_window_rcode,
    input logic [    NUM_PORTS-1:0]                    i_fallback_slot_read,
    input logic [    NUM_PORTS-1:0][FALLBACK_ADDR_W-1:0] i_fallback_ram_address,
    input logic [    NUM_PORTS-1:0][       WORD_W-1:0] i_fallback_rdata,
    input logic [    NUM_PORTS-1:0][        LANES-1:0] i_fallback_rcorrected,
    input logic [    NUM_PORTS-1:0][        LANES-1:0] i_fallback_runcorrectable,
    input logic [    NUM_PORTS-1:0][   ONU_CODE_W-1:0] i_fallback_rcode,

    // Scrub writes that reached their copy
    input logic [ONU_TABLE_COPIES-1:0] i_onu_landed,
    input logic [   WINDOW_COPIES-1:0] i_window_landed,

    // Slot reads in s
    output logic                        o_onu_slot_read,
    output logic [      ONU_ADDR_W-1:0] o_onu_slot_word,
    output logic [ONU_TABLE_COPIES-1:0] o_onu_slot_copies,
    output logic                        o_window_slot_read,
    output logic [   WINDOW_ADDR_W-1:0] o_window_slot_word,
    output logic [   WINDOW_COPIES-1:0] o_window_slot_copies,

    // Scrub writes of s + 2, and the copies they reach in s + 3
    output logic [      ONU_ADDR_W-1:0]                   o_onu_scrub_word,
    output logic [ONU_TABLE_COPIES-1:0]                   o_onu_scrub_write,
    output logic [ONU_TABLE_COPIES-1:0][       LANES-1:0] o_onu_scrub_lanes,
    output logic [          WORD_W-1:0]                   o_onu_scrub_data,
    output logic [      ONU_CODE_W-1:0]                   o_onu_scrub_code,
    output logic                                          o_onu_scrub_raw,
    output logic [ONU_TABLE_COPIES-1:0]                   o_onu_scrub_landing,
    output logic [   WINDOW_ADDR_W-1:0]                   o_window_scrub_word,
    output logic [   WINDOW_COPIES-1:0]                   o_window_scrub_write,
    output logic [   WINDOW_COPIES-1:0][WINDOW_LANES-1:0] o_window_scrub_lanes,
    output logic [          WORD_W-1:0]                   o_window_scrub_data,
    output logic [   WINDOW_CODE_W-1:0]                   o_window_scrub_code,
    output logic                                          o_window_scrub_raw,
    output logic [   WINDOW_COPIES-1:0]                   o_window_scrub_landing,

    // Counted lanes and scrub writes of the ONU and window copies
    output logic [           5:0] o_ecc_corrected,
    output logic [           5:0] o_ecc_uncorrectable,
    output logic                  o_ecc_first_valid,
    output logic [INSTANCE_W-1:0] o_ecc_first_instance,
    output logic [ECC_WORD_W-1:0] o_ecc_first_word,
    output logic [ECC_LANE_W-1:0] o_ecc_first_lane,
    output logic [           3:0] o_scrub_writes,
    output logic                  o_inject_done
);

  localparam int unsigned ONU_WORDS = NUM_PORTS * 2 * (ONUS_PER_PORT / LANES);
  localparam int unsigned WINDOW_WORDS = NUM_PORTS * 2 * WINDOWS_PER_PORT;
  localparam int unsigned FALLBACK_WORDS = 2 * (ONUS_PER_PORT / LANES);
  localparam int unsigned FALLBACK_COPY = ONU_COPIES;

  // Instances of section 18.8
  localparam int unsigned INSTANCE_ONU = 48;
  localparam int unsigned INSTANCE_FALLBACK = INSTANCE_ONU + ONU_COPIES;
  localparam int unsigned INSTANCE_WINDOW = INSTANCE_FALLBACK + 4;

  logic                     onu_repair_request;
  logic [   ONU_ADDR_W-1:0] onu_repair_word;
  logic                     window_repair_request;
  logic [WINDOW_ADDR_W-1:0] window_repair_word;

  // ===========================================================================
  // Scrub slot, repair and injection
  // ===========================================================================

  // Each table keeps one scrub address for all of its copies. A slot reads
  // the word of every copy in s, decides each lane in s + 1 and writes in
  // s + 2, and the RAM's write stage lands it in s + 3. A repair request
  // replaces the scrub word, and an injection replaces both in its own copy.

  // Injection target
  logic                       inject_onu;
  logic [ONU_TABLE_COPIES-1:0] inject_onu_copy;
  logic                       inject_window;
  logic [WINDOW_COPIES-1:0]   inject_window_copy;
  logic [ONU_ADDR_W-1:0]      inject_onu_word;
  logic [   ONU_CODE_W-1:0]   inject_onu_flip;
  logic [WINDOW_CODE_W-1:0]   inject_window_flip;
  // Only the bits of the widest lane codeword can be named.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ 127:0]              inject_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    inject_bits = '0;
    inject_bits[i_inject_first] = 1'b1;
    if (i_inject_two) begin
      inject_bits[i_inject_second] = 1'b1;
    end
  end

  always_comb begin
    logic bits_onu;
    logic bits_window;
    bits_onu    = (32'(i_inject_first) < ONU_CODE_LANE_W) &&
                  (!i_inject_two || ((32'(i_inject_second) < ONU_CODE_LANE_W) &&
                                     (i_inject_second != i_inject_first)));
    bits_window = (32'(i_inject_first) < WINDOW_CODE_LANE_W) &&
                  (!i_inject_two || ((32'(i_inject_second) < WINDOW_CODE_LANE_W) &&
                                     (i_inject_second != i_inject_first)));
    inject_onu_copy      = '0;
    inject_onu_word      = ONU_ADDR_W'(i_inject_word);
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      inject_onu_copy[copy] = i_inject_valid && bits_onu &&
                              (32'(i_inject_instance) == INSTANCE_ONU + copy) &&
                              (32'(i_inject_word) < ONU_WORDS) && (32'(i_inject_lane) < LANES);
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (i_inject_valid && bits_onu && (32'(i_inject_instance) == INSTANCE_FALLBACK + port) &&
          (32'(i_inject_word) < FALLBACK_WORDS) && (32'(i_inject_lane) < LANES)) begin
        inject_onu_copy[FALLBACK_COPY] = 1'b1;
        inject_onu_word = {PORT_W'(port), FALLBACK_ADDR_W'(i_inject_word)};
      end
    end
    inject_onu = |inject_onu_copy;
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      inject_window_copy[copy] = i_inject_valid && bits_window &&
                                 (32'(i_inject_instance) == INSTANCE_WINDOW + copy) &&
                                 (32'(i_inject_word) < WINDOW_WORDS) &&
                                 (32'(i_inject_lane) < WINDOW_LANES);
    end
    inject_window = |inject_window_copy;
    inject_onu_flip = ONU_CODE_W'(ONU_CODE_W'(inject_bits[ONU_CODE_LANE_W-1:0]) <<
                                  (32'(i_inject_lane) * ONU_CODE_LANE_W));
    inject_window_flip = WINDOW_CODE_W'(WINDOW_CODE_W'(inject_bits[WINDOW_CODE_LANE_W-1:0]) <<
                                        (32'(i_inject_lane) * WINDOW_CODE_LANE_W));
  end

  // ONU table: the three ONU copies, then the fallback copy of the slot's port
  logic [ONU_TABLE_COPIES-1:0]               onu_copy_busy;
  logic [      PORT_W-1:0]                   onu_slot_port;
  logic [      PORT_W-1:0]                   onu_write_port;
  logic                                      onu_scrub_landing_inject;
  logic [ONU_TABLE_COPIES-1:0][WORD_W-1:0]   onu_slot_data;
  logic [ONU_TABLE_COPIES-1:0][ LANES-1:0]   onu_slot_corrected;
  logic [ONU_TABLE_COPIES-1:0][ LANES-1:0]   onu_slot_uncorrectable;
  logic [ONU_TABLE_COPIES-1:0][ONU_CODE_W-1:0] onu_slot_code;

  assign onu_slot_port  = o_onu_slot_word[ONU_ADDR_W-1-:PORT_W];
  assign onu_write_port = o_onu_scrub_word[ONU_ADDR_W-1-:PORT_W];

  always_comb begin
    onu_copy_busy                = '0;
    onu_copy_busy[ONU_COPIES-1:0] = i_onu_busy;
    onu_copy_busy[FALLBACK_COPY] = i_fallback_read[onu_slot_port];
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_slot_data[copy]          = i_onu_rdata[copy];
      onu_slot_corrected[copy]     = i_onu_rcorrected[copy];
      onu_slot_uncorrectable[copy] = i_onu_runcorrectable[copy];
      onu_slot_code[copy]          = i_onu_rcode[copy];
    end
    onu_slot_data[FALLBACK_COPY]          = i_fallback_rdata[onu_write_port];
    onu_slot_corrected[FALLBACK_COPY]     = i_fallback_rcorrected[onu_write_port];
    onu_slot_uncorrectable[FALLBACK_COPY] = i_fallback_runcorrectable[onu_write_port];
    onu_slot_code[FALLBACK_COPY]          = i_fallback_rcode[onu_write_port];
  end

  gdb_regs_table_scrub #(
      .COPIES(ONU_TABLE_COPIES),
      .LANES (LANES),
      .LANE_W(LANE_W),
      .WORDS (ONU_WORDS)
  ) u_onu_scrub (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sweep             (i_sweep),
      .i_sleep             (i_sleep),
      .i_scrub_first       (i_scrub_first),
      .i_inject_valid      (i_inject_valid),
      .i_inject_copies     (inject_onu_copy),
      .i_inject_word       (inject_onu_word),
      .i_inject_lane       (i_inject_lane),
      .i_inject_flip       (inject_onu_flip),
      .i_copy_busy         (onu_copy_busy),
      .i_write             (i_onu_write),
      .i_write_address     (i_onu_write_address),
      .i_landing           (i_onu_landing),
      .i_landing_address   (i_onu_landing_address),
      .i_repair_request    (onu_repair_request),
      .i_repair_word       (onu_repair_word),
      .i_read_data         (onu_slot_data),
      .i_read_corrected    (onu_slot_corrected),
      .i_read_uncorrectable(onu_slot_uncorrectable),
      .i_read_code         (onu_slot_code),
      .o_read              (o_onu_slot_read),
      .o_read_word         (o_onu_slot_word),
      .o_read_copies       (o_onu_slot_copies),
      .o_word              (o_onu_scrub_word),
      .o_write             (o_onu_scrub_write),
      .o_write_lanes       (o_onu_scrub_lanes),
      .o_write_data        (o_onu_scrub_data),
      .o_write_code        (o_onu_scrub_code),
      .o_write_raw         (o_onu_scrub_raw),
      .o_landing           (o_onu_scrub_landing),
      .o_landing_inject    (onu_scrub_landing_inject)
  );

  // Window table: window copies 0 and 1
  logic                                         window_scrub_landing_inject;

  gdb_regs_table_scrub #(
      .COPIES(WINDOW_COPIES),
      .LANES (WINDOW_LANES),
      .LANE_W(WINDOW_LANE_W),
      .WORDS (WINDOW_WORDS)
  ) u_window_scrub (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_sweep             (i_sweep),
      .i_sleep             (i_sleep),
      .i_scrub_first       (i_scrub_first),
      .i_inject_valid      (i_inject_valid),
      .i_inject_copies     (inject_window_copy),
      .i_inject_word       (WINDOW_ADDR_W'(i_inject_word)),
      .i_inject_lane       (i_inject_lane),
      .i_inject_flip       (inject_window_flip),
      .i_copy_busy         (i_window_busy),
      .i_write             (i_window_write),
      .i_write_address     (i_window_write_address),
      .i_landing           (i_window_landing),
      .i_landing_address   (i_window_landing_address),
      .i_repair_request    (window_repair_request),
      .i_repair_word       (window_repair_word),
      .i_read_data         (i_window_rdata),
      .i_read_corrected    (i_window_rcorrected),
      .i_read_uncorrectable(i_window_runcorrectable),
      .i_read_code         (i_window_rcode),
      .o_read              (o_window_slot_read),
      .o_read_word         (o_window_slot_word),
      .o_read_copies       (o_window_slot_copies),
      .o_word              (o_window_scrub_word),
      .o_write             (o_window_scrub_write),
      .o_write_lanes       (o_window_scrub_lanes),
      .o_write_data        (o_window_scrub_data),
      .o_write_code        (o_window_scrub_code),
      .o_write_raw         (o_window_scrub_raw),
      .o_landing           (o_window_scrub_landing),
      .o_landing_inject    (window_scrub_landing_inject)
  );

  // ===========================================================================
  // Counted lanes and repair requests
  // ===========================================================================

  // A reader's read counts the lanes that it uses, and a scrub or repair
  // read every lane. Injection reads count none. The fallback copy's word is
  // named by its ONU table address.
  logic [ONU_RAMS-1:0][LANES-1:0]             onu_used;
  logic [ONU_RAMS-1:0]                        onu_repairs;
  logic [ONU_RAMS-1:0][ONU_ADDR_W-1:0]        onu_table_word;
  logic [ONU_RAMS-1:0][ECC_WORD_W-1:0]        onu_ecc_word;
  logic [ONU_RAMS-1:0][LANES-1:0]             onu_flag_corrected;
  logic [ONU_RAMS-1:0][LANES-1:0]             onu_flag_uncorrectable;
  logic [WINDOW_COPIES-1:0][WINDOW_LANES-1:0] window_used;
  logic [WINDOW_COPIES-1:0]                   window_repairs;
  logic [WINDOW_COPIES-1:0][ECC_WORD_W-1:0]   window_ecc_word;
  logic [$clog2(ONU_RAMS*LANES+1)-1:0]        onu_ecc_corrected;
  logic [$clog2(ONU_RAMS*LANES+1)-1:0]        onu_ecc_uncorrectable;
  logic                                       onu_first_valid;
  logic [INSTANCE_W-1:0]                      onu_first_instance;
  logic [ECC_WORD_W-1:0]                      onu_first_word;
  logic [ECC_LANE_W-1:0]                      onu_first_lane;
  logic [2:0]                                 window_ecc_corrected;
  logic [2:0]                                 window_ecc_uncorrectable;
  logic                                       window_first_valid;
  logic [INSTANCE_W-1:0]                      window_first_instance;
  logic [ECC_WORD_W-1:0]                      window_first_word;
  logic [ECC_LANE_W-1:0]                      window_first_lane;

  always_comb begin
    for (int copy = 0; copy < ONU_COPIES; copy++) begin
      onu_used[copy]               = (o_onu_slot_read && !inject_onu) ? '1 : '0;
      onu_table_word[copy]         = i_onu_ram_address[copy];
      onu_ecc_word[copy]           = ECC_WORD_W'(i_onu_ram_address[copy]);
      onu_flag_corrected[copy]     = i_onu_rcorrected[copy];
      onu_flag_uncorrectable[copy] = i_onu_runcorrectable[copy];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      onu_used[ONU_COPIES+port] = (i_fallback_slot_read[port] && !inject_onu) ? '1 : '0;
      onu_table_word[ONU_COPIES+port]         = {PORT_W'(port), i_fallback_ram_address[port]};
      onu_ecc_word[ONU_COPIES+port]           = ECC_WORD_W'(i_fallback_ram_address[port]);
      onu_flag_corrected[ONU_COPIES+port]     = i_fallback_rcorrected[port];
      onu_flag_uncorrectable[ONU_COPIES+port] = i_fallback_runcorrectable[port];
    end
    for (int ram = 0; ram < ONU_RAMS; ram++) begin
      onu_repairs[ram] = (i_onu_read_lanes[ram] != '0);
      if (onu_repairs[ram]) begin
        onu_used[ram] = i_onu_read_lanes[ram];
      end
    end
    for (int copy = 0; copy < WINDOW_COPIES; copy++) begin
      window_repairs[copy]  = (i_window_read_lanes[copy] != '0);
      window_used[copy]     = window_repairs[copy] ? i_window_read_lanes[copy] :
                              (o_window_slot_read && !inject_window) ? '1 : '0;
      window_ecc_word[copy] = ECC_WORD_W'(i_window_ram_address[copy]);
    end
  end

  gdb_regs_table_report #(
      .RAMS          (ONU_RAMS),
      .LANES         (LANES),
      .ADDR_W        (ONU_ADDR_W),
      .FIRST_INSTANCE(INSTANCE_ONU)
  ) u_onu_report (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_used          (onu_used),
      .i_repairs       (onu_repairs),
      .i_word          (onu_table_word),
      .i_ecc_word      (onu_ecc_word),
      .i_corrected     (onu_flag_corrected),
      .i_uncorrectable (onu_flag_uncorrectable),
      .o_corrected     (onu_ecc_corrected),
      .o_uncorrectable (onu_ecc_uncorrectable),
      .o_first_valid   (onu_first_valid),
      .o_first_instance(onu_first_instance),
      .o_first_word    (onu_first_word),
      .o_first_lane    (onu_first_lane),
      .o_repair_request(onu_repair_request),
      .o_repair_word   (onu_repair_word)
  );

  gdb_regs_table_report #(
      .RAMS          (WINDOW_COPIES),
      .LANES         (WINDOW_LANES),
      .ADDR_W        (WINDOW_ADDR_W),
      .FIRST_INSTANCE(INSTANCE_WINDOW)
  ) u_window_report (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_used          (window_used),
      .i_repairs       (window_repairs),
      .i_word          (i_window_ram_address),
      .i_ecc_word      (window_ecc_word),
      .i_corrected     (i_window_rcorrected),
      .i_uncorrectable (i_window_runcorrectable),
      .o_corrected     (window_ecc_corrected),
      .o_uncorrectable (window_ecc_uncorrectable),
      .o_first_valid   (window_first_valid),
      .o_first_instance(window_first_instance),
      .o_first_word    (window_first_word),
      .o_first_lane    (window_first_lane),
      .o_repair_request(window_repair_request),
      .o_repair_word   (window_repair_word)
  );

  // The ONU table's instances come before the window table's.
  assign o_ecc_corrected      = 6'(onu_ecc_corrected) + 6'(window_ecc_corrected);
  assign o_ecc_uncorrectable  = 6'(onu_ecc_uncorrectable) + 6'(window_ecc_uncorrectable);
  assign o_ecc_first_valid    = onu_first_valid || window_first_valid;
  assign o_ecc_first_instance = onu_first_valid ? onu_first_instance : window_first_instance;
  assign o_ecc_first_word     = onu_first_valid ? onu_first_word : window_first_word;
  assign o_ecc_first_lane     = onu_first_valid ? onu_first_lane : window_first_lane;

  // Scrub writes and injections count as they reach the arrays
  assign o_scrub_writes = (onu_scrub_landing_inject ? '0 : 4'($countones(i_onu_landed))) +
                          (window_scrub_landing_inject ? '0 : 4'($countones(i_window_landed)));
  assign o_inject_done = ((i_onu_landed != '0) && onu_scrub_landing_inject) ||
                         ((i_window_landed != '0) && window_scrub_landing_inject);

endmodule
