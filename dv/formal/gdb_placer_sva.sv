// =============================================================================
// gdb_placer_sva.sv : burst order, frame bound and list completeness checks
// =============================================================================

module gdb_placer_sva
  import gdb_pkg::*;
  import gdb_placement_pkg::*;
#(
    parameter  int unsigned PORTS        = NUM_PORTS,
    parameter  int unsigned FRAME        = FRAME_WORDS,
    parameter  int unsigned WINDOWS      = WINDOWS_PER_PORT,
    parameter  int unsigned PROFILES     = PROFILES_PER_PORT,
    parameter  int unsigned LIST_ENTRIES = GRANTS_PER_LIST,
    localparam int unsigned PORT_SEL_W   = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned COUNT_W      = $clog2(LIST_ENTRIES + 1)
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        solve_begin,
    input logic                                        stop,
    input logic           [  PORT_W-1:0]               i_solve_port,
    input logic                                        i_record_valid,
    input logic                                        o_record_ready,
    input grant_record_t                               i_record,
    input frame_status_t  [   PORTS-1:0]               i_frame_status,
    input port_cfg_t      [   PORTS-1:0]               i_port_cfg,
    input profile_entry_t [   PORTS-1:0][PROFILES-1:0] i_profiles,
    input logic           [   PORTS-1:0]               i_serial_open,
    input logic           [   PORTS-1:0]               i_ranging_open,
    input logic                                        o_window_read,
    input logic           [WINDOW_W-1:0]               o_window_read_index,
    input window_entry_t                               i_window_entry,
    input logic                                        i_window_read_bad,
    input logic                                        o_onu_read,
    input logic                                        i_onu_read_bad,
    input logic                                        o_list_write,
    input logic                                        i_list_write_ready,
    input logic           [ ENTRY_W-1:0]               o_list_write_index,
    input list_entry_t                                 o_list_write_entry,
    input logic                                        o_list_done,
    input logic           [ COUNT_W-1:0]               o_list_done_count,
    input logic           [   PORTS-1:0]               o_fault
);

  localparam int unsigned SUM_W = 32;

  // ===========================================================================
  // Solve context
  // ===========================================================================

  logic           [   SFC_W-1:0] frame_r;
  logic           [  WORD_W-1:0] mgmt_words_r;
  logic           [  WORD_W-1:0] serial_start_r;
  logic           [  WORD_W-1:0] serial_size_r;
  logic           [  WORD_W-1:0] ranging_start_r;
  logic           [  WORD_W-1:0] ranging_size_r;
  logic                          serial_open_r;
  logic                          ranging_open_r;
  profile_entry_t [PROFILES-1:0] profiles_r;
  port_cfg_t                     start_cfg;

  assign start_cfg = i_port_cfg[PORT_SEL_W'(i_solve_port)];

  always_ff @(posedge i_clk) begin
    if (solve_begin) begin
      frame_r         <= i_frame_status[PORT_SEL_W'(i_solve_port)].count + 1'b1;
      mgmt_words_r    <= WORD_W'(start_cfg.mgmt_words);
      serial_start_r  <= start_cfg.serial_start;
      serial_size_r   <= start_cfg.serial_size;
      ranging_start_r <= start_cfg.ranging_start;
      ranging_size_r  <= start_cfg.ranging_size;
      serial_open_r   <= i_serial_open[PORT_SEL_W'(i_solve_port)];
      ranging_open_r  <= i_ranging_open[PORT_SEL_W'(i_solve_port)];
      profiles_r      <= i_profiles[PORT_SEL_W'(i_solve_port)];
    end
  end

  // ===========================================================================
  // Window table as read by the walk
  // ===========================================================================

  logic                         window_wait_r;
  logic          [WINDOW_W-1:0] window_wait_index_r;
  window_entry_t                windows_r           [WINDOWS];
  logic          [ WINDOWS-1:0] windows_enabled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      window_wait_r     <= 1'b0;
      windows_enabled_r <= '0;
    end else begin
      window_wait_r <= o_window_read;
      if (window_wait_r && (32'(window_wait_index_r) < WINDOWS)) begin
        windows_enabled_r[window_wait_index_r] <= i_window_entry.enable && !i_window_read_bad;
      end
    end
    window_wait_index_r <= o_window_read_index;
    if (window_wait_r && (32'(window_wait_index_r) < WINDOWS)) begin
      windows_r[window_wait_index_r] <= i_window_entry;
    end
  end

  // A solve that reads a bad window word or ONU entry leaves out entries and
  // records by design (specification, section 18.6).
  logic onu_wait_r;
  logic unreadable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      onu_wait_r   <= 1'b0;
      unreadable_r <= 1'b0;
    end else begin
      onu_wait_r <= o_onu_read;
      if ((window_wait_r && i_window_read_bad) || (onu_wait_r && i_onu_read_bad)) begin
        unreadable_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Records of the solve
  // ===========================================================================

  logic             session_r;
  logic             fault_seen_r;
  logic             record_take;
  logic [SUM_W-1:0] record_words_r;

  assign record_take = i_record_valid && o_record_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      session_r      <= 1'b0;
      fault_seen_r   <= 1'b0;
      record_words_r <= '0;
    end else if (solve_begin) begin
      session_r      <= 1'b1;
      fault_seen_r   <= 1'b0;
      record_words_r <= record_take ? SUM_W'(i_record.words) : '0;
    end else begin
      if (record_take && session_r) begin
        record_words_r <= record_words_r + SUM_W'(i_record.words);
        if (i_record.last) begin
          session_r <= 1'b0;
        end
      end
      if (stop) begin
        session_r <= 1'b0;
      end
      if (o_fault != '0) begin
        fault_seen_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Entries written
  // ===========================================================================

  grant_t                      grant;
  window_entry_t               window;
  logic                        write_take;
  logic                        occupies;
  logic          [  SUM_W-1:0] header_words;
  logic          [  SUM_W-1:0] occupied_start;
  logic          [  SUM_W-1:0] occupied_end;
  logic          [  SUM_W-1:0] last_end_r;
  logic          [  SUM_W-1:0] writes_r;
  logic          [  SUM_W-1:0] dynamic_words_r;
  logic          [WINDOWS-1:0] windows_seen_r;
  logic                        serial_seen_r;
  logic                        ranging_seen_r;
  logic                        window_in_table;

  assign grant           = o_list_write_entry.grant;
  assign write_take      = o_list_write && i_list_write_ready;
  assign window_in_table = 32'(o_list_write_entry.window) < WINDOWS;
  assign window          = windows_r[window_in_table?o_list_write_entry.window : '0];

  always_comb begin
    header_words   = '0;
    occupies       = 1'b1;
    occupied_start = SUM_W'(o_list_write_entry.rx_position);
    occupied_end   = SUM_W'(o_list_write_entry.rx_position) + SUM_W'(grant.size);
    case (grant.kind)
      GRANT_DYNAMIC: begin
        if (grant.first_of_burst) begin
          header_words = SUM_W'(profile_overhead(profiles_r[grant.profile])) +
              (grant.mgmt ? SUM_W'(mgmt_words_r) : '0);
        end
        occupied_start = SUM_W'(o_list_write_entry.rx_position) - header_words;
      end
      GRANT_WINDOW: begin
        occupies = window_reserved(frame_r[PHASE_W-1:0], window.period_log2, window.phase);
        occupied_start = SUM_W'(window.start);
        occupied_end = SUM_W'(window.start) + SUM_W'(window.size);
      end
      GRANT_SERIAL: begin
        occupied_start = SUM_W'(serial_start_r);
        occupied_end   = SUM_W'(serial_start_r) + SUM_W'(serial_size_r);
      end
      default: begin
        occupied_start = SUM_W'(ranging_start_r);
        occupied_end   = SUM_W'(ranging_start_r) + SUM_W'(ranging_size_r);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || solve_begin) begin
      last_end_r      <= '0;
      writes_r        <= '0;
      dynamic_words_r <= '0;
      windows_seen_r  <= '0;
      serial_seen_r   <= 1'b0;
      ranging_seen_r  <= 1'b0;
    end else if (write_take) begin
      writes_r <= writes_r + 1'b1;
      if (occupies) begin
        last_end_r <= occupied_end;
      end
      case (grant.kind)
        GRANT_DYNAMIC: dynamic_words_r <= dynamic_words_r + SUM_W'(grant.size);
        GRANT_WINDOW: begin
          if (window_in_table) begin
            windows_seen_r[o_list_write_entry.window] <= 1'b1;
          end
        end
        GRANT_SERIAL: serial_seen_r <= 1'b1;
        default: ranging_seen_r <= 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_abandon_stops :
  assert property (@(posedge i_clk) i_rst_n && stop |=> !o_list_write && !o_list_done)
  else $error("gdb_placer_sva: list written or completed after an abandon");

  a_write_next_index :
  assert property (@(posedge i_clk) i_rst_n && o_list_write |-> SUM_W'(o_list_write_index) == writes_r)
  else $error("gdb_placer_sva: entry %0d written out of order", o_list_write_index);

  a_burst_after_previous :
  assert property (@(posedge i_clk) i_rst_n && write_take && occupies
                   |-> (SUM_W'(o_list_write_entry.rx_position) >= header_words)
                   && (occupied_start >= last_end_r))
  else $error("gdb_placer_sva: entry %0d overlaps the span written before it", o_list_write_index);

  a_burst_in_frame :
  assert property (@(posedge i_clk) i_rst_n && write_take && occupies |-> occupied_end <= FRAME)
  else $error("gdb_placer_sva: entry %0d ends past the frame", o_list_write_index);

  a_window_once :
  assert property (@(posedge i_clk) i_rst_n && write_take && (grant.kind == GRANT_WINDOW)
                   |-> window_in_table && windows_enabled_r[o_list_write_entry.window]
                   && !windows_seen_r[o_list_write_entry.window])
  else $error("gdb_placer_sva: window %0d written twice or not enabled", o_list_write_entry.window);

  a_serial_once :
  assert property (@(posedge i_clk) i_rst_n && write_take && (grant.kind == GRANT_SERIAL)
                   |-> serial_open_r && !serial_seen_r)
  else $error("gdb_placer_sva: serial-number window written twice or not open");

  a_ranging_once :
  assert property (@(posedge i_clk) i_rst_n && write_take && (grant.kind == GRANT_RANGING)
                   |-> ranging_open_r && !ranging_seen_r)
  else $error("gdb_placer_sva: ranging window written twice or not open");

  a_list_count :
  assert property (@(posedge i_clk) i_rst_n && o_list_done |-> SUM_W'(o_list_done_count) == writes_r)
  else $error("gdb_placer_sva: list count %0d for %0d writes", o_list_done_count, writes_r);

  // A solve with a fault has broken the configuration rules, and its list
  // is short by design.
  a_list_complete :
  assert property (@(posedge i_clk) i_rst_n && o_list_done && !fault_seen_r && !unreadable_r
                   |-> (windows_seen_r == windows_enabled_r) && (serial_seen_r == serial_open_r)
                   && (ranging_seen_r == ranging_open_r))
  else $error("gdb_placer_sva: completed list misses a reserved item");

  a_words_placed :
  assert property (@(posedge i_clk) i_rst_n && o_list_done && !fault_seen_r && !unreadable_r
                   |-> dynamic_words_r >= record_words_r)
  else
    $error(
        "gdb_placer_sva: completed list holds %0d of %0d record words",
        dynamic_words_r,
        record_words_r
    );

endmodule

bind gdb_placer gdb_placer_sva #(
    .PORTS       (PORTS),
    .FRAME       (FRAME),
    .WINDOWS     (WINDOWS),
    .PROFILES    (PROFILES),
    .LIST_ENTRIES(LIST_ENTRIES)
) u_placer_sva (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .solve_begin        (solve_begin),
    .stop               (stop),
    .i_solve_port       (i_solve_port),
    .i_record_valid     (i_record_valid),
    .o_record_ready     (o_record_ready),
    .i_record           (i_record),
    .i_frame_status     (i_frame_status),
    .i_port_cfg         (i_port_cfg),
    .i_profiles         (i_profiles),
    .i_serial_open      (i_serial_open),
    .i_ranging_open     (i_ranging_open),
    .o_window_read      (o_window_read),
    .o_window_read_index(o_window_read_index),
    .i_window_entry     (i_window_entry),
    .i_window_read_bad  (i_window_read_bad),
    .o_onu_read         (o_onu_read),
    .i_onu_read_bad     (i_onu_read_bad),
    .o_list_write       (o_list_write),
    .i_list_write_ready (i_list_write_ready),
    .o_list_write_index (o_list_write_index),
    .o_list_write_entry (o_list_write_entry),
    .o_list_done        (o_list_done),
    .o_list_done_count  (o_list_done_count),
    .o_fault            (o_fault)
);
