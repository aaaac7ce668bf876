// =============================================================================
// gdb_regs_ecc.sv : error counters, first error, injection and scrub interval
// =============================================================================

module gdb_regs_ecc
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned NUM_PORTS        = gdb_pkg::NUM_PORTS,
    parameter  int unsigned ALLOCS_PER_PORT  = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned ONUS_PER_PORT    = gdb_pkg::ONUS_PER_PORT,
    parameter  int unsigned GRANTS_PER_LIST  = gdb_pkg::GRANTS_PER_LIST,
    parameter  int unsigned WINDOWS_PER_PORT = gdb_pkg::WINDOWS_PER_PORT,
    localparam int unsigned DATA_W           = gdb_pkg::APB_DATA_W,
    localparam int unsigned TABLE_SOURCES    = NUM_PORTS + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Host
    input  logic           i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t  i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t o_response,

    // Lanes and scrub writes counted by the owner of each group
    input logic [ECC_GROUPS-1:0][ECC_LANES_W-1:0] i_corrected,
    input logic [ECC_GROUPS-1:0][ECC_LANES_W-1:0] i_uncorrectable,
    input logic [ECC_GROUPS-1:0]                  i_first_valid,
    input logic [ECC_GROUPS-1:0][ INSTANCE_W-1:0] i_first_instance,
    input logic [ECC_GROUPS-1:0][ ECC_WORD_W-1:0] i_first_word,
    input logic [ECC_GROUPS-1:0][ ECC_LANE_W-1:0] i_first_lane,
    input logic [ECC_GROUPS-1:0][ECC_LANES_W-1:0] i_scrub_writes,

    // Table group: the SLA columns of each port, the ONU and window tables
    // and the phase table, added to the group's own input
    input logic [TABLE_SOURCES-1:0][TABLE_LANES_W-1:0] i_table_corrected,
    input logic [TABLE_SOURCES-1:0][TABLE_LANES_W-1:0] i_table_uncorrectable,
    input logic [TABLE_SOURCES-1:0][TABLE_LANES_W-1:0] i_table_scrub_writes,
    input logic [ECC_GROUPS-1:0]                  i_inject_done,
    // Only the assertions look at the slot.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                   i_scrub_slot,
    /* verilator lint_on UNUSEDSIGNAL */

    // GLOBAL_IRQ causes, in the cycle of the add
    output logic o_corrected_added,
    output logic o_uncorrectable_added,

    // Injection command
    output logic                  o_inject_valid,
    output logic [INSTANCE_W-1:0] o_inject_instance,
    output logic [ECC_WORD_W-1:0] o_inject_word,
    output logic [ECC_LANE_W-1:0] o_inject_lane,
    output logic [ ECC_BIT_W-1:0] o_inject_first,
    output logic [ ECC_BIT_W-1:0] o_inject_second,
    output logic                  o_inject_two,

    // Scrub interval of the power coordinator
    output logic [DATA_W-1:0] o_scrub_interval,
    output logic              o_scrub_interval_write
);

  localparam int unsigned SUM_W = TABLE_LANES_W + $clog2(ECC_GROUPS + TABLE_SOURCES);
  localparam logic [ECC_COUNT_W-1:0] COUNT_MAX = '1;

  // Stored bits of ECC_TARGET and ECC_INJECT
  localparam logic [DATA_W-1:0] TARGET_MASK = 32'h007F_3FFF;
  localparam logic [DATA_W-1:0] INJECT_MASK = 32'h0001_7F7F;
  localparam int unsigned INJECT_CANCEL = 30;
  localparam int unsigned INJECT_START = 31;
  localparam int unsigned INJECT_TWO = 16;
  localparam int unsigned SECOND_LSB = 8;
  localparam int unsigned LANE_LSB = 12;
  localparam int unsigned INSTANCE_LSB = 16;
  localparam int unsigned FIRST_VALID = 31;

  // Word address fields. The hint address {port, slot, alloc} fills all
  // twelve bits.
  localparam int unsigned PORT_W = gdb_pkg::PORT_W;
  localparam int unsigned ONU_LANES = 4;
  localparam int unsigned ONU_WORD_W = gdb_pkg::ONU_W - $clog2(ONU_LANES);
  localparam int unsigned ONU_WORDS = ONUS_PER_PORT / ONU_LANES;
  localparam int unsigned ONU_ADDR_W = PORT_W + 1 + ONU_WORD_W;
  localparam int unsigned FALLBACK_ADDR_W = 1 + ONU_WORD_W;
  localparam int unsigned WINDOW_ADDR_W = PORT_W + 1 + gdb_pkg::WINDOW_W;
  localparam int unsigned PHASE_ADDR_W = PORT_W + 1 + gdb_pkg::PHASE_W;
  localparam int unsigned TABLE_PORTS = 2 ** PORT_W;

  // Codeword bits of one lane
  function automatic int unsigned code_width(int unsigned data_w);
    return data_w + gdb_secded_pkg::check_width(data_w);
  endfunction

  localparam int unsigned SLA_CODE_W = code_width(SLA_LANE_W);
  localparam int unsigned SIZE_CODE_W = code_width(SIZE_LANE_W);
  localparam int unsigned ONU_CODE_W = code_width(ONU_LANE_W);
  localparam int unsigned WINDOW_CODE_W = code_width(WINDOW_LANE_W);
  localparam int unsigned PHASE_CODE_W = code_width(PHASE_LANE_W);
  localparam int unsigned DEMAND_CODE_W = code_width(DEMAND_LANE_W);
  localparam int unsigned FLIGHT_CODE_W = code_width(FLIGHT_LANE_W);
  localparam int unsigned LINK_CODE_W = code_width(LINK_LANE_W);
  localparam int unsigned KEPT_CODE_W = code_width(KEPT_LANE_W);
  localparam int unsigned HINT_CODE_W = code_width(HINT_LANE_W);
  localparam int unsigned CREDIT_CODE_W = code_width(CREDIT_LANE_W);
  localparam int unsigned ESTIMATE_CODE_W = code_width(ESTIMATE_LANE_W);
  localparam int unsigned WORK_CODE_W = code_width(WORK_LANE_W);
  localparam int unsigned LIST_FIRST_CODE_W = code_width(LIST_FIRST_LANE_W);
  localparam int unsigned LIST_SECOND_CODE_W = code_width(LIST_SECOND_LANE_W);
  localparam int unsigned COUNTERS_CODE_W = code_width(COUNTERS_LANE_W);

  // RAMs that this build holds in flops, by the wrappers' rule on data bits.
  // The fallback copies are macros at every size.
  localparam int unsigned TABLE_BANKS = NUM_PORTS * 2;
  localparam bit SLA_IN_FLOPS = ALLOCS_PER_PORT * SLA_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit SIZE_IN_FLOPS = ALLOCS_PER_PORT * SIZE_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit ONU_IN_FLOPS =
      TABLE_BANKS * ONU_WORDS * ONU_LANES * ONU_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit WINDOW_IN_FLOPS =
      TABLE_BANKS * WINDOWS_PER_PORT * 2 * WINDOW_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit PHASE_IN_FLOPS =
      TABLE_BANKS * (2 ** gdb_pkg::PHASE_W) * PHASE_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit DEMAND_IN_FLOPS = ALLOCS_PER_PORT * DEMAND_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit FLIGHT_IN_FLOPS = ALLOCS_PER_PORT * FLIGHT_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit LINK_IN_FLOPS = ALLOCS_PER_PORT * LINK_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit KEPT_IN_FLOPS = ALLOCS_PER_PORT * KEPT_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit HINT_IN_FLOPS = TABLE_BANKS * ALLOCS_PER_PORT * HINT_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit CREDIT_IN_FLOPS = ALLOCS_PER_PORT * CREDIT_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit ESTIMATE_IN_FLOPS = ALLOCS_PER_PORT * ESTIMATE_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit WORK_IN_FLOPS = GRANTS_PER_LIST * 2 * WORK_LANE_W <= RAM_FLOP_MAX_BITS;
  localparam bit LIST_IN_FLOPS =
      GRANTS_PER_LIST * (LIST_FIRST_LANE_W + LIST_SECOND_LANE_W) <= RAM_FLOP_MAX_BITS;
  localparam bit COUNTERS_IN_FLOPS = ONUS_PER_PORT * COUNTERS_LANE_W <= RAM_FLOP_MAX_BITS;

  // Group priority for ECC_FIRST. The instance ranges of the groups ascend
  // in this order, so the first valid group holds the lowest instance.
  localparam int unsigned FIRST_ORDER[ECC_GROUPS] = '{
      ECC_GROUP_TABLES,
      ECC_GROUP_OCCUPANCY,
      ECC_GROUP_CREDIT,
      ECC_GROUP_ESTIMATE,
      ECC_GROUP_WORK,
      ECC_GROUP_LISTS,
      ECC_GROUP_SUPERVISOR
  };

  // Host side
  logic                                         access;
  logic                                         writing;
  logic      [            5:0]                  word_index;
  logic      [     DATA_W-1:0]                  byte_mask;
  logic      [     DATA_W-1:0]                  write_bits;
  logic                                         interval_write;
  logic                                         clear;
  logic                                         target_write;
  logic                                         inject_write;
  logic                                         cancel_write;
  logic                                         cancel;
  logic                                         start;
  logic                                         busy;
  logic                                         refused;
  logic                                         accept;
  logic      [     DATA_W-1:0]                  inject_image;
  logic      [     DATA_W-1:0]                  rdata;

  // Registers
  logic      [     DATA_W-1:0]                  interval_r;
  logic      [     DATA_W-1:0]                  target_r;
  logic      [     DATA_W-1:0]                  inject_r;
  logic                                         pending_r;
  logic      [ECC_COUNT_W-1:0]                  corrected_count_r    [ECC_GROUPS];
  logic      [ECC_COUNT_W-1:0]                  uncorrectable_count_r[ECC_GROUPS];
  logic      [ECC_COUNT_W-1:0]                  scrub_count_r;
  logic                                         first_valid_r;
  logic      [ INSTANCE_W-1:0]                  first_instance_r;
  logic      [ ECC_WORD_W-1:0]                  first_word_r;
  logic      [ ECC_LANE_W-1:0]                  first_lane_r;

  // Reports of the last cycle
  logic      [ ECC_GROUPS-1:0][ECC_LANES_W-1:0] corrected_r;
  logic      [ ECC_GROUPS-1:0][ECC_LANES_W-1:0] uncorrectable_r;
  logic      [ ECC_GROUPS-1:0]                  report_valid_r;
  logic      [ ECC_GROUPS-1:0][ INSTANCE_W-1:0] report_instance_r;
  logic      [ ECC_GROUPS-1:0][ ECC_WORD_W-1:0] report_word_r;
  logic      [ ECC_GROUPS-1:0][ ECC_LANE_W-1:0] report_lane_r;
  logic      [ ECC_GROUPS-1:0][ECC_LANES_W-1:0] scrub_writes_r;
  logic      [TABLE_SOURCES-1:0][TABLE_LANES_W-1:0] table_corrected_r;
  logic      [TABLE_SOURCES-1:0][TABLE_LANES_W-1:0] table_uncorrectable_r;
  logic      [TABLE_SOURCES-1:0][TABLE_LANES_W-1:0] table_scrub_writes_r;

  // Adds
  logic      [      SUM_W-1:0]                  scrub_sum;
  logic      [ ECC_GROUPS-1:0][     SUM_W-1:0] corrected_sum;
  logic      [ ECC_GROUPS-1:0][     SUM_W-1:0] uncorrectable_sum;
  logic                                         first_found;
  logic      [ INSTANCE_W-1:0]                  first_instance;
  logic      [ ECC_WORD_W-1:0]                  first_word;
  logic      [ ECC_LANE_W-1:0]                  first_lane;

  // Injection target
  ram_kind_e                                    target_kind;
  logic      [     PORT_W-1:0]                  target_port;
  logic      [ INSTANCE_W-1:0]                  target_instance;
  logic      [ ECC_WORD_W-1:0]                  target_word;
  logic      [ ECC_LANE_W-1:0]                  target_lane;
  logic                                         target_exists;
  logic                                         word_ok;
  logic      [            2:0]                  lanes;
  logic      [    ECC_BIT_W:0]                  code_bits;
  logic                                         in_flops;
  logic      [  ECC_BIT_W-1:0]                  first_bit;
  logic      [  ECC_BIT_W-1:0]                  second_bit;
  logic                                         two_bits;
  logic                                         command_ok;

  // ===========================================================================
  // Host access
  // ===========================================================================

  assign access = i_request_valid && (region_e'(i_request.region) == REGION_ECC);
  assign writing = access && i_request.write;
  assign word_index = i_request.index[5:0];
  assign byte_mask = {
    {8{i_request.strobe[3]}},
    {8{i_request.strobe[2]}},
    {8{i_request.strobe[1]}},
    {8{i_request.strobe[0]}}
  };
  assign write_bits = i_request.wdata & byte_mask;

  assign interval_write = writing && (word_index == GLOBAL_SCRUB_INTERVAL) && (|i_request.strobe);
  assign clear = writing && (word_index == GLOBAL_ECC_CLEAR) && write_bits[0];
  assign target_write = writing && (word_index == GLOBAL_ECC_TARGET);
  assign inject_write = writing && (word_index == GLOBAL_ECC_INJECT);

  // A write with bit 30 set stores and starts nothing, and ends the command
  // if one is pending. Any other write while a command is pending is refused.
  assign inject_image = ((inject_r & ~byte_mask) | write_bits) & INJECT_MASK;
  assign cancel_write = inject_write && write_bits[INJECT_CANCEL];
  assign cancel = cancel_write && pending_r;
  assign start = inject_write && !cancel_write && !pending_r && write_bits[INJECT_START];
  assign busy = (target_write || inject_write) && pending_r && !cancel;
  assign refused = start && !command_ok;
  assign accept = start && command_ok;

  always_comb begin
    rdata = '0;
    case (word_index)
      GLOBAL_SCRUB_INTERVAL: rdata = interval_r;
      GLOBAL_ECC_FIRST: begin
        rdata[ECC_WORD_W-1:0]           = first_word_r;
        rdata[LANE_LSB+:ECC_LANE_W]     = first_lane_r;
        rdata[INSTANCE_LSB+:INSTANCE_W] = first_instance_r;
        rdata[FIRST_VALID]              = first_valid_r;
      end
      GLOBAL_SCRUB_WRITES:   rdata = 32'(scrub_count_r);
      GLOBAL_ECC_TARGET:     rdata = target_r;
      GLOBAL_ECC_INJECT: begin
        rdata               = inject_r;
        rdata[INJECT_START] = pending_r;
      end
      default: begin
        for (int group = 0; group < ECC_GROUPS; group++) begin
          if (32'(word_index[2:0]) == group) begin
            rdata = {uncorrectable_count_r[group], corrected_count_r[group]};
          end
        end
      end
    endcase
  end

  always_comb begin
    o_response = '0;
    if (access) begin
      o_response.done  = 1'b1;
      o_response.error = busy || refused;
      o_response.rdata = i_request.write ? '0 : rdata;
    end
  end

  // ===========================================================================
  // Scrub interval, target and command
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_r <= SCRUB_INTERVAL_RESET;
      target_r   <= '0;
      inject_r   <= '0;
      pending_r  <= 1'b0;
    end else begin
      if (interval_write) begin
        interval_r <= (interval_r & ~byte_mask) | write_bits;
      end
      if (target_write && !pending_r) begin
        target_r <= ((target_r & ~byte_mask) | write_bits) & TARGET_MASK;
      end
      if (inject_write && !cancel_write && !pending_r && !refused) begin
        inject_r <= inject_image;
      end
      if (accept) begin
        pending_r <= 1'b1;
      end else if (cancel || (|i_inject_done)) begin
        pending_r <= 1'b0;
      end
    end
  end

  assign o_scrub_interval       = interval_r;
  assign o_scrub_interval_write = interval_write;

  assign o_inject_valid         = pending_r;
  assign o_inject_instance      = target_instance;
  assign o_inject_word          = target_word;
  assign o_inject_lane          = target_lane;
  assign o_inject_first         = inject_r[ECC_BIT_W-1:0];
  assign o_inject_second        = inject_r[SECOND_LSB+:ECC_BIT_W];
  assign o_inject_two           = inject_r[INJECT_TWO];

  // ===========================================================================
  // Injection checks
  // ===========================================================================

  assign target_word            = target_r[ECC_WORD_W-1:0];
  assign target_lane            = target_r[LANE_LSB+:ECC_LANE_W];
  assign target_instance        = target_r[INSTANCE_LSB+:INSTANCE_W];
  assign first_bit              = inject_image[ECC_BIT_W-1:0];
  assign second_bit             = inject_image[SECOND_LSB+:ECC_BIT_W];
  assign two_bits               = inject_image[INJECT_TWO];

  // RAM kind and port of the named instance
  always_comb begin
    logic [INSTANCE_W-1:0] column;
    target_kind = KIND_NONE;
    target_port = '0;
    column      = '0;
    if (target_instance < INSTANCE_W'(RAM_ONU_COPY0)) begin
      for (int port = 1; port < TABLE_PORTS; port++) begin
        if (target_instance >= INSTANCE_W'(SLA_PORT_INSTANCES * port)) begin
          target_port = PORT_W'(port);
        end
      end
      column = target_instance - INSTANCE_W'(SLA_PORT_INSTANCES) * INSTANCE_W'(target_port);
      if (column >= INSTANCE_W'(SLA_BANK_INSTANCES)) begin
        column = column - INSTANCE_W'(SLA_BANK_INSTANCES);
      end
      target_kind = (column == INSTANCE_W'(SLA_SIZE_COLUMN)) ? KIND_SIZE : KIND_SLA;
    end else if (target_instance <= INSTANCE_W'(RAM_ONU_SHARED)) begin
      target_kind = KIND_ONU;
    end else if (target_instance < INSTANCE_W'(RAM_WINDOW_COPY0)) begin
      target_kind = KIND_FALLBACK;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_FALLBACK));
    end else if (target_instance <= INSTANCE_W'(RAM_WINDOW_COPY1)) begin
      target_kind = KIND_WINDOW;
    end else if (target_instance == INSTANCE_W'(RAM_PHASE)) begin
      target_kind = KIND_PHASE;
    end else if (target_instance < INSTANCE_W'(RAM_FLIGHT)) begin
      target_kind = KIND_DEMAND;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_DEMAND));
    end else if (target_instance < INSTANCE_W'(RAM_LINK)) begin
      target_kind = KIND_FLIGHT;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_FLIGHT));
    end else if (target_instance < INSTANCE_W'(RAM_KEPT)) begin
      target_kind = KIND_LINK;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_LINK));
    end else if (target_instance < INSTANCE_W'(RAM_HINT)) begin
      target_kind = KIND_KEPT;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_KEPT));
    end else if (target_instance < INSTANCE_W'(RAM_CREDIT)) begin
      target_kind = KIND_HINT;
    end else if (target_instance < INSTANCE_W'(RAM_ESTIMATE)) begin
      target_kind = KIND_CREDIT;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_CREDIT));
    end else if (target_instance < INSTANCE_W'(RAM_WORK)) begin
      target_kind = KIND_ESTIMATE;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_ESTIMATE));
    end else if (target_instance < INSTANCE_W'(RAM_LIST)) begin
      target_kind = KIND_WORK;
    end else if (target_instance < INSTANCE_W'(RAM_COUNTERS)) begin
      target_kind = KIND_LIST;
      target_port = PORT_W'((target_instance - INSTANCE_W'(RAM_LIST)) >> 1);
    end else if (target_instance < INSTANCE_W'(RAM_INSTANCES)) begin
      target_kind = KIND_COUNTERS;
      target_port = PORT_W'(target_instance - INSTANCE_W'(RAM_COUNTERS));
    end
  end

  assign target_exists = (target_kind != KIND_NONE) && (32'(target_port) < NUM_PORTS);

  // Word address, lanes, codeword width and storage of the named RAM
  always_comb begin
    logic [ECC_WORD_W-1:0] word;
    logic [PORT_W-1:0] field_port;
    word       = target_word;
    field_port = '0;
    word_ok    = 1'b0;
    lanes      = 3'd1;
    code_bits  = '0;
    in_flops   = 1'b0;
    case (target_kind)
      KIND_SLA: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(SLA_CODE_W);
        in_flops  = SLA_IN_FLOPS;
      end
      KIND_SIZE: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(SIZE_CODE_W);
        in_flops  = SIZE_IN_FLOPS;
      end
      KIND_ONU: begin
        field_port = word[ONU_WORD_W+1+:PORT_W];
        word_ok    = ((word >> ONU_ADDR_W) == '0) && (32'(field_port) < NUM_PORTS) &&
                     (32'(word[ONU_WORD_W-1:0]) < ONU_WORDS);
        lanes = 3'(ONU_LANES);
        code_bits = (ECC_BIT_W + 1)'(ONU_CODE_W);
        in_flops = ONU_IN_FLOPS;
      end
      KIND_FALLBACK: begin
        word_ok   = ((word >> FALLBACK_ADDR_W) == '0) && (32'(word[ONU_WORD_W-1:0]) < ONU_WORDS);
        lanes     = 3'(ONU_LANES);
        code_bits = (ECC_BIT_W + 1)'(ONU_CODE_W);
      end
      KIND_WINDOW: begin
        field_port = word[gdb_pkg::WINDOW_W+1+:PORT_W];
        word_ok    = ((word >> WINDOW_ADDR_W) == '0) && (32'(field_port) < NUM_PORTS) &&
                     (32'(word[gdb_pkg::WINDOW_W-1:0]) < WINDOWS_PER_PORT);
        lanes = 3'd2;
        code_bits = (ECC_BIT_W + 1)'(WINDOW_CODE_W);
        in_flops = WINDOW_IN_FLOPS;
      end
      KIND_PHASE: begin
        field_port = word[gdb_pkg::PHASE_W+1+:PORT_W];
        word_ok    = ((word >> PHASE_ADDR_W) == '0) && (32'(field_port) < NUM_PORTS);
        code_bits  = (ECC_BIT_W + 1)'(PHASE_CODE_W);
        in_flops   = PHASE_IN_FLOPS;
      end
      KIND_DEMAND: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(DEMAND_CODE_W);
        in_flops  = DEMAND_IN_FLOPS;
      end
      KIND_FLIGHT: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(FLIGHT_CODE_W);
        in_flops  = FLIGHT_IN_FLOPS;
      end
      KIND_LINK: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(LINK_CODE_W);
        in_flops  = LINK_IN_FLOPS;
      end
      KIND_KEPT: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(KEPT_CODE_W);
        in_flops  = KEPT_IN_FLOPS;
      end
      KIND_HINT: begin
        field_port = word[gdb_pkg::ALLOC_W+1+:PORT_W];
        word_ok    = (32'(field_port) < NUM_PORTS) &&
                     (32'(word[gdb_pkg::ALLOC_W-1:0]) < ALLOCS_PER_PORT);
        code_bits = (ECC_BIT_W + 1)'(HINT_CODE_W);
        in_flops = HINT_IN_FLOPS;
      end
      KIND_CREDIT: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(CREDIT_CODE_W);
        in_flops  = CREDIT_IN_FLOPS;
      end
      KIND_ESTIMATE: begin
        word_ok   = 32'(word) < ALLOCS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(ESTIMATE_CODE_W);
        in_flops  = ESTIMATE_IN_FLOPS;
      end
      KIND_WORK: begin
        word_ok   = 32'(word) < GRANTS_PER_LIST;
        lanes     = 3'd2;
        code_bits = (ECC_BIT_W + 1)'(WORK_CODE_W);
        in_flops  = WORK_IN_FLOPS;
      end
      KIND_LIST: begin
        word_ok = 32'(word) < GRANTS_PER_LIST;
        lanes = 3'd2;
        code_bits = (target_lane == '0) ? (ECC_BIT_W + 1)'(LIST_FIRST_CODE_W) :
            (ECC_BIT_W + 1)'(LIST_SECOND_CODE_W);
        in_flops = LIST_IN_FLOPS;
      end
      KIND_COUNTERS: begin
        word_ok   = 32'(word) < ONUS_PER_PORT;
        code_bits = (ECC_BIT_W + 1)'(COUNTERS_CODE_W);
        in_flops  = COUNTERS_IN_FLOPS;
      end
      default: ;
    endcase
  end

  // The second position is checked only when it is flipped.
  assign command_ok = target_exists && word_ok && (3'(target_lane) < lanes) && !in_flops &&
                      ((ECC_BIT_W + 1)'(first_bit) < code_bits) &&
                      (!two_bits || (((ECC_BIT_W + 1)'(second_bit) < code_bits) &&
                                     (second_bit != first_bit)));

  // ===========================================================================
  // Error and scrub write counts
  // ===========================================================================

  // The owners report in the cycle in which the corrected data leave their
  // wrappers, and the counts are added at the end of the next cycle. The
  // sources of the table group are added after the register, because they
  // come late in their cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corrected_r           <= '0;
      uncorrectable_r       <= '0;
      report_valid_r        <= '0;
      report_instance_r     <= '0;
      report_word_r         <= '0;
      report_lane_r         <= '0;
      scrub_writes_r        <= '0;
      table_corrected_r     <= '0;
      table_uncorrectable_r <= '0;
      table_scrub_writes_r  <= '0;
    end else begin
      corrected_r           <= i_corrected;
      uncorrectable_r       <= i_uncorrectable;
      report_valid_r        <= i_first_valid;
      scrub_writes_r        <= i_scrub_writes;
      table_corrected_r     <= i_table_corrected;
      table_uncorrectable_r <= i_table_uncorrectable;
      table_scrub_writes_r  <= i_table_scrub_writes;
      for (int group = 0; group < ECC_GROUPS; group++) begin
        if (i_first_valid[group]) begin
          report_instance_r[group] <= i_first_instance[group];
          report_word_r[group]     <= i_first_word[group];
          report_lane_r[group]     <= i_first_lane[group];
        end
      end
    end
  end

  function automatic logic [ECC_COUNT_W-1:0] add_saturating(logic [ECC_COUNT_W-1:0] count,
                                                            logic [SUM_W-1:0] add, logic restart);
    logic [ECC_COUNT_W:0] sum;
    sum = (restart ? '0 : {1'b0, count}) + (ECC_COUNT_W + 1)'(add);
    return sum[ECC_COUNT_W] ? COUNT_MAX : sum[ECC_COUNT_W-1:0];
  endfunction

  always_comb begin
    scrub_sum = '0;
    for (int group = 0; group < ECC_GROUPS; group++) begin
      scrub_sum                = scrub_sum + SUM_W'(scrub_writes_r[group]);
      corrected_sum[group]     = SUM_W'(corrected_r[group]);
      uncorrectable_sum[group] = SUM_W'(uncorrectable_r[group]);
    end
    for (int source = 0; source < TABLE_SOURCES; source++) begin
      scrub_sum = scrub_sum + SUM_W'(table_scrub_writes_r[source]);
      corrected_sum[ECC_GROUP_TABLES] += SUM_W'(table_corrected_r[source]);
      uncorrectable_sum[ECC_GROUP_TABLES] += SUM_W'(table_uncorrectable_r[source]);
    end
  end

  // A clear empties the counters at the end of its cycle, and the adds of
  // that cycle count after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int group = 0; group < ECC_GROUPS; group++) begin
        corrected_count_r[group]     <= '0;
        uncorrectable_count_r[group] <= '0;
      end
      scrub_count_r <= '0;
    end else begin
      for (int group = 0; group < ECC_GROUPS; group++) begin
        corrected_count_r[group] <= add_saturating(
            corrected_count_r[group], corrected_sum[group], clear
        );
        uncorrectable_count_r[group] <= add_saturating(
            uncorrectable_count_r[group], uncorrectable_sum[group], clear
        );
      end
      scrub_count_r <= add_saturating(scrub_count_r, scrub_sum, clear);
    end
  end

  assign o_corrected_added     = (|corrected_r) || (|table_corrected_r);
  assign o_uncorrectable_added = (|uncorrectable_r) || (|table_uncorrectable_r);

  // ===========================================================================
  // First uncorrectable lane
  // ===========================================================================

  always_comb begin
    first_found    = 1'b0;
    first_instance = '0;
    first_word     = '0;
    first_lane     = '0;
    for (int rank = 0; rank < ECC_GROUPS; rank++) begin
      if (!first_found && report_valid_r[FIRST_ORDER[rank]]) begin
        first_found    = 1'b1;
        first_instance = report_instance_r[FIRST_ORDER[rank]];
        first_word     = report_word_r[FIRST_ORDER[rank]];
        first_lane     = report_lane_r[FIRST_ORDER[rank]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r    <= 1'b0;
      first_instance_r <= '0;
      first_word_r     <= '0;
      first_lane_r     <= '0;
    end else if (first_found && (clear || !first_valid_r)) begin
      first_valid_r    <= 1'b1;
      first_instance_r <= first_instance;
      first_word_r     <= first_word;
      first_lane_r     <= first_lane;
    end else if (clear) begin
      first_valid_r    <= 1'b0;
      first_instance_r <= '0;
      first_word_r     <= '0;
      first_lane_r     <= '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Injection and scrub writes reach the arrays by the last cycle of a slot.
  a_done_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_inject_done) |-> i_scrub_slot)
  else $error("gdb_regs_ecc: injection done outside a scrub slot");

  a_scrub_writes_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_scrub_writes) |-> i_scrub_slot)
  else $error("gdb_regs_ecc: scrub write outside a scrub slot");

  // A write taken in the cycle of a cancel can reach its array one cycle
  // later.
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_inject_done) |-> pending_r || $past(
      pending_r
  ))
  else $error("gdb_regs_ecc: injection done without a command");

  a_command_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && $past(
      pending_r
  ) |-> $stable(
      target_r
  ) && $stable(
      inject_r
  ))
  else $error("gdb_regs_ecc: injection command changed while pending");

  for (genvar group = 0; group < ECC_GROUPS; group++) begin : g_assert
    a_done_by_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_inject_done[group] |->
            (32'(target_instance) >= GROUP_FIRST_INSTANCE[group]) &&
            (32'(target_instance) <= GROUP_LAST_INSTANCE[group]))
    else $error("gdb_regs_ecc: injection done by group %0d, which does not own it", group);

    a_first_in_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_first_valid[group] |->
            (32'(i_first_instance[group]) >= GROUP_FIRST_INSTANCE[group]) &&
            (32'(i_first_instance[group]) <= GROUP_LAST_INSTANCE[group]))
    else $error("gdb_regs_ecc: first error of group %0d names another group's RAM", group);

    a_first_with_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_first_valid[group] == ((i_uncorrectable[group] != '0) ||
                                 ((group == ECC_GROUP_TABLES) && (i_table_uncorrectable != '0))))
    else $error("gdb_regs_ecc: first error and uncorrectable count of group %0d disagree", group);
  end
`endif

endmodule
