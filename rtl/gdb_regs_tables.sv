// =============================================================================
// gdb_regs_tables.sv : one port's SLA banks, bank swap and copy
// =============================================================================

module gdb_regs_tables
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned ALLOCS_PER_PORT = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned SWEEP_W         = 9,
    localparam int unsigned ALLOC_W         = $clog2(ALLOCS_PER_PORT),
    localparam int unsigned SLA_COLUMNS     = gdb_pkg::SLA_COLUMNS,
    localparam int unsigned CE_W            = 16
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
    output gdb_pkg::sla_entry_t               o_sla_data
);

  localparam int unsigned BANKS = 2;

  // RAM data outputs
  logic [        31:0] sla_rdata                [BANKS] [SLA_COLUMNS];
  logic [    CE_W-1:0] ce_rdata                 [BANKS];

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
    for (int column = 0; column < SLA_COLUMNS; column++) begin
      if (i_request.word == 3'(column)) begin
        host_rdata = sla_rdata[host_bank_r][column];
      end
    end
  end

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
      o_response.rdata = host_rdata;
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

  assign o_sla_copy_valid = copy_sla_write_r;
  assign o_sla_copy_alloc = copy_sla_write_address_r;
  assign o_sla_copy_enable = copy_entry.enable;
  assign o_sla_copy_onu = copy_entry.onu;
  assign o_sla_copy_reporting = copy_entry.reporting;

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

    // SLA columns
    for (genvar column = 0; column < SLA_COLUMNS; column++) begin : g_sla
      logic               enable;
      logic               write;
      logic [ALLOC_W-1:0] address;
      logic [       31:0] wdata;

      always_comb begin
        enable  = 1'b0;
        write   = 1'b0;
        address = '0;
        wdata   = '0;
        if (sweep_sla) begin
          enable  = 1'b1;
          write   = 1'b1;
          address = ALLOC_W'(i_sweep_address);
        end else if (active) begin
          if (i_sla_read) begin
            enable  = 1'b1;
            address = i_sla_alloc;
          end else if (copy_sla_read) begin
            enable  = 1'b1;
            address = copy_sla_address_r;
          end
        end else if (copy_sla_write_r) begin
          enable  = 1'b1;
          write   = 1'b1;
          address = copy_sla_write_address_r;
          wdata   = sla_rdata[1-bank][column];
        end else if (i_walk_sla_read) begin
          enable  = 1'b1;
          address = i_walk_sla_alloc;
        end else if ((host_write || host_read_issue) &&
                     (region_e'(i_request.region) == REGION_SLA) &&
                     (i_request.word == 3'(column))) begin
          enable  = 1'b1;
          write   = host_write;
          address = ALLOC_W'(i_request.index);
          wdata   = host_wdata;
        end
      end

      gdb_ram_sp #(
          .DEPTH(ALLOCS_PER_PORT),
          .WIDTH(32)
      ) u_ram (
          .i_clk   (i_clk),
          .i_sleep (sleep),
          .i_enable(enable),
          .i_write (write),
          .i_addr  (address),
          .i_wdata (wdata),
          .o_rdata (sla_rdata[bank][column])
      );
    end

    // Circuit-emulation size, written only by the walk
    if (1) begin : g_ce
      logic               enable;
      logic               write;
      logic [ALLOC_W-1:0] address;
      logic [   CE_W-1:0] wdata;

      always_comb begin
        enable  = 1'b0;
        write   = 1'b0;
        address = '0;
        wdata   = '0;
        if (sweep_sla) begin
          enable  = 1'b1;
          write   = 1'b1;
          address = ALLOC_W'(i_sweep_address);
        end else if (active) begin
          if (i_sla_read) begin
            enable  = 1'b1;
            address = i_sla_alloc;
          end else if (copy_sla_read) begin
            enable  = 1'b1;
            address = copy_sla_address_r;
          end
        end else if (copy_sla_write_r) begin
          enable  = 1'b1;
          write   = 1'b1;
          address = copy_sla_write_address_r;
          wdata   = ce_rdata[1-bank];
        end else if (i_walk_ce_write) begin
          enable  = 1'b1;
          write   = 1'b1;
          address = i_walk_ce_alloc;
          wdata   = i_walk_ce_data;
        end
      end

      gdb_ram_sp #(
          .DEPTH(ALLOCS_PER_PORT),
          .WIDTH(CE_W)
      ) u_ram (
          .i_clk   (i_clk),
          .i_sleep (sleep),
          .i_enable(enable),
          .i_write (write),
          .i_addr  (address),
          .i_wdata (wdata),
          .o_rdata (ce_rdata[bank])
      );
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
  end

  // The walk never spans a swap of its own port.
  always_comb begin
    o_walk_sla_data = '0;
    for (int column = 0; column < SLA_COLUMNS; column++) begin
      o_walk_sla_data[column*32+:32] = sla_rdata[!bank_r][column];
    end
  end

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
`endif

endmodule
