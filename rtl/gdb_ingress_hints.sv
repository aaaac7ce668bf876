// =============================================================================
// gdb_ingress_hints.sv : latency-critical hint store and latch
// =============================================================================

module gdb_ingress_hints
  import gdb_pkg::*;
  import gdb_ingress_pkg::*;
  import gdb_ram_code_pkg::*;
#(
    parameter  int unsigned PORTS   = NUM_PORTS,
    parameter  int unsigned ALLOCS  = ALLOCS_PER_PORT,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_init_done,
    input  logic                        i_init_write,
    input  logic          [INDEX_W-1:0] i_init_index,
    input  logic                        i_sleep_occupancy,
    input  frame_status_t [  PORTS-1:0] i_frame_status,
    input  logic                        i_hint_valid,
    output logic                        o_hint_ready,
    input  hint_t                       i_hint_data,
    input  logic          [  PORTS-1:0] i_bank_swap,
    input  logic                        i_sla_copy_valid,
    input  logic          [ PORT_W-1:0] i_sla_copy_port,
    input  logic          [ALLOC_W-1:0] i_sla_copy_alloc,
    input  logic                        i_lc_copy_valid,
    input  logic          [ PORT_W-1:0] i_lc_copy_port,
    input  logic          [ALLOC_W-1:0] i_lc_copy_alloc,
    input  logic                        i_read_valid,
    input  logic          [ PORT_W-1:0] i_read_port,
    input  logic          [ALLOC_W-1:0] i_read_alloc,
    output logic          [ WORD_W-1:0] o_read_words,
    output logic                        o_malformed,
    output logic          [  PORTS-1:0] o_dropped,
    output logic                        o_active,
    output logic                        o_ram_active,
    input  logic                        i_slot_start,
    input  inject_t                     i_inject,
    output ram_report_t                 o_report
);

  // One RAM holds two slots per allocation and port. Slot c mod 2 takes the
  // hints that belong to the cutoff of frame c, so the placer reads one slot
  // while the stream fills the other.
  localparam int unsigned PORT_IW = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned ADDR_W = PORT_IW + 1 + INDEX_W;
  localparam int unsigned DEPTH = PORTS * 2 * (2 ** INDEX_W);

  // The latency-critical bits of a port are held in groups of GROUP_SIZE
  // allocations, so a check can look up its group in the acceptance cycle.
  localparam int unsigned GROUP_W = (INDEX_W > 4) ? 4 : INDEX_W;
  localparam int unsigned GROUP_SIZE = 2 ** GROUP_W;
  localparam int unsigned GROUPS = 2 ** (INDEX_W - GROUP_W);
  localparam int unsigned GROUP_IW = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [PORTS-1:0][       1:0][    ALLOCS-1:0] valid_r;
  logic [PORTS-1:0][GROUPS-1:0][GROUP_SIZE-1:0] lc_r;
  logic [PORTS-1:0]                             cutoff_seen_r;
  logic [PORTS-1:0]                             latched_slot_r;

  function automatic logic [INDEX_W-1:0] alloc_index(logic [ALLOC_W-1:0] alloc);
    return INDEX_W'(alloc);
  endfunction

  function automatic logic [PORT_IW-1:0] port_index(logic [PORT_W-1:0] port);
    return PORT_IW'(port);
  endfunction

  function automatic logic [GROUP_IW-1:0] group_index(logic [ALLOC_W-1:0] alloc);
    logic [INDEX_W-1:0] index;
    index = alloc_index(alloc);
    return (GROUPS > 1) ? GROUP_IW'(index >> GROUP_W) : '0;
  endfunction

  // The bits above the member are the group, taken by group_index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GROUP_W-1:0] member_index(logic [ALLOC_W-1:0] alloc);
    return GROUP_W'(alloc);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Configuration copy
  // ===========================================================================

  // A port's copy runs from its swap pulse through its last SLA copy word.
  // Its window words come within that time, so the bits are complete after it.
  logic [PORTS-1:0] copy_wait_r;
  logic [PORTS-1:0] copy_last;
  logic [PORTS-1:0] copy_running;

  for (genvar port = 0; port < PORTS; port++) begin : g_copy
    assign copy_last[port] = i_sla_copy_valid && (i_sla_copy_port == PORT_W'(port))
                             && (i_sla_copy_alloc == ALLOC_W'(ALLOCS - 1));
    assign copy_running[port] = i_bank_swap[port] || copy_wait_r[port];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_wait_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (i_bank_swap[port]) begin
          copy_wait_r[port] <= 1'b1;
        end else if (copy_last[port]) begin
          copy_wait_r[port] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  // A hint is registered with its slot and the latency-critical bits of its
  // group in the cycle it is accepted, and checked in the next. The group
  // takes the copy word and bank swap of the acceptance cycle as the flops
  // do, so the check sees the bits of its own cycle.
  logic                   hint_take;
  logic  [     PORTS-1:0] take_slot;
  logic                   held_r;
  hint_t                  held_hint_r;
  logic                   held_slot_r;
  logic  [GROUP_SIZE-1:0] held_group_r;
  logic                   held_next_r;
  logic  [GROUP_SIZE-1:0] take_group;
  logic  [   PORT_IW-1:0] take_port;
  logic                   hint_malformed;
  logic                   hint_has_window;
  logic                   hint_checked;
  logic                   hint_discarded;
  logic                   hint_store;
  logic  [   PORT_IW-1:0] held_port;
  logic  [     PORTS-1:0] take_next;

  // Gated by the reset itself so that the ready is low from the first cycle
  // of a reset, before the sweep flops have been cleared
  // The reset gate sits at the port only, so a hint taken inside in the
  // first reset cycle is cleared with everything else.
  assign o_hint_ready = i_init_done && i_rst_n;
  assign hint_take    = i_hint_valid && i_init_done;
  assign take_port    = port_index(i_hint_data.port);

  for (genvar port = 0; port < PORTS; port++) begin : g_slot
    // A hint in the cutoff cycle already counts after the cutoff
    assign take_next[port] = i_frame_status[port].cutoff
                             || (cutoff_seen_r[port] && !i_frame_status[port].frame_start);
    assign take_slot[port] = i_frame_status[port].count[0] ^ take_next[port];
  end

  always_comb begin
    take_group = lc_r[take_port][group_index(i_hint_data.alloc)];
    if (i_bank_swap[take_port]) begin
      take_group = '0;
    end
    if (i_lc_copy_valid && (port_index(
            i_lc_copy_port
        ) == take_port) && (group_index(
            i_lc_copy_alloc
        ) == group_index(
            i_hint_data.alloc
        ))) begin
      take_group[member_index(i_lc_copy_alloc)] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= hint_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hint_take) begin
      held_hint_r  <= i_hint_data;
      held_slot_r  <= take_slot[take_port];
      held_group_r <= take_group;
      held_next_r  <= take_next[take_port];
    end
  end

  assign held_port = port_index(held_hint_r.port);
  assign hint_malformed = (held_hint_r.reserved_high != '0) || (held_hint_r.reserved_low != '0)
                          || (32'(held_hint_r.port) >= PORTS)
                          || (32'(held_hint_r.alloc) >= ALLOCS);
  assign hint_has_window = held_group_r[member_index(held_hint_r.alloc)];

  // The bits of the check cycle belong to the bank of the hint's solve only
  // for a hint of this frame's cutoff checked outside its port's copy. Any
  // other hint is stored unchecked, which is harmless because the placer
  // sizes no grant by a hint for an allocation without a window.
  assign hint_checked = !held_next_r && !copy_running[held_port];

  // A frame start in the check cycle that ends a frame without a cutoff
  // discards the hint with the rest of that frame's hints.
  assign hint_discarded = i_frame_status[held_port].frame_start && !cutoff_seen_r[held_port];
  assign hint_store = held_r && !hint_malformed && (hint_has_window || !hint_checked)
                      && !hint_discarded;

  assign o_malformed = held_r && hint_malformed;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    assign o_dropped[port] = held_r && !hint_malformed && hint_checked && !hint_has_window
                             && (held_hint_r.port == PORT_W'(port));
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  // The slot clears of a cutoff or a discarding frame start are applied one
  // cycle late, so a placer read can look up its valid bit in the cycle after
  // the read and still see the bit of the read cycle. No store meets a late
  // clear, and a store of the next cycle is ordered after it.
  logic [PORTS-1:0] clear_r;
  logic [PORTS-1:0] clear_slot_r;
  logic [PORTS-1:0] discard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= '0;
      lc_r           <= '0;
      cutoff_seen_r  <= '0;
      latched_slot_r <= '0;
      clear_r        <= '0;
      clear_slot_r   <= '0;
      discard_r      <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin

        // Latch at the cutoff and open the slot of the next cutoff
        clear_r[port] <= i_frame_status[port].cutoff;
        if (i_frame_status[port].cutoff) begin
          cutoff_seen_r[port]  <= 1'b1;
          latched_slot_r[port] <= i_frame_status[port].count[0];
          clear_slot_r[port]   <= !i_frame_status[port].count[0];
        end

        // A frame without a cutoff gave its hints to no solve
        discard_r[port] <= i_frame_status[port].frame_start && !cutoff_seen_r[port];
        if (i_frame_status[port].frame_start) begin
          cutoff_seen_r[port] <= 1'b0;
        end

        if (clear_r[port]) begin
          valid_r[port][clear_slot_r[port]] <= '0;
        end
        if (discard_r[port]) begin
          valid_r[port] <= '0;
        end

        if (i_bank_swap[port]) begin
          lc_r[port] <= '0;
        end
      end

      if (hint_store) begin
        valid_r[held_port][held_slot_r][alloc_index(held_hint_r.alloc)] <= 1'b1;
      end

      if (i_lc_copy_valid) begin
        lc_r[port_index(i_lc_copy_port)][group_index(i_lc_copy_alloc)][
            member_index(i_lc_copy_alloc)] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Hint RAM
  // ===========================================================================

  // The RAM is built of one bank per port and slot, so that the
  // initialization sweep clears every bank at once within its cycles. Scrub
  // and injection see one RAM at the word address {port, slot, alloc}.
  localparam int unsigned BANKS = PORTS * 2;
  localparam int unsigned BANK_W = PORT_IW + 1;
  localparam int unsigned BANK_DEPTH = 2 ** INDEX_W;
  localparam int unsigned HINT_CODE_W = code_width(1'b1, WORD_W, WORD_W);
  localparam bit HINT_CODED = BANK_DEPTH * WORD_W > RAM_FLOP_MAX_BITS;

  // The sweep writes bank words 0 to ALLOCS - 1, and the scrub reads every
  // word of every bank, so a bank must hold exactly ALLOCS words
  if (BANK_DEPTH != ALLOCS) begin : g_depth_check
    $error("gdb_ingress_hints: bank depth %0d differs from ALLOCS %0d", BANK_DEPTH, ALLOCS);
  end

  function automatic logic [ERROR_WORD_W-1:0] error_word(logic [ADDR_W-1:0] addr);
    logic [PORT_W-1:0] port;
    logic              slot;
    port = PORT_W'(addr[ADDR_W-1-:PORT_IW]);
    slot = addr[INDEX_W];
    return ERROR_WORD_W'({port, slot, ALLOC_W'(addr[INDEX_W-1:0])});
  endfunction

  function automatic logic [ADDR_W-1:0] word_address(logic [ERROR_WORD_W-1:0] word);
    logic [PORT_IW-1:0] port;
    logic               slot;
    port = PORT_IW'(word[ALLOC_W+1+:PORT_W]);
    slot = word[ALLOC_W];
    return {port, slot, INDEX_W'(word[ALLOC_W-1:0])};
  endfunction

  logic [     ADDR_W-1:0]                  write_addr;
  logic [     ADDR_W-1:0]                  read_addr;
  logic [     WORD_W-1:0]                  read_data;
  logic [    PORT_IW-1:0]                  read_port_r;
  logic                                    read_slot_r;
  logic [    INDEX_W-1:0]                  read_index_r;
  logic                                    scrub_read;
  logic [     ADDR_W-1:0]                  scrub_read_addr;
  logic                                    scrub_write;
  logic [     ADDR_W-1:0]                  scrub_write_addr;
  logic [     WORD_W-1:0]                  scrub_write_data;
  logic                                    scrub_write_raw;
  logic [HINT_CODE_W-1:0]                  scrub_write_code;
  logic                                    scrub_corrected;
  logic                                    scrub_uncorrectable;
  logic [     ADDR_W-1:0]                  scrub_counted_addr;
  logic                                    array_read;
  logic [     ADDR_W-1:0]                  array_read_addr;
  logic [     BANK_W-1:0]                  array_read_bank_r;
  logic                                    array_corrected;
  logic                                    array_uncorrectable;
  logic [HINT_CODE_W-1:0]                  array_code;

  logic [      BANKS-1:0][     WORD_W-1:0] bank_data;
  logic [      BANKS-1:0]                  bank_corrected;
  logic [      BANKS-1:0]                  bank_uncorrectable;
  logic [      BANKS-1:0][HINT_CODE_W-1:0] bank_code;

  assign write_addr = {held_port, held_slot_r, alloc_index(held_hint_r.alloc)};
  assign read_addr = {
    port_index(i_read_port), latched_slot_r[port_index(i_read_port)], alloc_index(i_read_alloc)
  };
  assign array_read = i_read_valid || scrub_read;
  assign array_read_addr = i_read_valid ? read_addr : scrub_read_addr;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic               store;
    logic               scrub_store;
    logic               write;
    logic [INDEX_W-1:0] write_index;

    assign store       = hint_store && (write_addr[ADDR_W-1:INDEX_W] == BANK_W'(bank));
    assign scrub_store = scrub_write && (scrub_write_addr[ADDR_W-1:INDEX_W] == BANK_W'(bank));
    assign write       = i_init_write || store || scrub_store;

    always_comb begin
      if (i_init_write) begin
        write_index = i_init_index;
      end else if (store) begin
        write_index = write_addr[INDEX_W-1:0];
      end else begin
        write_index = scrub_write_addr[INDEX_W-1:0];
      end
    end

    gdb_ram_1r1w #(
        .DEPTH       (BANK_DEPTH),
        .WIDTH       (WORD_W),
        .SECDED      (1'b1),
        .LANE_W      (WORD_W),
        .DECODE_STAGE(1'b0),
        .WRITE_STAGE (1'b0)
    ) u_hint_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_sleep(i_sleep_occupancy),
        .i_read(array_read && (array_read_addr[ADDR_W-1:INDEX_W] == BANK_W'(bank))),
        .i_read_addr(array_read_addr[INDEX_W-1:0]),
        .o_read_data(bank_data[bank]),
        .o_read_corrected(bank_corrected[bank]),
        .o_read_uncorrectable(bank_uncorrectable[bank]),
        .o_read_code(bank_code[bank]),
        .i_write(write),
        .i_write_addr(write_index),
        .i_write_data        ((i_init_write || !store) ? (i_init_write ? '0 : scrub_write_data)
                                                       : held_hint_r.words),
        .i_write_raw(!i_init_write && !store && scrub_write_raw),
        .i_write_code(scrub_write_code)
    );
  end

  always_ff @(posedge i_clk) begin
    if (array_read) begin
      array_read_bank_r <= array_read_addr[ADDR_W-1:INDEX_W];
    end
  end

  assign read_data           = bank_data[array_read_bank_r];
  assign array_corrected     = bank_corrected[array_read_bank_r];
  assign array_uncorrectable = bank_uncorrectable[array_read_bank_r];
  assign array_code          = bank_code[array_read_bank_r];

  /* verilator lint_off UNUSEDSIGNAL */
  // The hint RAM has no write stage, so the word as the scrub read it is not used
  logic [WORD_W-1:0] unused_before;
  logic              unused_before_corrected;
  logic              unused_before_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  gdb_ingress_scrub #(
      .DEPTH (DEPTH),
      .WIDTH (WORD_W),
      .CODE_W(HINT_CODE_W),
      .CODED (HINT_CODED),
      .STAGED(1'b0)
  ) u_scrub (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_slot_start          (i_slot_start),
      .i_inject_valid        (i_inject.valid && (i_inject.ram == RAM_INSTANCE_W'(INSTANCE_HINT))),
      .i_inject_addr         (word_address(i_inject.word)),
      .i_inject_first        (i_inject.first),
      .i_inject_second       (i_inject.second),
      .i_inject_two          (i_inject.two),
      .i_read_busy           (i_read_valid),
      .i_read_addr           (read_addr),
      .i_write_busy          (hint_store || i_init_write),
      .i_land_valid          (hint_store),
      .i_land_addr           (write_addr),
      .i_land_read           (1'b0),
      .o_read                (scrub_read),
      .o_read_addr           (scrub_read_addr),
      .i_read_data           (read_data),
      .i_read_corrected      (array_corrected),
      .i_read_uncorrectable  (array_uncorrectable),
      .i_read_code           (array_code),
      .o_write               (scrub_write),
      .o_write_addr          (scrub_write_addr),
      .o_write_data          (scrub_write_data),
      .o_write_raw           (scrub_write_raw),
      .o_write_code          (scrub_write_code),
      .o_corrected           (scrub_corrected),
      .o_uncorrectable       (scrub_uncorrectable),
      .o_counted_addr        (scrub_counted_addr),
      .o_scrub_write         (o_report.scrub_write),
      .o_inject_done         (o_report.inject_done),
      .o_before_data         (unused_before),
      .o_before_corrected    (unused_before_corrected),
      .o_before_uncorrectable(unused_before_uncorrectable)
  );

  // Valid bit of the read, looked up in the answer cycle
  logic placer_read_r;
  logic hint_present;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placer_read_r <= 1'b0;
    end else begin
      placer_read_r <= i_read_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      read_port_r  <= port_index(i_read_port);
      read_slot_r  <= latched_slot_r[port_index(i_read_port)];
      read_index_r <= alloc_index(i_read_alloc);
    end
  end

  // Only a read of a hint that belongs to the cutoff is used and counted,
  // and an uncorrectable word reads as 0
  assign hint_present = valid_r[read_port_r][read_slot_r][read_index_r];
  assign o_read_words = (hint_present && !array_uncorrectable) ? read_data : '0;

  always_comb begin
    o_report.corrected     = scrub_corrected;
    o_report.uncorrectable = scrub_uncorrectable;
    o_report.word          = error_word(scrub_counted_addr);
    if (placer_read_r && hint_present) begin
      o_report.corrected     = array_corrected;
      o_report.uncorrectable = array_uncorrectable;
      o_report.word          = error_word({read_port_r, read_slot_r, read_index_r});
    end
  end

  // Takes, checks and reads, and the strobes and copy words that change the
  // slot and window flops
  logic strobes;

  always_comb begin
    strobes = i_lc_copy_valid || (i_bank_swap != '0) || (copy_last != '0);
    for (int port = 0; port < PORTS; port++) begin
      strobes = strobes || i_frame_status[port].cutoff || i_frame_status[port].frame_start;
    end
  end

  assign o_active = hint_take || held_r || i_read_valid || strobes || (clear_r != '0)
                    || (discard_r != '0);
  assign o_ram_active = i_read_valid || hint_store;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [PORTS-1:0] window_word;

  for (genvar port = 0; port < PORTS; port++) begin : g_window_word
    assign window_word[port] = i_lc_copy_valid && (i_lc_copy_port == PORT_W'(port));
  end

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_read_valid |-> (32'(i_read_port) < PORTS) && (32'(i_read_alloc) < ALLOCS))
  else $error("gdb_ingress_hints: placer read out of range");

  a_write_not_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   hint_store && i_read_valid |-> (write_addr != read_addr))
  else $error("gdb_ingress_hints: hint written into the slot the placer reads");

  a_window_word_in_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lc_copy_valid |-> ((window_word & copy_wait_r) != '0))
  else $error("gdb_ingress_hints: window copy word outside its port's copy");

  a_no_drop_in_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_dropped & copy_running) == '0)
  else $error("gdb_ingress_hints: hint dropped while its port's copy runs");

  a_hint_held :
  assert property (@(posedge i_clk) i_rst_n && i_hint_valid && !o_hint_ready
                   |=> !i_rst_n || (i_hint_valid && $stable(
      i_hint_data
  )))
  else $error("gdb_ingress_hints: hint changed before it was taken");
`endif

endmodule
