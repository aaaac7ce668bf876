// =============================================================================
// gdb_credit_engine.sv : assured and peak token buckets per allocation
// =============================================================================

module gdb_credit_engine
  import gdb_pkg::*;
#(
    parameter int unsigned PORTS = NUM_PORTS,
    parameter int unsigned ALLOCS = ALLOCS_PER_PORT,
    parameter  int unsigned INIT_CYCLES = (ALLOCS > 2 * GRANTS_PER_LIST) ? ALLOCS : 2 * GRANTS_PER_LIST,
    localparam int unsigned INDEX_W = (ALLOCS > 1) ? $clog2(ALLOCS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_enable,
    input  logic                           i_sleep_credit,
    input  frame_status_t [     PORTS-1:0] i_frame_status,
    input  logic                           i_lookup_valid,
    input  logic          [    PORT_W-1:0] i_lookup_port,
    input  logic          [   ALLOC_W-1:0] i_lookup_alloc,
    output logic                           o_entitle_valid,
    output logic          [    PORT_W-1:0] o_entitle_port,
    output logic          [   ALLOC_W-1:0] o_entitle_alloc,
    output entitlement_t                   o_entitle,
    output logic                           o_entitle_bad,
    input  logic                           i_debit_valid,
    output logic                           o_debit_ready,
    input  logic          [    PORT_W-1:0] i_debit_port,
    input  debit_t                         i_debit,
    output logic                           o_sla_read,
    output logic          [    PORT_W-1:0] o_sla_read_port,
    output logic          [   ALLOC_W-1:0] o_sla_read_alloc,
    input  sla_entry_t                     i_sla_read_entry,
    input  logic                           i_sla_read_bad,
    input  logic                           i_host_read_valid,
    input  logic          [    PORT_W-1:0] i_host_read_port,
    input  logic          [   ALLOC_W-1:0] i_host_read_alloc,
    input  logic                           i_host_read_word,
    output logic                           o_host_read_done,
    output logic          [APB_DATA_W-1:0] o_host_read_data,
    output logic                           o_host_read_error,
    output logic                           o_active,
    output logic                           o_init_done,
    // Scrub slot, injection and error report
    input  logic                           i_scrub_slot,
    input  logic                           i_scrub_start,
    input  logic                           i_inject_valid,
    input  logic          [           6:0] i_inject_instance,
    input  logic          [          11:0] i_inject_word,
    input  logic          [           1:0] i_inject_lane,
    input  logic          [           6:0] i_inject_first,
    input  logic          [           6:0] i_inject_second,
    input  logic                           i_inject_two,
    output logic                           o_inject_done,
    output logic          [           4:0] o_ecc_corrected,
    output logic          [           4:0] o_ecc_uncorrectable,
    output logic                           o_ecc_first_valid,
    output logic          [           6:0] o_ecc_first_instance,
    output logic          [          11:0] o_ecc_first_word,
    output logic          [           1:0] o_ecc_first_lane,
    output logic          [           4:0] o_scrub_writes
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned INIT_W = $clog2(INIT_CYCLES + 1);
  localparam int unsigned SPLIT_W = SFC_W / 2;
  localparam int unsigned PART_W = RATE_W + SPLIT_W;
  localparam int unsigned LOW_W = PART_W + 1;
  localparam int unsigned SUM_W = RATE_W + SFC_W + 1;
  localparam int unsigned CREDIT_INSTANCE = 75;

  typedef struct packed {
    logic               used;
    logic [SFC_W-1:0]   stamp;
    logic [DEPTH_W-1:0] assured_tokens;
    logic [DEPTH_W-1:0] peak_tokens;
  } credit_entry_t;

  localparam int unsigned CREDIT_W = $bits(credit_entry_t);
  localparam int unsigned CODE_W = gdb_ram_code_pkg::code_width(1'b1, CREDIT_W, 64);

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic [INIT_W-1:0] init_count_r;
  logic              init_active;
  logic              init_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_count_r <= '0;
    end else if (i_enable && init_active) begin
      init_count_r <= init_count_r + 1'b1;
    end
  end

  assign init_active = (init_count_r != INIT_W'(INIT_CYCLES));
  assign init_write  = init_active && (init_count_r < INIT_W'(ALLOCS));
  assign o_init_done = !init_active;

  // ===========================================================================
  // Frame being scheduled, taken at each cutoff
  // ===========================================================================

  logic [PORTS-1:0][SFC_W-1:0] frame_r;
  logic [PORTS-1:0]            cutoff;

  for (genvar port = 0; port < PORTS; port++) begin : g_cutoff
    assign cutoff[port] = i_frame_status[port].cutoff;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
    end else if (i_enable) begin
      for (int port = 0; port < PORTS; port++) begin
        if (cutoff[port]) begin
          frame_r[port] <= i_frame_status[port].count + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic                         lookup_take;
  logic                         debit_take;
  logic                         debit_hazard;
  logic [STAGES:1]              lookup_stage_valid_r;
  logic [STAGES:1][ PORT_W-1:0] lookup_stage_port_r;
  logic [STAGES:1][ALLOC_W-1:0] lookup_stage_alloc_r;
  logic [STAGES:1]              debit_stage_valid_r;
  logic [STAGES:1][ PORT_W-1:0] debit_stage_port_r;
  logic [STAGES:1][ALLOC_W-1:0] debit_stage_alloc_r;

  assign lookup_take = i_lookup_valid && !init_active;

  // A debit waits for every operation on its allocation still in flight, so
  // it reads what that operation writes.
  always_comb begin
    debit_hazard = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (lookup_stage_valid_r[stage] && (lookup_stage_port_r[stage] == i_debit_port)
          && (lookup_stage_alloc_r[stage] == i_debit.alloc)) begin
        debit_hazard = 1'b1;
      end
      if (debit_stage_valid_r[stage] && (debit_stage_port_r[stage] == i_debit_port)
          && (debit_stage_alloc_r[stage] == i_debit.alloc)) begin
        debit_hazard = 1'b1;
      end
    end
  end

  assign o_debit_ready = !init_active && !debit_hazard
                         && !(i_lookup_valid && (i_lookup_port == i_debit_port));
  assign debit_take = i_debit_valid && o_debit_ready;

  // Stage tags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_stage_valid_r <= '0;
      debit_stage_valid_r  <= '0;
    end else if (i_enable) begin
      lookup_stage_valid_r <= {lookup_stage_valid_r[STAGES-1:1], lookup_take};
      debit_stage_valid_r  <= {debit_stage_valid_r[STAGES-1:1], debit_take};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      lookup_stage_port_r  <= {lookup_stage_port_r[STAGES-1:1], i_lookup_port};
      lookup_stage_alloc_r <= {lookup_stage_alloc_r[STAGES-1:1], i_lookup_alloc};
      debit_stage_port_r   <= {debit_stage_port_r[STAGES-1:1], i_debit_port};
      debit_stage_alloc_r  <= {debit_stage_alloc_r[STAGES-1:1], i_debit.alloc};
    end
  end

  // SLA read for the lookup
  assign o_sla_read       = lookup_take;
  assign o_sla_read_port  = i_lookup_port;
  assign o_sla_read_alloc = i_lookup_alloc;

  // ===========================================================================
  // Credit RAMs
  // ===========================================================================

  logic                                    host_pending_r;
  logic          [ PORTS-1:0]              host_take;
  logic                                    host_answer_r;
  logic          [PORT_W-1:0]              host_answer_port_r;
  logic          [ PORTS-1:0]              ram_write;
  credit_entry_t                           lookup_write_entry;
  credit_entry_t                           debit_write_entry;
  credit_entry_t [ PORTS-1:0]              ram_read_entry;
  logic                                    lookup_sla_bad_r;
  logic          [ PORTS-1:0]              ram_read_bad;
  logic          [ PORTS-1:0]              ram_read_corrected;
  logic          [ PORTS-1:0]              counted_r;
  logic          [ PORTS-1:0][INDEX_W-1:0] counted_index_r;
  logic          [ PORTS-1:0]              count_wait_r;
  logic          [ PORTS-1:0]              count_lookup_r;
  logic          [ PORTS-1:0][INDEX_W-1:0] count_wait_index_r;
  logic          [ PORTS-1:0]              count_wait_corrected_r;
  logic          [ PORTS-1:0]              count_wait_bad_r;
  logic          [ PORTS-1:0]              count_report_r;
  logic          [ PORTS-1:0][INDEX_W-1:0] count_index_r;
  logic          [ PORTS-1:0]              count_corrected_r;
  logic          [ PORTS-1:0]              count_bad_r;
  logic          [ PORTS-1:0]              scrub_write;
  logic          [ PORTS-1:0]              inject_done;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic                         read;
    logic          [ INDEX_W-1:0] read_index;
    logic                         lookup_here;
    logic                         debit_here;
    logic                         lookup_write;
    logic                         debit_write;
    logic          [ INDEX_W-1:0] write_index;
    logic                         scrub_read;
    logic          [ INDEX_W-1:0] scrub_read_index;
    logic                         scrub_counted;
    logic          [ INDEX_W-1:0] scrub_counted_index;
    logic                         scrub_ram_write;
    logic          [ INDEX_W-1:0] scrub_write_index;
    logic          [CREDIT_W-1:0] scrub_write_data;
    logic                         scrub_write_raw;
    logic          [  CODE_W-1:0] scrub_write_code;
    logic          [  CODE_W-1:0] read_code;
    credit_entry_t                write_entry;
    logic                         datapath_write;

    assign lookup_here = lookup_take && (i_lookup_port == PORT_W'(port));
    assign debit_here = debit_take && (i_debit_port == PORT_W'(port));
    assign host_take[port] = i_host_read_valid && !host_pending_r && !host_answer_r && !init_active
                             && (i_host_read_port == PORT_W'(port)) && !lookup_here && !debit_here;
    assign read = i_enable && (lookup_here || debit_here || host_take[port]);

    always_comb begin
      if (lookup_here) begin
        read_index = INDEX_W'(i_lookup_alloc);
      end else if (debit_here) begin
        read_index = INDEX_W'(i_debit.alloc);
      end else begin
        read_index = INDEX_W'(i_host_read_alloc);
      end
    end

    assign lookup_write = lookup_stage_valid_r[STAGES] && !lookup_sla_bad_r
                          && (lookup_stage_port_r[STAGES] == PORT_W'(port));
    assign debit_write = debit_stage_valid_r[STAGES]
                         && (debit_stage_port_r[STAGES] == PORT_W'(port));
    // The write selects and the scrub agent leave out the enable, which
    // arrives late and is high in every slot
    assign datapath_write = init_write || lookup_write || debit_write;
    assign ram_write[port] = i_enable && datapath_write;
    assign write_index = init_write ? INDEX_W'(init_count_r) :
                         (lookup_write ? INDEX_W'(lookup_stage_alloc_r[STAGES]) :
                                         INDEX_W'(debit_stage_alloc_r[STAGES]));

    always_comb begin
      if (!datapath_write) begin
        write_entry = credit_entry_t'(scrub_write_data);
      end else if (init_write) begin
        write_entry = '0;
      end else if (lookup_write) begin
        write_entry = lookup_write_entry;
      end else begin
        write_entry = debit_write_entry;
      end
    end

    // Scrub and injection take the port's cycles that no other access uses
    gdb_ram_scrub #(
        .DEPTH   (ALLOCS),
        .WIDTH   (CREDIT_W),
        .LANE_W  (64),
        .LATENCY (1),
        .INSTANCE(CREDIT_INSTANCE + port)
    ) u_scrub (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_slot_start        (i_scrub_start),
        .i_sleep             (1'b0),
        .i_inject_valid      (i_inject_valid),
        .i_inject_instance   (i_inject_instance),
        .i_inject_word       (i_inject_word),
        .i_inject_lane       (i_inject_lane),
        .i_inject_first      (i_inject_first),
        .i_inject_second     (i_inject_second),
        .i_inject_two        (i_inject_two),
        .i_read              (read),
        .i_read_addr         (read_index),
        .i_write             (datapath_write),
        .i_write_addr        (write_index),
        .i_read_data         (ram_read_entry[port]),
        .i_read_corrected    (ram_read_corrected[port]),
        .i_read_uncorrectable(ram_read_bad[port]),
        .i_read_code         (read_code),
        .o_read              (scrub_read),
        .o_read_addr         (scrub_read_index),
        .o_write             (scrub_ram_write),
        .o_write_addr        (scrub_write_index),
        .o_write_data        (scrub_write_data),
        .o_write_raw         (scrub_write_raw),
        .o_write_code        (scrub_write_code),
        .o_counted           (scrub_counted),
        .o_counted_addr      (scrub_counted_index),
        .o_scrub_write       (scrub_write[port]),
        .o_inject_done       (inject_done[port])
    );

    gdb_ram_1r1w #(
        .DEPTH (ALLOCS),
        .WIDTH (CREDIT_W),
        .SECDED(1'b1),
        .LANE_W(64)
    ) u_credit_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_sleep(i_sleep_credit),
        .i_read(read || scrub_read),
        .i_read_addr(read ? read_index : scrub_read_index),
        .o_read_data(ram_read_entry[port]),
        .o_read_corrected(ram_read_corrected[port]),
        .o_read_uncorrectable(ram_read_bad[port]),
        .o_read_code(read_code),
        .i_write(ram_write[port] || scrub_ram_write),
        .i_write_addr(datapath_write ? write_index : scrub_write_index),
        .i_write_data(write_entry),
        .i_write_raw(!datapath_write && scrub_write_raw),
        .i_write_code(scrub_write_code)
    );

    // Lookups, debits, host and scrub reads count their errors, injection
    // reads do not
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counted_r[port] <= 1'b0;
      end else if (i_enable) begin
        counted_r[port] <= read;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable && read) begin
        counted_index_r[port] <= read_index;
      end
    end

    // A lookup's credit lanes are counted only when its SLA lanes read
    // clean or corrected, which is known one stage later. Every count of
    // the port waits two cycles so that counts never meet.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_wait_r[port]   <= 1'b0;
        count_report_r[port] <= 1'b0;
      end else if (i_enable) begin
        count_wait_r[port]   <= counted_r[port] || scrub_counted;
        count_report_r[port] <= count_wait_r[port] && !(count_lookup_r[port] && i_sla_read_bad);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        count_lookup_r[port]         <= counted_r[port] && lookup_stage_valid_r[1]
                                        && (lookup_stage_port_r[1] == PORT_W'(port));
        count_wait_index_r[port] <= counted_r[port] ? counted_index_r[port] : scrub_counted_index;
        count_wait_corrected_r[port] <= ram_read_corrected[port];
        count_wait_bad_r[port] <= ram_read_bad[port];
        count_index_r[port] <= count_wait_index_r[port];
        count_corrected_r[port] <= count_wait_corrected_r[port];
        count_bad_r[port] <= count_wait_bad_r[port];
      end
    end

`ifndef SYNTHESIS
    a_one_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {init_write, lookup_write, debit_write}
    ))
    else $error("gdb_credit_engine: two writes to the credit RAM of port %0d", port);
`endif
  end

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  credit_entry_t               lookup_entry;
  logic                        lookup_bad;
  logic                        lookup_used_r;
  logic          [  SFC_W-1:0] lookup_elapsed_r;
  logic          [DEPTH_W-1:0] lookup_assured_r;
  logic          [DEPTH_W-1:0] lookup_peak_r;
  logic          [  SFC_W-1:0] lookup_frame_r   [STAGES:2];
  sla_entry_t                  lookup_sla_r;
  logic          [  LOW_W-1:0] assured_low_r;
  logic          [  LOW_W-1:0] peak_low_r;
  logic          [ PART_W-1:0] assured_high_r;
  logic          [ PART_W-1:0] peak_high_r;
  logic          [SPLIT_W-1:0] elapsed_low;
  logic          [SPLIT_W-1:0] elapsed_high;
  logic          [  SUM_W-1:0] assured_sum;
  logic          [  SUM_W-1:0] peak_sum;
  logic          [DEPTH_W-1:0] assured_tokens;
  logic          [DEPTH_W-1:0] peak_tokens;

  // Stage 1: entry read, elapsed frames. An uncorrectable entry is taken as
  // the zero entry.
  assign lookup_bad   = ram_read_bad[lookup_stage_port_r[1]];
  assign lookup_entry = lookup_bad ? '0 : ram_read_entry[lookup_stage_port_r[1]];

  always_ff @(posedge i_clk) begin
    if (i_enable && lookup_stage_valid_r[1]) begin
      lookup_used_r     <= lookup_entry.used;
      lookup_elapsed_r  <= frame_r[lookup_stage_port_r[1]] - lookup_entry.stamp;
      lookup_assured_r  <= lookup_entry.assured_tokens;
      lookup_peak_r     <= lookup_entry.peak_tokens;
      lookup_frame_r[2] <= frame_r[lookup_stage_port_r[1]];
    end
  end

  // Stage 2: the SLA entry arrives late in the cycle, so each refill product
  // is split into two 16x8 halves. The low half takes the stored tokens as a
  // third addend, and an unused entry starts from the depth with nothing to
  // add.
  assign elapsed_low  = lookup_elapsed_r[SPLIT_W-1:0];
  assign elapsed_high = lookup_elapsed_r[SFC_W-1:SPLIT_W];

  always_ff @(posedge i_clk) begin
    if (i_enable && lookup_stage_valid_r[2]) begin
      lookup_sla_r      <= i_sla_read_entry;
      lookup_sla_bad_r  <= i_sla_read_bad;
      lookup_frame_r[3] <= lookup_frame_r[2];
      if (lookup_used_r) begin
        assured_low_r  <= LOW_W'(lookup_assured_r) + i_sla_read_entry.assured_rate * elapsed_low;
        peak_low_r     <= LOW_W'(lookup_peak_r) + i_sla_read_entry.peak_rate * elapsed_low;
        assured_high_r <= i_sla_read_entry.assured_rate * elapsed_high;
        peak_high_r    <= i_sla_read_entry.peak_rate * elapsed_high;
      end else begin
        assured_low_r  <= LOW_W'(i_sla_read_entry.assured_depth);
        peak_low_r     <= LOW_W'(i_sla_read_entry.peak_depth);
        assured_high_r <= '0;
        peak_high_r    <= '0;
      end
    end
  end

  // Stage 3: join the halves and cap at the depth
  assign assured_sum = SUM_W'(assured_low_r) + SUM_W'({assured_high_r, SPLIT_W'(0)});
  assign peak_sum = SUM_W'(peak_low_r) + SUM_W'({peak_high_r, SPLIT_W'(0)});

  assign assured_tokens = (assured_sum > SUM_W'(lookup_sla_r.assured_depth)) ?
                          lookup_sla_r.assured_depth : assured_sum[DEPTH_W-1:0];
  assign peak_tokens    = (peak_sum > SUM_W'(lookup_sla_r.peak_depth)) ?
                          lookup_sla_r.peak_depth : peak_sum[DEPTH_W-1:0];

  always_comb begin
    lookup_write_entry = '0;
    if (lookup_sla_r.enable) begin
      lookup_write_entry.used           = 1'b1;
      lookup_write_entry.stamp          = lookup_frame_r[3];
      lookup_write_entry.assured_tokens = assured_tokens;
      lookup_write_entry.peak_tokens    = peak_tokens;
    end
  end

  assign o_entitle_valid          = lookup_stage_valid_r[STAGES];
  assign o_entitle_port           = lookup_stage_port_r[STAGES];
  assign o_entitle_alloc          = lookup_stage_alloc_r[STAGES];
  assign o_entitle.sla            = lookup_sla_r;
  assign o_entitle.assured_tokens = assured_tokens;
  assign o_entitle.peak_tokens    = peak_tokens;
  assign o_entitle_bad            = lookup_sla_bad_r;

  // ===========================================================================
  // Debit pipeline
  // ===========================================================================

  credit_entry_t               debit_entry;
  credit_entry_t               debit_result;
  credit_entry_t               debit_result_r  [STAGES:2];
  logic          [DEPTH_W-1:0] debit_assured_r;
  logic          [DEPTH_W-1:0] debit_peak_r;

  always_ff @(posedge i_clk) begin
    if (i_enable && debit_take) begin
      debit_assured_r <= i_debit.assured_words;
      debit_peak_r    <= i_debit.peak_words;
    end
  end

  // Stage 1: subtract, not below 0. An uncorrectable entry is written back
  // as the zero entry.
  assign debit_entry = ram_read_entry[debit_stage_port_r[1]];

  always_comb begin
    debit_result = debit_entry;
    if (ram_read_bad[debit_stage_port_r[1]]) begin
      debit_result = '0;
    end else if (debit_entry.used) begin
      debit_result.assured_tokens = (debit_entry.assured_tokens > debit_assured_r) ?
                                    debit_entry.assured_tokens - debit_assured_r : '0;
      debit_result.peak_tokens    = (debit_entry.peak_tokens > debit_peak_r) ?
                                    debit_entry.peak_tokens - debit_peak_r : '0;
    end
  end

  // Stages 2 and 3 hold the result, so every write lands 3 cycles after its
  // read and the RAM sees one write per cycle.
  always_ff @(posedge i_clk) begin
    if (i_enable && debit_stage_valid_r[1]) begin
      debit_result_r[2] <= debit_result;
    end
    if (i_enable && debit_stage_valid_r[2]) begin
      debit_result_r[3] <= debit_result_r[2];
    end
  end

  assign debit_write_entry = debit_result_r[3];

  // ===========================================================================
  // Host reads
  // ===========================================================================

  credit_entry_t host_entry;
  logic          host_answer_word_r;
  logic          host_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_pending_r <= 1'b0;
      host_answer_r  <= 1'b0;
    end else if (i_enable) begin
      host_answer_r <= host_pending_r;
      if (|host_take) begin
        host_pending_r <= 1'b1;
      end else if (host_pending_r) begin
        host_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable && (|host_take)) begin
      host_answer_port_r <= i_host_read_port;
      host_answer_word_r <= i_host_read_word;
    end
  end

  assign host_entry = ram_read_entry[host_answer_port_r];

  always_ff @(posedge i_clk) begin
    if (i_enable && host_pending_r) begin
      host_error_r <= ram_read_bad[host_answer_port_r];
      if (ram_read_bad[host_answer_port_r]) begin
        o_host_read_data <= '0;
      end else if (host_answer_word_r) begin
        o_host_read_data <= {host_entry.stamp[APB_DATA_W-DEPTH_W-1:0], host_entry.peak_tokens};
      end else begin
        o_host_read_data <= {
          host_entry.used, (APB_DATA_W - DEPTH_W - 1)'(0), host_entry.assured_tokens
        };
      end
    end
  end

  assign o_host_read_done  = host_answer_r;
  assign o_host_read_error = host_answer_r && host_error_r;

  // ===========================================================================
  // Error report
  // ===========================================================================

  gdb_ecc_report #(
      .RAMS         (PORTS),
      .LANES        (1),
      .ADDR_W       (INDEX_W),
      .INSTANCE_BASE(CREDIT_INSTANCE)
  ) u_report (
      .i_counted           (count_report_r),
      .i_addr              (count_index_r),
      .i_corrected         (count_corrected_r),
      .i_uncorrectable     (count_bad_r),
      .i_scrub_write       (scrub_write),
      .o_ecc_corrected     (o_ecc_corrected),
      .o_ecc_uncorrectable (o_ecc_uncorrectable),
      .o_ecc_first_valid   (o_ecc_first_valid),
      .o_ecc_first_instance(o_ecc_first_instance),
      .o_ecc_first_word    (o_ecc_first_word),
      .o_ecc_first_lane    (o_ecc_first_lane),
      .o_scrub_writes      (o_scrub_writes)
  );

  assign o_inject_done = |inject_done;

  // ===========================================================================
  // Activity
  // ===========================================================================

  // Every cycle that changes a flop or reaches a credit RAM: a request or
  // strobe taken, a stage in flight, a waiting host read or the sweep
  assign o_active = init_active || lookup_take || debit_take || (|lookup_stage_valid_r)
                    || (|debit_stage_valid_r) || i_host_read_valid || host_pending_r
                    || host_answer_r || (|cutoff) || i_scrub_slot || (|count_wait_r)
                    || (|count_report_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic lookup_hazard;

  always_comb begin
    lookup_hazard = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      if (lookup_stage_valid_r[stage] && (lookup_stage_port_r[stage] == i_lookup_port)
          && (lookup_stage_alloc_r[stage] == i_lookup_alloc)) begin
        lookup_hazard = 1'b1;
      end
      if (debit_stage_valid_r[stage] && (debit_stage_port_r[stage] == i_lookup_port)
          && (debit_stage_alloc_r[stage] == i_lookup_alloc)) begin
        lookup_hazard = 1'b1;
      end
    end
  end

  a_lookup_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> !init_active)
  else $error("gdb_credit_engine: lookup during the initialization sweep");

  a_lookup_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_valid |-> !lookup_hazard)
  else $error("gdb_credit_engine: lookup of allocation %0d while it is in flight", i_lookup_alloc);

  a_lookup_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_lookup_valid |-> (32'(i_lookup_port) < PORTS) && (32'(i_lookup_alloc) < ALLOCS))
  else $error("gdb_credit_engine: lookup out of range");

  a_debit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_debit_valid |-> (32'(i_debit_port) < PORTS) && (32'(i_debit.alloc) < ALLOCS))
  else $error("gdb_credit_engine: debit out of range");

  a_debit_held :
  assert property (@(posedge i_clk) i_rst_n && i_debit_valid && !o_debit_ready
                   |=> !i_rst_n || (i_debit_valid && $stable(
      i_debit
  ) && $stable(
      i_debit_port
  )))
  else $error("gdb_credit_engine: debit changed before it was taken");

  a_enabled_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_active |-> i_enable)
  else $error("gdb_credit_engine: active while the enable is low");

  a_awake_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable |-> !i_sleep_credit)
  else $error("gdb_credit_engine: credit RAMs asleep while the engine is enabled");

  a_entitle_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_entitle_valid |-> (o_entitle.assured_tokens <= o_entitle.sla.assured_depth)
                                       && (o_entitle.peak_tokens <= o_entitle.sla.peak_depth))
  else $error("gdb_credit_engine: tokens above the bucket depth");

`endif

endmodule
