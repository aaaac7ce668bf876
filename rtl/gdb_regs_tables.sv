// =============================================================================
// gdb_regs_tables.sv : one port's SLA banks, bank swap and copy
// =============================================================================

module gdb_regs_tables
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned SWEEP_W         = 9,
    parameter  int unsigned PORT            = 0,
    localparam int unsigned ALLOC_W         = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned SLA_COLUMNS     = gdb_pkg::SLA_COLUMNS,
    localparam int unsigned CE_W            = 16,
    localparam int unsigned INSTANCES       = 2 * (SLA_COLUMNS + 1),
    localparam int unsigned COUNT_W         = $clog2(INSTANCES + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_sweep,
    input logic [SWEEP_W-1:0] i_sweep_address,
    input logic               i_active_sleep,
    input logic               i_shadow_sleep,

    // Host
    input  logic           i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t  i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t o_response,
    input  logic           i_commit_busy,

    // Commit walk over the shadow bank
    input  logic                      i_walk_active,
    input  logic                      i_walk_sla_read,
    input  logic [       ALLOC_W-1:0] i_walk_sla_alloc,
    output logic [SLA_COLUMNS*32-1:0] o_walk_sla_data,
    output logic                      o_walk_sla_bad,
    input  logic                      i_walk_ce_write,
    input  logic [       ALLOC_W-1:0] i_walk_ce_alloc,
    input  logic [          CE_W-1:0] i_walk_ce_data,

    // Swap and background copy
    input  logic i_swap,
    input  logic i_copy_start,
    input  logic i_store_copy_running,
    output logic o_copy_waiting,
    output logic o_copy_running,
    output logic o_copy_busy,
    output logic o_copy_done,
    output logic o_active_bank,

    // Configuration copy words, one SLA entry per cycle
    output logic                        o_sla_copy_valid,
    output logic [         ALLOC_W-1:0] o_sla_copy_alloc,
    output logic                        o_sla_copy_enable,
    output logic [  gdb_pkg::ONU_W-1:0] o_sla_copy_onu,
    output logic                        o_sla_copy_reporting,

    // Datapath reads of the active bank, data one cycle later
    input  logic                              i_sla_read,
    input  logic                [ALLOC_W-1:0] i_sla_alloc,
    output gdb_pkg::sla_entry_t               o_sla_data,
    output logic                              o_sla_bad,

    // Scrub slot and injection
    input  logic                  i_scrub_first,
    input  logic                  i_inject_valid,
    input  logic [INSTANCE_W-1:0] i_inject_instance,
    input  logic [ECC_WORD_W-1:0] i_inject_word,
    input  logic [ECC_LANE_W-1:0] i_inject_lane,
    input  logic [ ECC_BIT_W-1:0] i_inject_first,
    input  logic [ ECC_BIT_W-1:0] i_inject_second,
    input  logic                  i_inject_two,
    output logic                  o_inject_done,

    // Counted lanes and scrub writes of this port's instances
    output logic [   COUNT_W-1:0] o_ecc_corrected,
    output logic [   COUNT_W-1:0] o_ecc_uncorrectable,
    output logic                  o_ecc_first_valid,
    output logic [INSTANCE_W-1:0] o_ecc_first_instance,
    output logic [ECC_WORD_W-1:0] o_ecc_first_word,
    output logic [   COUNT_W-1:0] o_scrub_writes
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COLUMNS = SLA_COLUMNS + 1;
  localparam int unsigned CE_COLUMN = SLA_COLUMNS;
  localparam int unsigned SLA_CODE_W = 32 + gdb_secded_pkg::check_width(32);
  localparam int unsigned FIRST_INSTANCE = PORT * INSTANCES;

  // RAM data outputs, the size column in the low bits of its word
  logic [          31:0] rdata                    [BANKS] [COLUMNS];
  logic [SLA_CODE_W-1:0] rcode                    [BANKS] [COLUMNS];
  logic                  runcorrectable           [BANKS] [COLUMNS];
  logic [    CE_W-1:0]   ce_rdata                 [BANKS];
  logic [          31:0] sla_rdata                [BANKS] [SLA_COLUMNS];

  // Bank state
  logic                bank_r;
  logic                sla_bank_r;
  logic                host_bank_r;

  // Copy
  logic                copy_sla_pending_r;
  logic [ ALLOC_W-1:0] copy_sla_address_r;
  logic                copy_sla_write_r;
  logic [ ALLOC_W-1:0] copy_sla_write_address_r;
  logic                copy_sla_read;
  logic                copy_queued_r;
  logic                copy_running;
  logic                copy_busy;
  logic                copy_busy_r;

  // Host
  logic                host_table;
  logic                host_write;
  logic                host_read_issue;
  logic                host_read_pending_r;
  logic                host_refused;
  logic [        31:0] host_wdata;
  logic [        31:0] host_rdata;
  logic                host_rbad;

  // Error report of each ram, bank-major
  logic [INSTANCES-1:0] counted_corrected;
  logic [INSTANCES-1:0] counted_uncorrectable;
  logic [ALLOC_W-1:0]   counted_address          [INSTANCES];
  logic [INSTANCES-1:0] scrub_written;
  logic [INSTANCES-1:0] inject_written;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_data
    for (genvar column = 0; column < SLA_COLUMNS; column++) begin : g_column
      assign sla_rdata[bank][column] = rdata[bank][column];
    end
    assign ce_rdata[bank] = rdata[bank][CE_COLUMN][CE_W-1:0];
  end

  // ===========================================================================
  // Bank select
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= 1'b0;
    end else if (i_swap) begin
      bank_r <= !bank_r;
    end
  end

  assign o_active_bank = bank_r;

  // Each reader keeps the bank it read, so a read in the swap cycle returns
  // the old bank.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sla_bank_r  <= 1'b0;
      host_bank_r <= 1'b0;
    end else begin
      if (i_sla_read) begin
        sla_bank_r <= bank_r;
      end
      if (host_read_issue) begin
        host_bank_r <= !bank_r;
      end
    end
  end

  // ===========================================================================
  // Host access to the shadow bank
  // ===========================================================================

  assign host_table = i_request_valid && (region_e'(i_request.region) == REGION_SLA);

  always_comb begin
    host_wdata = i_request.wdata;
    for (int column = 0; column < SLA_COLUMNS; column++) begin
      if (i_request.word == 3'(column)) begin
        host_wdata = i_request.wdata & SLA_MASK[column];
      end
    end
  end

  // Reads wait while the walk or copy owns the shadow bank. Writes are
  // refused for the whole commit instead, so the host never stalls on them.
  assign host_refused = host_table && i_request.write && i_commit_busy;
  assign host_write = host_table && i_request.write && !i_commit_busy && !i_sweep;
  assign host_read_issue = host_table && !i_request.write && !host_read_pending_r &&
                           !i_walk_active && !copy_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_read_pending_r <= 1'b0;
    end else begin
      host_read_pending_r <= host_read_issue;
    end
  end

  always_comb begin
    host_rdata = '0;
    host_rbad  = 1'b0;
    for (int column = 0; column < SLA_COLUMNS; column++) begin
      if (i_request.word == 3'(column)) begin
        host_rdata = sla_rdata[host_bank_r][column];
        host_rbad  = runcorrectable[host_bank_r][column];
      end
    end
  end

  // An uncorrectable word ends the read with an error and reads as 0.
  always_comb begin
    o_response = '0;
    if (host_refused) begin
      o_response.done    = 1'b1;
      o_response.error   = 1'b1;
      o_response.refused = 1'b1;
    end else if (host_write) begin
      o_response.done = 1'b1;
    end else if (host_table && host_read_pending_r) begin
      o_response.done  = 1'b1;
      o_response.error = host_rbad;
      o_response.rdata = host_rbad ? '0 : host_rdata;
    end
  end

  // ===========================================================================
  // Background copy of the new active bank into the new shadow bank
  // ===========================================================================

  // The SLA table copies in cycles in which the credit engine does not read
  // the port. The ONU and window tables copy in the shared RAMs.
  assign copy_sla_read = copy_sla_pending_r && !i_sla_read;
  assign copy_running = copy_sla_pending_r || copy_sla_write_r || i_store_copy_running;
  assign copy_busy = copy_queued_r || copy_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_queued_r            <= 1'b0;
      copy_sla_pending_r       <= 1'b0;
      copy_sla_address_r       <= '0;
      copy_sla_write_r         <= 1'b0;
      copy_sla_write_address_r <= '0;
      copy_busy_r              <= 1'b0;
    end else begin
      copy_busy_r      <= copy_busy;
      copy_sla_write_r <= copy_sla_read;
      if (copy_sla_read) begin
        copy_sla_write_address_r <= copy_sla_address_r;
      end

      // Ports take the copy streams in turn, so a swapped port waits for its start.
      if (i_swap) begin
        copy_queued_r <= 1'b1;
      end else if (i_copy_start) begin
        copy_queued_r <= 1'b0;
      end

      if (i_copy_start) begin
        copy_sla_pending_r <= 1'b1;
        copy_sla_address_r <= '0;
      end else if (copy_sla_read) begin
        copy_sla_address_r <= copy_sla_address_r + 1'b1;
        if (32'(copy_sla_address_r) == ALLOCS_PER_PORT - 1) begin
          copy_sla_pending_r <= 1'b0;
        end
      end
    end
  end

  assign o_copy_waiting = copy_queued_r;
  assign o_copy_running = copy_running;
  assign o_copy_busy    = copy_busy;
  assign o_copy_done    = copy_busy_r && !copy_busy;

  // ===========================================================================
  // Configuration copy words
  // ===========================================================================

  // Only the fields that the receivers copy are read.
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_pkg::sla_entry_t copy_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // A copy write cycle holds the active bank's entry read in the cycle before.
  always_comb begin
    copy_entry = gdb_pkg::sla_entry_t'({
      ce_rdata[bank_r],
      sla_rdata[bank_r][4][15:0],
      sla_rdata[bank_r][3],
      sla_rdata[bank_r][2],
      sla_rdata[bank_r][1],
      sla_rdata[bank_r][0]
    });
  end

  // A word 0 that reads uncorrectable sends the entry disabled, so that no
  // receiver takes an ONU or reporting flag from a bad word.
  assign o_sla_copy_valid = copy_sla_write_r;
  assign o_sla_copy_alloc = copy_sla_write_address_r;
  assign o_sla_copy_enable = copy_entry.enable && !runcorrectable[bank_r][0];
  assign o_sla_copy_onu = runcorrectable[bank_r][0] ? '0 : copy_entry.onu;
  assign o_sla_copy_reporting = copy_entry.reporting && !runcorrectable[bank_r][0];

  // ===========================================================================
  // Injection command
  // ===========================================================================

  logic [INSTANCES-1:0] inject_here;

  for (genvar ram = 0; ram < INSTANCES; ram++) begin : g_inject
    localparam int unsigned CODE_W = (ram % COLUMNS == CE_COLUMN) ?
                                     CE_W + gdb_secded_pkg::check_width(CE_W) : SLA_CODE_W;

    assign inject_here[ram] = i_inject_valid &&
        (32'(i_inject_instance) == FIRST_INSTANCE + ram) &&
        (32'(i_inject_word) < ALLOCS_PER_PORT) && (i_inject_lane == '0) &&
        (32'(i_inject_first) < CODE_W) &&
        (!i_inject_two || ((32'(i_inject_second) < CODE_W) && (i_inject_second != i_inject_first)));
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic active;
    logic sleep;
    logic sweep_sla;

    assign active = (bank_r == 1'(bank));
    assign sleep = active ? i_active_sleep : i_shadow_sleep;
    assign sweep_sla = i_sweep && (32'(i_sweep_address) < ALLOCS_PER_PORT);

    // SLA columns, then the circuit-emulation size column, which only the
    // walk and the copy write
    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      localparam int unsigned RAM = bank * COLUMNS + column;
      localparam bit IS_CE = (column == CE_COLUMN);
      localparam int unsigned WIDTH = IS_CE ? CE_W : 32;
      localparam int unsigned CODE_W = WIDTH + gdb_secded_pkg::check_width(WIDTH);

      logic               access;
      logic               access_write;
      logic [ALLOC_W-1:0] access_address;
      logic [  WIDTH-1:0] access_wdata;
      logic               access_raw;
      logic               access_counted;
      logic               enable;
      logic               write;
      logic [ALLOC_W-1:0] address;
      logic [  WIDTH-1:0] wdata;
      logic               write_raw;
      logic [ CODE_W-1:0] write_code;
      logic [  WIDTH-1:0] read_data;
      logic [ CODE_W-1:0] read_code;
      logic               read_corrected;
      logic               read_uncorrectable;

      // Scrub pipeline: read in s, data in s + 1, write in s + 3
      logic [ALLOC_W-1:0] scrub_address_r;
      logic               scrub_read;
      logic               inject_read;
      logic               scrub_data_r;
      logic               scrub_inject_r;
      logic [        2:1] scrub_stage_r;
      logic               scrub_fix_r;
      logic               scrub_dropped_r;
      logic [ALLOC_W-1:0] scrub_word_r;
      logic [  WIDTH-1:0] scrub_wdata_r;
      logic [ CODE_W-1:0] scrub_code_r;
      logic               scrub_write;
      logic               counted_r;
      logic [ALLOC_W-1:0] read_address_r;
      logic [ CODE_W-1:0] flip;

      // Datapath, copy, walk and host accesses, in their order
      always_comb begin
        access         = 1'b0;
        access_write   = 1'b0;
        access_address = '0;
        access_wdata   = '0;
        access_raw     = 1'b0;
        access_counted = 1'b0;
        if (sweep_sla) begin
          access         = 1'b1;
          access_write   = 1'b1;
          access_address = ALLOC_W'(i_sweep_address);
        end else if (active) begin
          if (i_sla_read) begin
            access         = 1'b1;
            access_address = i_sla_alloc;
            access_counted = !IS_CE;
          end else if (copy_sla_read) begin
            access         = 1'b1;
            access_address = copy_sla_address_r;
            access_counted = 1'b1;
          end
        end else if (copy_sla_write_r) begin
          // A lane that reads uncorrectable is copied as stored
          access         = 1'b1;
          access_write   = 1'b1;
          access_address = copy_sla_write_address_r;
          access_wdata   = WIDTH'(rdata[1-bank][column]);
          access_raw     = runcorrectable[1-bank][column];
        end else if (IS_CE) begin
          if (i_walk_ce_write) begin
            access         = 1'b1;
            access_write   = 1'b1;
            access_address = i_walk_ce_alloc;
            access_wdata   = WIDTH'(i_walk_ce_data);
          end
        end else if (i_walk_sla_read) begin
          access         = 1'b1;
          access_address = i_walk_sla_alloc;
          access_counted = 1'b1;
        end else if ((host_write || host_read_issue) &&
                     (region_e'(i_request.region) == REGION_SLA) &&
                     (i_request.word == 3'(column))) begin
          access         = 1'b1;
          access_write   = host_write;
          access_address = ALLOC_W'(i_request.index);
          access_wdata   = WIDTH'(host_wdata);
          access_counted = !host_write;
        end
      end

      // A scrub or injection read takes the slot's first cycle only when no
      // other access uses the port.
      assign inject_read = inject_here[RAM] && i_scrub_first && !access && !sleep;
      assign scrub_read = i_scrub_first && !access && !sleep && !i_sweep &&
                          !inject_here[RAM];

      always_comb begin
        flip = '0;
        flip[i_inject_first[$clog2(CODE_W)-1:0]] = 1'b1;
        if (i_inject_two) begin
          flip[i_inject_second[$clog2(CODE_W)-1:0]] = 1'b1;
        end
      end

      // The write of s + 3 yields to every other access, and any other write
      // of the word since the read makes it stale.
      assign scrub_write = scrub_stage_r[2] && !access && !scrub_dropped_r && !sleep &&
                           (scrub_inject_r ? i_inject_valid : scrub_fix_r);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          scrub_address_r <= '0;
          scrub_data_r    <= 1'b0;
          scrub_inject_r  <= 1'b0;
          scrub_stage_r   <= '0;
          scrub_fix_r     <= 1'b0;
          scrub_dropped_r <= 1'b0;
          scrub_word_r    <= '0;
          counted_r       <= 1'b0;
          read_address_r  <= '0;
        end else begin
          scrub_data_r     <= scrub_read || inject_read;
          scrub_stage_r[1] <= scrub_data_r;
          scrub_stage_r[2] <= scrub_stage_r[1];
          counted_r        <= (access && !access_write && access_counted) || scrub_read;

          if (access && !access_write) begin
            read_address_r <= access_address;
          end else if (scrub_read) begin
            read_address_r <= scrub_address_r;
          end

          if (i_sweep) begin
            scrub_address_r <= '0;
          end else if (scrub_read) begin
            scrub_address_r <= (32'(scrub_address_r) == ALLOCS_PER_PORT - 1) ?
                               '0 : scrub_address_r + 1'b1;
          end

          if (scrub_read || inject_read) begin
            scrub_inject_r  <= inject_read;
            scrub_word_r    <= inject_read ? ALLOC_W'(i_inject_word) : scrub_address_r;
            scrub_dropped_r <= 1'b0;
          end else if (access && access_write && (access_address == scrub_word_r)) begin
            scrub_dropped_r <= 1'b1;
          end

          if (scrub_data_r) begin
            scrub_fix_r <= read_corrected;
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (scrub_data_r) begin
          scrub_wdata_r <= read_data;
          scrub_code_r  <= read_code ^ flip;
        end
      end

      always_comb begin
        enable     = access || scrub_read || inject_read || scrub_write;
        write      = access ? access_write : scrub_write;
        address    = access ? access_address :
                     inject_read ? ALLOC_W'(i_inject_word) :
                     scrub_read ? scrub_address_r : scrub_word_r;
        wdata      = access ? access_wdata : scrub_wdata_r;
        write_raw  = access ? access_raw : scrub_inject_r;
        write_code = (access && access_raw) ? CODE_W'(rcode[1-bank][column]) : scrub_code_r;
      end

      gdb_ram_sp #(
          .DEPTH (ALLOCS_PER_PORT),
          .WIDTH (WIDTH),
          .SECDED(1'b1),
          .LANE_W(WIDTH)
      ) u_ram (
          .i_clk               (i_clk),
          .i_rst_n             (i_rst_n),
          .i_sleep             (sleep),
          .i_enable            (enable),
          .i_write             (write),
          .i_addr              (address),
          .i_wdata             (wdata),
          .i_write_raw         (write_raw),
          .i_write_code        (write_code),
          .o_rdata             (read_data),
          .o_read_corrected    (read_corrected),
          .o_read_uncorrectable(read_uncorrectable),
          .o_read_code         (read_code)
      );

      assign rdata[bank][column]          = 32'(read_data);
      assign rcode[bank][column]          = SLA_CODE_W'(read_code);
      assign runcorrectable[bank][column] = read_uncorrectable;

      assign counted_corrected[RAM]     = counted_r && read_corrected;
      assign counted_uncorrectable[RAM] = counted_r && read_uncorrectable;
      assign counted_address[RAM]       = read_address_r;
      assign scrub_written[RAM]         = scrub_write && !scrub_inject_r;
      assign inject_written[RAM]        = scrub_write && scrub_inject_r;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    o_sla_data = gdb_pkg::sla_entry_t'({
      ce_rdata[sla_bank_r],
      sla_rdata[sla_bank_r][4][15:0],
      sla_rdata[sla_bank_r][3],
      sla_rdata[sla_bank_r][2],
      sla_rdata[sla_bank_r][1],
      sla_rdata[sla_bank_r][0]
    });
    o_sla_bad = 1'b0;
    for (int column = 0; column < SLA_COLUMNS; column++) begin
      o_sla_bad |= runcorrectable[sla_bank_r][column];
    end
  end

  // The walk never spans a swap of its own port.
  always_comb begin
    o_walk_sla_data = '0;
    o_walk_sla_bad  = 1'b0;
    for (int column = 0; column < SLA_COLUMNS; column++) begin
      o_walk_sla_data[column*32+:32] = sla_rdata[!bank_r][column];
      o_walk_sla_bad |= runcorrectable[!bank_r][column];
    end
  end

  // ===========================================================================
  // Error report
  // ===========================================================================

  always_comb begin
    o_ecc_corrected      = '0;
    o_ecc_uncorrectable  = '0;
    o_scrub_writes       = '0;
    o_ecc_first_valid    = 1'b0;
    o_ecc_first_instance = '0;
    o_ecc_first_word     = '0;
    for (int ram = INSTANCES - 1; ram >= 0; ram--) begin
      o_ecc_corrected     += COUNT_W'(counted_corrected[ram]);
      o_ecc_uncorrectable += COUNT_W'(counted_uncorrectable[ram]);
      o_scrub_writes      += COUNT_W'(scrub_written[ram]);
      if (counted_uncorrectable[ram]) begin
        o_ecc_first_valid    = 1'b1;
        o_ecc_first_instance = INSTANCE_W'(FIRST_INSTANCE + ram);
        o_ecc_first_word     = ECC_WORD_W'(counted_address[ram]);
      end
    end
  end

  assign o_inject_done = |inject_written;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_swap_during_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> !copy_busy)
  else $error("gdb_regs_tables: swap during the background copy");

  a_no_walk_during_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_active |-> !copy_busy)
  else $error("gdb_regs_tables: walk during the background copy");

  a_no_walk_during_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_active |-> !i_swap)
  else $error("gdb_regs_tables: swap during the walk");

  a_copy_start_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_copy_start |-> copy_queued_r)
  else $error("gdb_regs_tables: copy started without a swap");

  a_host_write_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_write |-> !copy_busy)
  else $error("gdb_regs_tables: host write during the copy");

  a_one_injection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(inject_here) <= 1)
  else $error("gdb_regs_tables: injection names two instances");
`endif

endmodule
