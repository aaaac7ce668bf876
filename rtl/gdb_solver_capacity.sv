// =============================================================================
// gdb_solver_capacity.sv : per-port window scan at the cutoff
// =============================================================================

module gdb_solver_capacity
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter  int unsigned WINDOWS   = WINDOWS_PER_PORT,
    parameter  int unsigned FRAME     = FRAME_WORDS,
    parameter  int unsigned LIST_SIZE = GRANTS_PER_LIST,
    parameter  int unsigned PROFILES  = PROFILES_PER_PORT,
    localparam int unsigned INDEX_W   = (WINDOWS > 1) ? $clog2(WINDOWS) : 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic           [       SFC_W-1:0] i_count,
    input  logic           [      WORD_W-1:0] i_min_grant,
    input  logic           [             7:0] i_mgmt_words,
    input  logic           [      WORD_W-1:0] i_serial_size,
    input  logic           [      WORD_W-1:0] i_ranging_size,
    input  logic           [   SETTING_W-1:0] i_poll_slots,
    input  profile_entry_t [    PROFILES-1:0] i_profiles,
    input  logic           [       ALLOC_W:0] i_assured_allocs,
    input  logic           [             1:0] i_discovery_open,
    output logic           [     INDEX_W-1:0] o_window_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // The scan needs neither the kind nor the allocation of a window
    input  window_entry_t                     i_window_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              o_ready,
    output logic           [       SFC_W-1:0] o_frame,
    output logic signed    [      POOL_W-1:0] o_free,
    output logic           [WORK_COUNT_W-1:0] o_extra_limit
);

  typedef enum logic [2:0] {
    SCAN_IDLE,
    SCAN_READ,
    SCAN_WAIT,
    SCAN_CLOSE,
    SCAN_DONE
  } scan_state_e;

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(WINDOWS - 1);

  scan_state_e                      state_r;
  logic        [       INDEX_W-1:0] index_r;
  logic                             entry_valid_r;
  logic        [         SFC_W-1:0] frame_r;
  logic        [        POOL_W-1:0] reserved_r;
  logic        [        POOL_W-1:0] split_words_r;
  logic        [WINDOW_COUNT_W-1:0] windows_r;
  logic        [WINDOW_COUNT_W-1:0] splits_r;
  logic                             any_reserved_r;
  logic        [          WORD_W:0] previous_end_r;
  logic        [        WORD_W-1:0] split_unit_r;
  logic signed [        POOL_W-1:0] free_r;
  logic        [  WORK_COUNT_W-1:0] extra_limit_r;

  logic                             scan_idle;
  logic        [       PHASE_W-1:0] phase_mask;
  logic                             reserved;
  logic        [          WORD_W:0] window_end;
  logic                             new_run;
  logic        [        WORD_W-1:0] max_overhead;
  logic        [        WORD_W-1:0] overhead;
  logic        [               1:0] open_count;
  logic        [        POOL_W-1:0] discovery_words;
  logic signed [        POOL_W-1:0] free_nxt;
  logic signed [  WORK_COUNT_W+2:0] entries_left;

  // ===========================================================================
  // Window read
  // ===========================================================================

  assign o_window_index = index_r;
  assign scan_idle = (state_r == SCAN_IDLE) || (state_r == SCAN_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SCAN_IDLE;
      index_r       <= '0;
      entry_valid_r <= 1'b0;
    end else begin
      entry_valid_r <= (state_r == SCAN_READ);
      case (state_r)
        SCAN_IDLE, SCAN_DONE: begin
          if (i_start) begin
            state_r <= SCAN_READ;
            index_r <= '0;
          end
        end
        SCAN_READ: begin
          if (index_r == LAST_INDEX) begin
            state_r <= SCAN_WAIT;
          end else begin
            index_r <= index_r + 1'b1;
          end
        end
        SCAN_WAIT: begin
          state_r <= SCAN_CLOSE;
        end
        default: begin
          state_r <= SCAN_DONE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Reserved windows and split points
  // ===========================================================================

  // Largest profile overhead
  always_comb begin
    max_overhead = '0;
    for (int unsigned profile = 0; profile < PROFILES; profile++) begin
      overhead = profile_overhead(i_profiles[profile]);
      if (overhead > max_overhead) begin
        max_overhead = overhead;
      end
    end
  end

  assign phase_mask = PHASE_W'((8'd1 << i_window_entry.period_log2) - 8'd1);
  assign reserved = i_window_entry.enable
      && (((frame_r[PHASE_W-1:0] ^ i_window_entry.phase) & phase_mask) == '0);
  assign window_end = {1'b0, i_window_entry.start} + {1'b0, i_window_entry.size};
  assign new_run = !any_reserved_r || ({1'b0, i_window_entry.start} != previous_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_reserved_r <= 1'b0;
    end else if (i_start && scan_idle) begin
      any_reserved_r <= 1'b0;
    end else if (entry_valid_r && reserved) begin
      any_reserved_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && scan_idle) begin
      frame_r       <= i_count + 1'b1;
      reserved_r    <= '0;
      split_words_r <= '0;
      windows_r     <= '0;
      splits_r      <= '0;
      // Split reserve of one point
      split_unit_r  <= max_overhead + WORD_W'(i_mgmt_words) + i_min_grant - 1'b1;
    end else if (entry_valid_r) begin
      if (i_window_entry.enable) begin
        windows_r <= windows_r + 1'b1;
      end
      if (reserved) begin
        reserved_r     <= reserved_r + POOL_W'(i_window_entry.size);
        previous_end_r <= window_end;
        if (new_run) begin
          splits_r      <= splits_r + 1'b1;
          split_words_r <= split_words_r + POOL_W'(split_unit_r);
        end
      end
    end
  end

  // ===========================================================================
  // Free capacity and extra-only entries
  // ===========================================================================

  // The discovery flags are valid from the cycle after the cutoff, so they
  // are taken only when the scan closes.
  assign open_count = 2'(i_discovery_open[0]) + 2'(i_discovery_open[1]);
  assign discovery_words = (i_discovery_open[0] ? POOL_W'(i_serial_size) : '0)
      + (i_discovery_open[1] ? POOL_W'(i_ranging_size) : '0)
      + (open_count[0] ? POOL_W'(split_unit_r) : '0)
      + (open_count[1] ? POOL_W'({split_unit_r, 1'b0}) : '0);

  assign free_nxt = POOL_W'(FRAME) - reserved_r - split_words_r - discovery_words;

  // An open discovery window is a split point (S) and a grant (D)
  assign entries_left = (WORK_COUNT_W + 3)'(LIST_SIZE) - (WORK_COUNT_W + 3)'(windows_r)
      - (WORK_COUNT_W + 3)'(splits_r) - (WORK_COUNT_W + 3)'(open_count)
      - (WORK_COUNT_W + 3)'(open_count)
      - (WORK_COUNT_W + 3)'(i_assured_allocs) - (WORK_COUNT_W + 3)'(i_poll_slots);

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_CLOSE) begin
      free_r        <= free_nxt;
      extra_limit_r <= entries_left[WORK_COUNT_W+2] ? '0 : WORK_COUNT_W'(entries_left);
    end
  end

  assign o_ready       = (state_r == SCAN_DONE);
  assign o_frame       = frame_r;
  assign o_free        = free_r;
  assign o_extra_limit = extra_limit_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_start_not_scanning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> scan_idle)
  else $error("gdb_solver_capacity: cutoff while a scan runs");

  a_window_end_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   entry_valid_r && reserved |-> (window_end <= (WORD_W + 1)'(FRAME)))
  else $error("gdb_solver_capacity: reserved window leaves the frame");
`endif

endmodule
