// =============================================================================
// tb_regs.sv : register and tables unit test against a reference model
// =============================================================================

`timescale 1ns / 1ps

// =============================================================================
// Reference model of one port's shadow bank and its commit checks
// =============================================================================

class regs_port_model;

  localparam int FRAME = 38880;
  localparam int GRANTS = 256;
  localparam int ALLOCS = 512;
  localparam int ONUS = 128;
  localparam int WINDOWS = 64;
  localparam int PROFILES = 4;
  localparam int BUDGET = 6000;
  localparam int CUTOFF_MIN = 4000;

  bit [31:0] settings      [      11];
  bit [31:0] profile       [PROFILES];
  bit [31:0] onu           [    ONUS];
  bit [31:0] sla           [  ALLOCS] [5];
  bit [31:0] window        [ WINDOWS] [2];

  // Live state seen by the check of live delays
  bit [16:0] live_eqd      [    ONUS];
  bit        live_ranged   [    ONUS];

  // Outcome of the last check
  int        error;
  int        entry;
  int        serial_start;
  int        ranging_start;
  int        ce_words      [  ALLOCS];

  // Phase entries of the last passed check (section 6.10)
  int        phase_log2;
  bit        phase_filled;
  longint    phase_free    [   128];
  int        phase_slots   [   128];

  function new();
    clear();
  endfunction

  function void clear();
    foreach (settings[i]) settings[i] = 0;
    foreach (profile[i]) profile[i] = 0;
    foreach (onu[i]) onu[i] = 0;
    foreach (sla[i, w]) sla[i][w] = 0;
    foreach (window[i, w]) window[i][w] = 0;
    foreach (live_eqd[i]) begin
      live_eqd[i]    = 0;
      live_ranged[i] = 0;
    end
  endfunction

  // Enabled allocations with an assured rate, 0 for a disabled port
  function int assured_allocs();
    int count;
    count = 0;
    if (!settings[0][0]) return 0;
    for (int a = 0; a < ALLOCS; a++) begin
      if (sla[a][0][31] && (sla[a][2][15:0] != 0)) count++;
    end
    return count;
  endfunction

  function int overhead(int p);
    return profile[p][7:0] + profile[p][15:8] + profile[p][23:16];
  endfunction

  function int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // First fit over sorted intervals, from the specification's placement rule
  function int place(int offset, int size, int starts[$], int ends[$]);
    int candidate;
    bit moved;
    candidate = offset;
    do begin
      moved = 0;
      foreach (starts[i]) begin
        if ((starts[i] < candidate + size) && (ends[i] > candidate)) begin
          candidate = ends[i];
          moved     = 1;
        end
      end
    end while (moved);
    return candidate;
  endfunction

  function void fail(int code, int index);
    if (error == 0) begin
      error = code;
      entry = index;
    end
  endfunction

  function void check();
    int cutoff, deadline, eqd_max, min_grant, report_words, mgmt_words;
    int poll_log2, assured_poll_log2, poll_slots, probe_words, discovery_period;
    int serial_offset, serial_size, ranging_offset, ranging_size;
    int h_max, period_max, window_count, assured_count;
    longint assured_sum, onu_cost, guarantee;
    bit has_assured[  ONUS];
    bit has_window [ALLOCS];
    int previous_start, previous_end;
    bit previous_valid;
    int starts[$];
    int ends[$];

    error             = 0;
    entry             = 0;
    serial_start      = 0;
    ranging_start     = 0;
    phase_log2        = 0;
    phase_filled      = settings[0][0];

    cutoff            = settings[1][15:0];
    deadline          = settings[1][31:16];
    eqd_max           = settings[2][16:0];
    min_grant         = settings[3][15:0];
    report_words      = settings[3][23:16];
    mgmt_words        = settings[3][31:24];
    poll_log2         = settings[4][3:0];
    assured_poll_log2 = settings[4][7:4];
    poll_slots        = settings[4][15:8];
    probe_words       = settings[5][15:0];
    discovery_period  = settings[6][7:0];
    serial_offset     = settings[7][15:0];
    serial_size       = settings[7][31:16];
    ranging_offset    = settings[8][15:0];
    ranging_size      = settings[8][31:16];

    if (!settings[0][0]) return;

    // Settings
    if ((cutoff < CUTOFF_MIN) || (deadline < cutoff + BUDGET)) fail(1, 0);
    else if (deadline > FRAME - GRANTS) fail(2, 0);
    else if (assured_poll_log2 > poll_log2) fail(3, 0);
    else if (min_grant == 0) fail(4, 0);
    else if ((discovery_period != 0) && ((serial_size == 0) || (ranging_size == 0))) fail(5, 0);
    if (error != 0) return;

    h_max = 0;
    for (int p = 0; p < PROFILES; p++) if (overhead(p) > h_max) h_max = overhead(p);

    // ONUs
    for (int o = 0; o < ONUS; o++) begin
      bit enabled;
      int wake_log2, wake_phase;
      enabled    = onu[o][31];
      wake_log2  = onu[o][19:16];
      wake_phase = onu[o][15:8];
      if (live_ranged[o] && (live_eqd[o] > eqd_max)) fail(6, o);
      else if (enabled && (overhead(onu[o][1:0]) == 0)) fail(7, o);
      else if (enabled && ((wake_log2 > 8) || (wake_phase >= (1 << wake_log2)))) fail(8, o);
      if (error != 0) return;
    end

    // Allocations
    assured_sum   = 0;
    onu_cost      = 0;
    assured_count = 0;
    foreach (has_assured[o]) has_assured[o] = 0;
    for (int a = 0; a < ALLOCS; a++) begin
      int o, tier, weight, rate;
      if (!sla[a][0][31]) continue;
      o      = sla[a][0][22:16];
      tier   = sla[a][0][29:28];
      weight = sla[a][3][31:24];
      rate   = sla[a][2][15:0];
      if (!onu[o][31]) fail(9, a);
      else if ((tier == 3) || ((tier != 0) && (weight == 0))) fail(10, a);
      if (error != 0) return;
      assured_sum += rate;
      if (rate != 0) begin
        assured_count++;
        if (!has_assured[o]) begin
          has_assured[o] = 1;
          onu_cost += overhead(onu[o][1:0]) + mgmt_words;
        end
      end
    end

    // Windows
    foreach (has_window[a]) has_window[a] = 0;
    previous_valid = 0;
    previous_start = 0;
    previous_end   = 0;
    period_max     = 0;
    window_count   = 0;
    foreach (ce_words[a]) ce_words[a] = -1;
    for (int w = 0; w < WINDOWS; w++) begin
      int start, size, alloc, phase, period, kind, o, payload, circuits;
      if (!window[w][1][31]) continue;
      start  = window[w][0][15:0];
      size   = window[w][0][31:16];
      alloc  = window[w][1][8:0];
      phase  = window[w][1][22:16];
      period = window[w][1][26:24];
      kind   = window[w][1][30];
      if (!sla[alloc][0][31]) begin
        fail(11, w);
        return;
      end
      o        = sla[alloc][0][22:16];
      circuits = sla[alloc][0][7:0];
      payload  = sla[alloc][4][15:0];
      if ((kind == 0) && (circuits != 0)) begin
        // Bytes of P frames of E1, plus the packet overhead, in words
        payload = circuits * ceil_div(32 * (1 << period) + sla[alloc][0][15:8], 4);
      end
      if (window[w][1][15:9] != o) fail(12, w);
      else if (has_window[alloc]) fail(13, w);
      else if (phase >= (1 << period)) fail(14, w);
      else if (previous_valid && (start < previous_start)) fail(15, w);
      else if (previous_valid && (start < previous_end)) fail(16, w);
      else if (start + size > FRAME) fail(17, w);
      else if (size < overhead(onu[o][1:0]) + payload) fail(18, w);
      if (error != 0) return;
      ce_words[alloc]   = ((kind == 0) && (circuits != 0)) ? ((payload > 65535) ? 65535 : payload) : 0;
      has_window[alloc] = 1;
      previous_valid = 1;
      previous_start = start;
      previous_end = start + size;
      window_count++;
      if (period > period_max) period_max = period;
      starts.push_back(start);
      ends.push_back(start + size);
    end

    // Discovery windows
    if (discovery_period != 0) begin
      serial_start = place(serial_offset, serial_size, starts, ends);
      if (serial_start + serial_size > FRAME) begin
        fail(19, 0);
        return;
      end
      starts.push_back(serial_start);
      ends.push_back(serial_start + serial_size);
      ranging_start = place(ranging_offset, ranging_size, starts, ends);
      if (ranging_start + ranging_size > FRAME) begin
        fail(19, 1);
        return;
      end
    end

    // Free capacity and slots of every frame phase
    guarantee = assured_sum + onu_cost +
        longint'(poll_slots) * ((report_words > probe_words ? report_words : probe_words) +
                                h_max + mgmt_words);
    for (int n = 0; n < (1 << period_max); n++) begin
      longint reserved, free_words;
      int runs, open, entries;
      bit run_valid;
      int run_end;
      reserved  = 0;
      runs      = 0;
      run_valid = 0;
      run_end   = 0;
      for (int w = 0; w < WINDOWS; w++) begin
        int start, size, phase, period;
        if (!window[w][1][31]) continue;
        start  = window[w][0][15:0];
        size   = window[w][0][31:16];
        phase  = window[w][1][22:16];
        period = window[w][1][26:24];
        if ((n % (1 << period)) != phase) continue;
        reserved += size;
        if (!(run_valid && (start == run_end))) runs++;
        run_valid = 1;
        run_end   = start + size;
      end
      open = (discovery_period != 0) ? 2 : 0;
      free_words = FRAME - reserved - ((discovery_period != 0) ? serial_size + ranging_size : 0) -
                   longint'(runs + open) * (h_max + mgmt_words + min_grant - 1);
      entries = window_count + runs + open + open + assured_count + poll_slots;
      if (guarantee > free_words) fail(20, n);
      else if (entries > GRANTS) fail(21, n);
      if (error != 0) return;
      phase_free[n] = FRAME - reserved - longint'(runs) * (h_max + mgmt_words + min_grant - 1);
      phase_slots[n] = window_count + runs;
    end
    phase_log2 = period_max;
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

// The register test is split into runs so that each needs at most half of
// its watchdog. ECC_TABLES runs the tests of the table RAMs' code, and
// otherwise PART selects the directed tests (0) or one half of the random
// commits (1 and 2), the second half followed by the tests that come after
// the random commits.
module tb_regs #(
    parameter bit    ECC_TABLES = 1'b0,
    parameter int    PART       = 0,
    parameter string NAME       = "tb_regs"
);

  import gdb_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int LIVE_READS = 4;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int RANDOM_COMMITS = 100;
  localparam int SWEEP = 512;
  localparam int TIMEOUT = 8192;
  localparam int CUTOFF_MIN = regs_port_model::CUTOFF_MIN;

  localparam int ADDR_ID = 'h00000;
  localparam int ADDR_VERSION = 'h00004;
  localparam int ADDR_SIZES0 = 'h00008;
  localparam int ADDR_SIZES1 = 'h0000C;
  localparam int ADDR_SIZES2 = 'h00010;
  localparam int ADDR_STATUS = 'h00014;
  localparam int ADDR_GLOBAL_IRQ = 'h00020;
  localparam int ADDR_GLOBAL_IRQ_MASK = 'h00024;
  localparam int ADDR_MALFORMED_HINTS = 'h00028;
  localparam int ADDR_ACTIVITY_CLEAR = 'h00030;
  localparam int ADDR_ACTIVITY = 'h00100;
  localparam int ADDR_SCRUB_INTERVAL = 'h00040;
  localparam int ADDR_ECC_CLEAR = 'h00044;
  localparam int ADDR_ECC_FIRST = 'h00048;
  localparam int ADDR_SCRUB_WRITES = 'h0004C;
  localparam int ADDR_ECC_TARGET = 'h00050;
  localparam int ADDR_ECC_INJECT = 'h00054;
  localparam int ADDR_ECC_COUNT = 'h00060;

  // Counting groups and the owner that reports each (section 18.9)
  localparam int GROUPS = 7;
  localparam int GROUP_OCCUPANCY = 0;
  localparam int GROUP_CREDIT = 1;
  localparam int GROUP_ESTIMATE = 2;
  localparam int GROUP_WORK = 3;
  localparam int GROUP_TABLES = 4;
  localparam int GROUP_LISTS = 5;
  localparam int GROUP_SUPERVISOR = 6;
  localparam int INSTANCES = 96;
  localparam int SCRUB_RESET = 75937;

  localparam int OFF_ENABLE = 'h000;
  localparam int OFF_PLACED = 'h030;
  localparam int OFF_EQD_LIMIT = 'h034;
  localparam int OFF_PORT_STATUS = 'h038;
  localparam int OFF_RANGING_RESULT = 'h03C;
  localparam int OFF_COMMIT = 'h040;
  localparam int OFF_COMMIT_STATUS = 'h044;
  localparam int OFF_RANGING_COMMAND = 'h048;
  localparam int OFF_IRQ_STATUS = 'h050;
  localparam int OFF_IRQ_MASK = 'h054;
  localparam int OFF_EVENT_COUNT = 'h080;
  localparam int OFF_PROFILE = 'h100;
  localparam int OFF_ONU = 'h400;
  localparam int OFF_WINDOW = 'h600;
  localparam int OFF_LIVE = 'h800;
  localparam int OFF_SUPERVISOR = 'hC00;
  localparam int OFF_OCCUPANCY = 'h1000;
  localparam int OFF_SLA = 'h4000;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic clk;
  logic rst_n;

  logic psel, penable, pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr, irq;

  logic init_sweep, init_done;
  logic [8:0] init_address;

  frame_status_t [P-1:0] frame_status;
  logic [P-1:0] solve_busy;
  logic [P-1:0] live_hold;
  logic active_tables_sleep, shadow_tables_sleep;
  logic commit_active, shadow_access;

  port_cfg_t [P-1:0] port_cfg;
  profile_entry_t [P-1:0][PROFILES_PER_PORT-1:0] profiles;
  logic [P-1:0] bank_swap, commit_busy;
  logic [P-1:0][ALLOCS_PER_PORT-1:0] alloc_enable, alloc_assured;
  logic [P-1:0][EQD_W-1:0] eqd_limit;
  logic [P-1:0][ALLOC_W:0] assured_allocs;

  logic sla_copy_valid, sla_copy_enable, sla_copy_reporting;
  logic [PORT_W-1:0] sla_copy_port, lc_copy_port;
  logic [ALLOC_W-1:0] sla_copy_alloc, lc_copy_alloc;
  logic [ONU_W-1:0] sla_copy_onu;
  logic lc_copy_valid;

  logic sla_read_valid;
  logic [PORT_W-1:0] sla_read_port;
  logic [ALLOC_W-1:0] sla_read_alloc;
  sla_entry_t sla_read_data;
  logic [1:0] onu_read_valid;
  logic [1:0][PORT_W-1:0] onu_read_port;
  logic [1:0][ONU_W-1:0] onu_read_index;
  onu_entry_t [1:0] onu_read_data;
  logic window_read_valid;
  logic [PORT_W-1:0] window_read_port;
  logic [WINDOW_W-1:0] window_read_index;
  window_entry_t window_read_data;
  logic phase_read_valid;
  logic [PORT_W-1:0] phase_read_port;
  logic [PHASE_W-1:0] phase_read_frame;
  logic [15:0] phase_read_free;
  logic [7:0] phase_read_slots;
  logic [P-1:0] fallback_read_valid;
  logic [P-1:0][ONU_W-1:0] fallback_read_onu;
  onu_entry_t [P-1:0] fallback_read_entry;

  // Uncorrectable flags of the table reads
  logic sla_read_bad;
  logic [1:0] onu_read_bad;
  logic window_read_bad;
  logic phase_read_bad;
  logic [P-1:0] fallback_read_bad;
  logic power_read_bad;

  logic [LIVE_READS-1:0] live_read_valid;
  logic [LIVE_READS-1:0][PORT_W-1:0] live_read_port;
  logic [LIVE_READS-1:0][ONU_W-1:0] live_read_onu;
  onu_live_t [LIVE_READS-1:0] live_read_data;
  logic [P-1:0] ranging_write_valid, ranging_write_ready, ranging_write_ranged;
  logic [P-1:0][ONU_W-1:0] ranging_write_onu, wake_write_onu;
  logic [P-1:0][EQD_W-1:0] ranging_write_eqd;
  logic [P-1:0] wake_write_valid, wake_write_ready, wake_write_awake;

  logic power_read_valid, power_read_ready;
  logic [PORT_W-1:0] power_read_port;
  logic [ONU_W-1:0] power_read_onu;
  onu_entry_t power_read_entry;
  onu_live_t power_read_live;

  logic [P-1:0] ranging_command_valid, ranging_command_ready;
  logic [ONU_W-1:0] ranging_command_onu;
  logic [P-1:0][31:0] ranging_result;
  logic [P-1:0][11:0] event_in;
  logic malformed_hint;

  logic host_read_valid;
  logic [2:0] host_read_target;
  logic [PORT_W-1:0] host_read_port;
  logic [8:0] host_read_index;
  logic host_read_word;
  logic [4:0] host_read_done;
  logic [4:0][31:0] host_read_data;
  logic [4:0] host_read_error;
  logic activity_clear;

  logic [31:0] scrub_interval;
  logic scrub_interval_write;
  logic scrub_slot;
  logic inject_valid;
  logic [6:0] inject_instance;
  logic [11:0] inject_word;
  logic [1:0] inject_lane;
  logic [6:0] inject_first;
  logic [6:0] inject_second;
  logic inject_two;

  // Reports of each counting group's owner, the tables group unused
  logic [GROUPS-1:0][4:0] ecc_corrected;
  logic [GROUPS-1:0][4:0] ecc_uncorrectable;
  logic [GROUPS-1:0] ecc_first_valid;
  logic [GROUPS-1:0][6:0] ecc_first_instance;
  logic [GROUPS-1:0][11:0] ecc_first_word;
  logic [GROUPS-1:0][1:0] ecc_first_lane;
  logic [GROUPS-1:0][4:0] ecc_scrub_writes;
  logic [GROUPS-1:0] ecc_inject_done;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  gdb_regs u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_psel                 (psel),
      .i_penable              (penable),
      .i_pwrite               (pwrite),
      .i_paddr                (paddr),
      .i_pwdata               (pwdata),
      .i_pstrb                (pstrb),
      .i_pprot                (pprot),
      .o_prdata               (prdata),
      .o_pready               (pready),
      .o_pslverr              (pslverr),
      .o_irq                  (irq),
      .o_init_sweep           (init_sweep),
      .o_init_address         (init_address),
      .o_init_done            (init_done),
      .i_frame_status         (frame_status),
      .i_solve_busy           (solve_busy),
      .i_live_hold            (live_hold),
      .i_active_tables_sleep  (active_tables_sleep),
      .i_shadow_tables_sleep  (shadow_tables_sleep),
      .o_commit_active        (commit_active),
      .o_shadow_access        (shadow_access),
      .o_port_cfg             (port_cfg),
      .o_profiles             (profiles),
      .o_bank_swap            (bank_swap),
      .o_commit_busy          (commit_busy),
      .o_alloc_enable         (alloc_enable),
      .o_alloc_assured        (alloc_assured),
      .o_eqd_limit            (eqd_limit),
      .o_assured_allocs       (assured_allocs),
      .o_sla_copy_valid       (sla_copy_valid),
      .o_sla_copy_port        (sla_copy_port),
      .o_sla_copy_alloc       (sla_copy_alloc),
      .o_sla_copy_enable      (sla_copy_enable),
      .o_sla_copy_onu         (sla_copy_onu),
      .o_sla_copy_reporting   (sla_copy_reporting),
      .o_lc_copy_valid        (lc_copy_valid),
      .o_lc_copy_port         (lc_copy_port),
      .o_lc_copy_alloc        (lc_copy_alloc),
      .i_sla_read_valid       (sla_read_valid),
      .i_sla_read_port        (sla_read_port),
      .i_sla_read_alloc       (sla_read_alloc),
      .o_sla_read_data        (sla_read_data),
      .o_sla_read_bad         (sla_read_bad),
      .i_onu_read_valid       (onu_read_valid),
      .i_onu_read_port        (onu_read_port),
      .i_onu_read_index       (onu_read_index),
      .o_onu_read_data        (onu_read_data),
      .o_onu_read_bad         (onu_read_bad),
      .i_window_read_valid    (window_read_valid),
      .i_window_read_port     (window_read_port),
      .i_window_read_index    (window_read_index),
      .o_window_read_data     (window_read_data),
      .o_window_read_bad      (window_read_bad),
      .i_phase_read_valid     (phase_read_valid),
      .i_phase_read_port      (phase_read_port),
      .i_phase_read_frame     (phase_read_frame),
      .o_phase_read_free      (phase_read_free),
      .o_phase_read_slots     (phase_read_slots),
      .o_phase_read_bad       (phase_read_bad),
      .i_fallback_read_valid  (fallback_read_valid),
      .i_fallback_read_onu    (fallback_read_onu),
      .o_fallback_read_entry  (fallback_read_entry),
      .o_fallback_read_bad    (fallback_read_bad),
      .i_live_read_valid      (live_read_valid),
      .i_live_read_port       (live_read_port),
      .i_live_read_onu        (live_read_onu),
      .o_live_read_data       (live_read_data),
      .i_ranging_write_valid  (ranging_write_valid),
      .o_ranging_write_ready  (ranging_write_ready),
      .i_ranging_write_onu    (ranging_write_onu),
      .i_ranging_write_eqd    (ranging_write_eqd),
      .i_ranging_write_ranged (ranging_write_ranged),
      .i_wake_write_valid     (wake_write_valid),
      .o_wake_write_ready     (wake_write_ready),
      .i_wake_write_onu       (wake_write_onu),
      .i_wake_write_awake     (wake_write_awake),
      .i_power_read_valid     (power_read_valid),
      .o_power_read_ready     (power_read_ready),
      .i_power_read_port      (power_read_port),
      .i_power_read_onu       (power_read_onu),
      .o_power_read_entry     (power_read_entry),
      .o_power_read_bad       (power_read_bad),
      .o_power_read_live      (power_read_live),
      .o_ranging_command_valid(ranging_command_valid),
      .i_ranging_command_ready(ranging_command_ready),
      .o_ranging_command_onu  (ranging_command_onu),
      .i_ranging_result       (ranging_result),
      .i_event                (event_in),
      .i_malformed_hint       (malformed_hint),
      .o_host_read_valid      (host_read_valid),
      .o_host_read_target     (host_read_target),
      .o_host_read_port       (host_read_port),
      .o_host_read_index      (host_read_index),
      .o_host_read_word       (host_read_word),
      .i_host_read_done       (host_read_done),
      .i_host_read_data       (host_read_data),
      .i_host_read_error      (host_read_error),
      .o_activity_clear       (activity_clear),
      .o_scrub_interval       (scrub_interval),
      .o_scrub_interval_write (scrub_interval_write),
      .i_scrub_slot           (scrub_slot),
      .o_inject_valid         (inject_valid),
      .o_inject_instance      (inject_instance),
      .o_inject_word          (inject_word),
      .o_inject_lane          (inject_lane),
      .o_inject_first         (inject_first),
      .o_inject_second        (inject_second),
      .o_inject_two           (inject_two),
      .i_ingress_inject_done          (ecc_inject_done[GROUP_OCCUPANCY]),
      .i_ingress_ecc_corrected        (ecc_corrected[GROUP_OCCUPANCY]),
      .i_ingress_ecc_uncorrectable    (ecc_uncorrectable[GROUP_OCCUPANCY]),
      .i_ingress_ecc_first_valid      (ecc_first_valid[GROUP_OCCUPANCY]),
      .i_ingress_ecc_first_instance   (ecc_first_instance[GROUP_OCCUPANCY]),
      .i_ingress_ecc_first_word       (ecc_first_word[GROUP_OCCUPANCY]),
      .i_ingress_ecc_first_lane       (ecc_first_lane[GROUP_OCCUPANCY]),
      .i_ingress_scrub_writes         (ecc_scrub_writes[GROUP_OCCUPANCY]),
      .i_credit_inject_done           (ecc_inject_done[GROUP_CREDIT]),
      .i_credit_ecc_corrected         (ecc_corrected[GROUP_CREDIT]),
      .i_credit_ecc_uncorrectable     (ecc_uncorrectable[GROUP_CREDIT]),
      .i_credit_ecc_first_valid       (ecc_first_valid[GROUP_CREDIT]),
      .i_credit_ecc_first_instance    (ecc_first_instance[GROUP_CREDIT]),
      .i_credit_ecc_first_word        (ecc_first_word[GROUP_CREDIT]),
      .i_credit_ecc_first_lane        (ecc_first_lane[GROUP_CREDIT]),
      .i_credit_scrub_writes          (ecc_scrub_writes[GROUP_CREDIT]),
      .i_monitor_inject_done          (ecc_inject_done[GROUP_ESTIMATE]),
      .i_monitor_ecc_corrected        (ecc_corrected[GROUP_ESTIMATE]),
      .i_monitor_ecc_uncorrectable    (ecc_uncorrectable[GROUP_ESTIMATE]),
      .i_monitor_ecc_first_valid      (ecc_first_valid[GROUP_ESTIMATE]),
      .i_monitor_ecc_first_instance   (ecc_first_instance[GROUP_ESTIMATE]),
      .i_monitor_ecc_first_word       (ecc_first_word[GROUP_ESTIMATE]),
      .i_monitor_ecc_first_lane       (ecc_first_lane[GROUP_ESTIMATE]),
      .i_monitor_scrub_writes         (ecc_scrub_writes[GROUP_ESTIMATE]),
      .i_solver_inject_done           (ecc_inject_done[GROUP_WORK]),
      .i_solver_ecc_corrected         (ecc_corrected[GROUP_WORK]),
      .i_solver_ecc_uncorrectable     (ecc_uncorrectable[GROUP_WORK]),
      .i_solver_ecc_first_valid       (ecc_first_valid[GROUP_WORK]),
      .i_solver_ecc_first_instance    (ecc_first_instance[GROUP_WORK]),
      .i_solver_ecc_first_word        (ecc_first_word[GROUP_WORK]),
      .i_solver_ecc_first_lane        (ecc_first_lane[GROUP_WORK]),
      .i_solver_scrub_writes          (ecc_scrub_writes[GROUP_WORK]),
      .i_grant_inject_done            (ecc_inject_done[GROUP_LISTS]),
      .i_grant_ecc_corrected          (ecc_corrected[GROUP_LISTS]),
      .i_grant_ecc_uncorrectable      (ecc_uncorrectable[GROUP_LISTS]),
      .i_grant_ecc_first_valid        (ecc_first_valid[GROUP_LISTS]),
      .i_grant_ecc_first_instance     (ecc_first_instance[GROUP_LISTS]),
      .i_grant_ecc_first_word         (ecc_first_word[GROUP_LISTS]),
      .i_grant_ecc_first_lane         (ecc_first_lane[GROUP_LISTS]),
      .i_grant_scrub_writes           (ecc_scrub_writes[GROUP_LISTS]),
      .i_supervisor_inject_done       (ecc_inject_done[GROUP_SUPERVISOR]),
      .i_supervisor_ecc_corrected     (ecc_corrected[GROUP_SUPERVISOR]),
      .i_supervisor_ecc_uncorrectable (ecc_uncorrectable[GROUP_SUPERVISOR]),
      .i_supervisor_ecc_first_valid   (ecc_first_valid[GROUP_SUPERVISOR]),
      .i_supervisor_ecc_first_instance(ecc_first_instance[GROUP_SUPERVISOR]),
      .i_supervisor_ecc_first_word    (ecc_first_word[GROUP_SUPERVISOR]),
      .i_supervisor_ecc_first_lane    (ecc_first_lane[GROUP_SUPERVISOR]),
      .i_supervisor_scrub_writes      (ecc_scrub_writes[GROUP_SUPERVISOR])
  );

  // ===========================================================================
  // Clock, bookkeeping and checks
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  regs_port_model model[P];
  int host_read_delay;
  int host_read_wait;
  bit host_read_bad;
  int swap_cycle[P];
  int live_delay_seen;
  int active_eqd_max[P];

  // Phase table of the active banks
  int     active_phase_log2  [P];
  bit     active_phase_filled[P];
  longint active_phase_free  [P] [128];
  int     active_phase_slots [P] [128];
  int outcome_count[22];
  int active_assured[P];

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Cycles of the last COMMIT write ended by PREADY, and of the walk
  longint commit_ready_cycle[P];
  longint walk_start_cycle;
  longint walk_done_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int port = 0; port < P; port++) begin
      if (bank_swap[port]) swap_cycle[port] = int'(cycle);
      if (psel && penable && pready && pwrite && pwdata[0]
          && (paddr == 20'(port_base(port) + OFF_COMMIT))) begin
        commit_ready_cycle[port] = longint'(cycle);
      end
    end
    if (u_dut.u_commit.o_walk_start) walk_start_cycle = longint'(cycle);
    if (u_dut.u_commit.i_walk_done) walk_done_cycle = longint'(cycle);
  end

  task automatic expect_true(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("tb_regs: %s", what);
    end
  endtask

  task automatic expect_equal(longint actual, longint expected, string what);
    if (actual == expected) begin
      passed++;
    end else begin
      failed++;
      $error("tb_regs: %s: got 0x%0h, expected 0x%0h", what, actual, expected);
    end
  endtask

  // Inputs change at the falling edge and outputs are sampled there.
  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // Owners of the host read windows answer after host_read_delay cycles, or
  // never when it is negative, with the error flag when host_read_bad is set.
  always @(negedge clk) begin
    host_read_done  = '0;
    host_read_error = '0;
    if (!rst_n || !host_read_valid) begin
      host_read_wait = 0;
    end else begin
      if ((host_read_delay >= 0) && (host_read_wait == host_read_delay)) begin
        host_read_done[host_read_target]  = 1'b1;
        host_read_error[host_read_target] = host_read_bad;
      end
      host_read_wait++;
    end
  end

  always_comb begin
    for (int target = 0; target < 5; target++) begin
      host_read_data[target] = {
        8'(target), 5'(host_read_port), host_read_index, 8'h5A, 1'b0, host_read_word
      };
    end
  end

  // ===========================================================================
  // Table RAM sleep and the power coordinator's activity inputs
  // ===========================================================================

  // The table groups sleep as the power coordinator drives them: awake in
  // the initialization sweep, while a commit runs, in every cycle in which
  // a reader of the active tables is enabled (here, its read cycle) and while
  // a host access to the shadow bank runs. A RAM access outside these fails
  // an assertion of the RAM wrapper, which ends the test.
  int sweep_left = SWEEP;
  bit tb_sweeping;
  bit readers_enabled;
  bit apb_access;
  bit commit_active_sampled;
  logic [P-1:0] commit_busy_sampled;
  int shadow_mismatches;
  int shadow_cycles;
  int commit_active_orphans;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_left <= SWEEP;
    end else if (sweep_left > 0) begin
      sweep_left <= sweep_left - 1;
    end
  end

  assign tb_sweeping = !rst_n || (sweep_left != 0);

  always_comb begin
    readers_enabled = sla_read_valid || (|onu_read_valid) || window_read_valid ||
                      (|fallback_read_valid) || power_read_valid ||
                      phase_read_valid;
    active_tables_sleep = !(tb_sweeping || commit_active || readers_enabled || scrub_slot);
    shadow_tables_sleep = !(tb_sweeping || shadow_access || commit_active || scrub_slot);
  end

  // Shadow registers (type S), profiles and the words of the shadow tables
  function automatic bit shadow_address(logic [19:0] address, bit write, logic [3:0] strobe);
    int offset;
    bit whole;
    if (address[19:18] != 2'b01) return 0;
    offset = int'(address[15:0]);
    whole  = !write || (strobe == 4'hF);
    if (offset <= 'h028) return 1;
    if ((offset >= OFF_PROFILE) && (offset < OFF_PROFILE + 4 * PROFILES_PER_PORT)) return 1;
    if ((offset >= OFF_ONU) && (offset < OFF_LIVE)) return whole;
    if ((offset >= OFF_SLA) && (offset < OFF_SLA + 32 * ALLOCS_PER_PORT)) begin
      return whole && ((offset % 32) < 20);
    end
    return 0;
  endfunction

  // APB access phase, from the cycle after the setup phase until PREADY
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_access <= 1'b0;
    end else if (!apb_access && psel && !pready) begin
      apb_access <= 1'b1;
    end else if (apb_access && pready) begin
      apb_access <= 1'b0;
    end
  end

  always @(posedge clk) begin
    bit expected;
    expected = apb_access && penable && !pready && !tb_sweeping &&
        shadow_address(paddr, pwrite, pstrb);
    if (rst_n && (shadow_access !== expected)) begin
      shadow_mismatches++;
      if (shadow_mismatches <= 5) begin
        $error("tb_regs: o_shadow_access %0b, expected %0b at 0x%05h", shadow_access, expected,
               paddr);
      end
    end
    if (rst_n && expected) shadow_cycles++;
    if (rst_n && commit_active && (commit_busy == '0)) commit_active_orphans++;
    if (apb_access && penable && !pready) begin
      commit_active_sampled <= commit_active;
      commit_busy_sampled   <= commit_busy;
    end
  end

  // ===========================================================================
  // Configuration copy and assured count checker
  // ===========================================================================

  // Each bank swap expects every SLA entry of the new bank in allocation
  // order, and every enabled latency-critical window in window order.
  int sla_copy_expected[P][$];
  int lc_copy_expected[P][$];
  int copy_errors[P];
  bit copy_open[P];
  bit commit_busy_seen[P];
  longint copy_swap_cycle[P];
  longint copy_last_cycle;
  int copy_words_seen;
  int copy_port_order[$];

  // Entries whose word 0 was made uncorrectable before the copy read it, so
  // that the copy stream sends them disabled
  bit copy_word0_bad[P][ALLOCS_PER_PORT];

  // Latency-critical windows whose word was made uncorrectable before the
  // copy read it, which the copy stream leaves out
  bit lc_window_bad[P][WINDOWS_PER_PORT];

  function automatic int sla_copy_word(int alloc, bit enable, int onu, bit reporting);
    return (alloc << 9) | (int'(enable) << 8) | (onu << 1) | int'(reporting);
  endfunction

  function automatic void copy_mismatch(int port, string what);
    copy_errors[port]++;
    if (copy_errors[port] <= 4) $error("tb_regs: port %0d copy stream: %s", port, what);
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < P; port++) begin
        sla_copy_expected[port].delete();
        lc_copy_expected[port].delete();
        copy_errors[port]      = 0;
        copy_open[port]        = 0;
        commit_busy_seen[port] = 0;
        active_assured[port]   = 0;
      end
    end else begin
      for (int port = 0; port < P; port++) begin
        if (bank_swap[port]) begin
          if ((sla_copy_expected[port].size() != 0) || (lc_copy_expected[port].size() != 0)) begin
            copy_mismatch(port, "swap before the previous copy ended");
          end
          sla_copy_expected[port].delete();
          lc_copy_expected[port].delete();
          for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
            sla_copy_expected[port].push_back(copy_word0_bad[port][a] ? sla_copy_word(a, 0, 0, 0) :
                                              sla_copy_word(
                                              a,
                                              model[port].sla[a][0][31],
                                              model[port].sla[a][0][22:16],
                                              model[port].sla[a][0][30]
                                              ));
          end
          for (int w = 0; w < WINDOWS_PER_PORT; w++) begin
            if (model[port].window[w][1][31] && model[port].window[w][1][30] &&
                !lc_window_bad[port][w]) begin
              lc_copy_expected[port].push_back(model[port].window[w][1][8:0]);
            end
          end
          copy_open[port]       = 1;
          copy_swap_cycle[port] = cycle;
          active_assured[port]  = model[port].assured_allocs();

          // The phase table of the new bank, from the check made before the
          // commit request, for every swap whichever test made it
          active_phase_log2[port]   = model[port].phase_log2;
          active_phase_filled[port] = model[port].phase_filled;
          for (int n = 0; n < (1 << model[port].phase_log2); n++) begin
            active_phase_free[port][n]  = model[port].phase_free[n];
            active_phase_slots[port][n] = model[port].phase_slots[n];
          end
          expect_equal(assured_allocs[port], active_assured[port], $sformatf(
                       "assured allocations of port %0d from the swap", port));
        end else if (assured_allocs[port] != active_assured[port]) begin
          expect_equal(assured_allocs[port], active_assured[port], $sformatf(
                       "assured allocations of port %0d held between swaps", port));
        end

        // The copy stream has ended when the commit reads done.
        if (copy_open[port] && commit_busy_seen[port] && !commit_busy[port]) begin
          expect_true(
              (copy_errors[port] == 0) && (sla_copy_expected[port].size() == 0) &&
                          (lc_copy_expected[port].size() == 0),
              $sformatf("copy stream of port %0d complete and in order", port));
          copy_open[port]   = 0;
          copy_errors[port] = 0;
        end
        commit_busy_seen[port] = commit_busy[port];
      end

      if (sla_copy_valid) begin
        int port, word;
        port = int'(sla_copy_port);
        word = sla_copy_word(sla_copy_alloc, sla_copy_enable, sla_copy_onu, sla_copy_reporting);
        copy_words_seen++;
        copy_last_cycle = cycle;
        if ((copy_port_order.size() == 0) || (copy_port_order[$] != port)) begin
          copy_port_order.push_back(port);
        end
        if (sla_copy_expected[port].size() == 0) begin
          copy_mismatch(port, $sformatf("SLA word 0x%0h without a swap", word));
        end else if (word != sla_copy_expected[port][0]) begin
          copy_mismatch(port, $sformatf(
                        "SLA word 0x%0h, expected 0x%0h", word, sla_copy_expected[port][0]));
          void'(sla_copy_expected[port].pop_front());
        end else begin
          void'(sla_copy_expected[port].pop_front());
        end
      end

      if (lc_copy_valid) begin
        int port;
        port = int'(lc_copy_port);
        copy_words_seen++;
        if (lc_copy_expected[port].size() == 0) begin
          copy_mismatch(port, $sformatf("latency-critical word %0d not expected", lc_copy_alloc));
        end else if (int'(lc_copy_alloc) != lc_copy_expected[port][0]) begin
          copy_mismatch(
              port, $sformatf(
              "latency-critical word %0d, expected %0d", lc_copy_alloc, lc_copy_expected[port][0]));
          void'(lc_copy_expected[port].pop_front());
        end else begin
          void'(lc_copy_expected[port].pop_front());
        end
      end
    end
  end

  // Wake sweep reads beside the random commits
  bit sweep_noise;

  // Copy words held for a host write, counted to show that the case is met
  int onu_copy_holds;
  int window_copy_holds;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_store.u_copy.onu_copy_blocked) onu_copy_holds++;
    if (rst_n && u_dut.u_store.u_copy.window_copy_blocked) window_copy_holds++;
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================

  task automatic apb(input bit write, input int address, input logic [31:0] wdata,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                     output int waits);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 20'(address);
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    step();
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      waits++;
      step();
    end
    rdata = prdata;
    error = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_word(int address, logic [31:0] data, bit expect_error = 0);
    logic [31:0] rdata;
    bit error;
    int waits;
    apb(1, address, data, 4'hF, rdata, error, waits);
    expect_equal(error, expect_error, $sformatf("write 0x%05h error", address));
  endtask

  task automatic read_word(int address, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    int waits;
    apb(0, address, 0, 4'h0, data, error, waits);
    expect_equal(error, expect_error, $sformatf("read 0x%05h error", address));
  endtask

  task automatic read_expect(int address, logic [31:0] expected, string what);
    logic [31:0] data;
    read_word(address, data);
    expect_equal(data, expected, what);
  endtask

  function automatic int port_base(int port);
    return 'h40000 + port * 'h10000;
  endfunction

  // ===========================================================================
  // Shadow bank writes, mirrored in the model
  // ===========================================================================

  task automatic set_setting(int port, int word, logic [31:0] value);
    logic [31:0] masks[11] = '{
        32'h1,
        32'hFFFFFFFF,
        32'h1FFFF,
        32'hFFFFFFFF,
        32'hFFFFFF,
        32'hFFFF,
        32'hFFFF,
        32'hFFFFFFFF,
        32'hFFFFFFFF,
        32'hFFFFFF,
        32'hFF
    };
    write_word(port_base(port) + 4 * word, value);
    model[port].settings[word] = value & masks[word];
  endtask

  task automatic set_profile(int port, int index, int guard, int preamble, int delimiter);
    logic [31:0] value;
    value = {8'd0, 8'(delimiter), 8'(preamble), 8'(guard)};
    write_word(port_base(port) + OFF_PROFILE + 4 * index, value);
    model[port].profile[index] = value;
  endtask

  task automatic set_onu(int port, int index, bit enable, int profile, int wake_log2 = 0,
                         int wake_phase = 0);
    logic [31:0] value;
    value = {enable, 11'd0, 4'(wake_log2), 8'(wake_phase), 6'd0, 2'(profile)};
    write_word(port_base(port) + OFF_ONU + 4 * index, value);
    model[port].onu[index] = value;
  endtask

  task automatic set_sla(int port, int alloc, bit enable, int onu, int tier = 0, int weight = 0,
                         int assured_rate = 0, int fixed_words = 0, int circuits = 0,
                         int ce_overhead = 0);
    logic [31:0] words[5];
    words[0] = {enable, 1'b1, 2'(tier), 5'd0, 7'(onu), 8'(ce_overhead), 8'(circuits)};
    words[1] = 32'h0000_1000;
    words[2] = {16'd2000, 16'(assured_rate)};
    words[3] = {8'(weight), 4'd0, 20'h2000};
    words[4] = 32'(fixed_words);
    for (int w = 0; w < 5; w++) begin
      write_word(port_base(port) + OFF_SLA + 32 * alloc + 4 * w, words[w]);
      model[port].sla[alloc][w] = words[w];
    end
  endtask

  // The ONU field names the allocation's ONU unless one is given.
  task automatic set_window(int port, int index, bit enable, int start, int size, int alloc,
                            int kind = 0, int period = 0, int phase = 0, int onu = -1);
    logic [31:0] words[2];
    if (onu < 0) onu = model[port].sla[alloc][0][22:16];
    words[0] = {16'(size), 16'(start)};
    words[1] = {enable, 1'(kind), 3'd0, 3'(period), 1'b0, 7'(phase), 7'(onu), 9'(alloc)};
    for (int w = 0; w < 2; w++) begin
      write_word(port_base(port) + OFF_WINDOW + 8 * index + 4 * w, words[w]);
      model[port].window[index][w] = words[w];
    end
  endtask

  task automatic set_live(int port, int onu, int eqd, bit ranged, bit expect_error = 0);
    write_word(port_base(port) + OFF_LIVE + 8 * onu, {7'd0, ranged, 7'd0, 17'(eqd)}, expect_error);
    if (!expect_error) begin
      model[port].live_eqd[onu]    = 17'(eqd);
      model[port].live_ranged[onu] = ranged;
    end
  endtask

  // A valid base configuration: timing, profiles, a few ONUs and allocations
  task automatic base_config(int port);
    set_setting(port, 0, 1);
    set_setting(port, 1, {16'd20000, 16'd4000});
    set_setting(port, 2, 2000);
    set_setting(port, 3, {8'd2, 8'd1, 16'd4});
    set_setting(port, 4, {8'd0, 8'd8, 4'd2, 4'd4});
    set_setting(port, 5, 8);
    set_setting(port, 6, 0);
    set_profile(port, 0, 4, 6, 2);
    set_profile(port, 1, 8, 10, 2);
    for (int o = 0; o < 4; o++) set_onu(port, o, 1, o % 2);
    set_sla(port, 0, 1, 0, 1, 10, 500);
    set_sla(port, 1, 1, 1, 2, 20, 0);
    set_sla(port, 2, 1, 2, 0, 0, 0, 200);
    set_sla(port, 3, 1, 3, 0, 0, 0, 0, 2, 16);
    set_window(port, 0, 1, 100, 300, 2, 0, 0, 0);
    set_window(port, 1, 1, 400, 200, 3, 0, 1, 1);
  endtask

  // ===========================================================================
  // Commit helpers
  // ===========================================================================

  task automatic commit_status(int port, output int state, output int step_code, output int error,
                               output int entry);
    logic [31:0] data;
    read_word(port_base(port) + OFF_COMMIT_STATUS, data);
    state     = data[1:0];
    step_code = data[3:2];
    error     = data[12:8];
    entry     = data[24:16];
    // With no other commit busy, the activity output follows this port's step.
    if ((commit_busy_sampled & ~(P'(1) << port)) == '0) begin
      expect_equal(commit_active_sampled, (state == 1) && (step_code != 0), $sformatf(
                   "commit activity in state %0d step %0d", state, step_code));
    end
  endtask

  task automatic wait_commit(int port, output int state, output int error, output int entry);
    int step_code;
    int polls;
    polls = 0;
    do begin
      commit_status(port, state, step_code, error, entry);
      polls++;
      if (state == 1) step(50);
    end while ((state == 1) && (polls < 5000));
  endtask

  // Commit and compare the outcome with the model. Ports are out of sync, so
  // a passed commit swaps at once.
  task automatic commit_and_check(int port, string what);
    int state, error, entry;
    model[port].check();
    write_word(port_base(port) + OFF_COMMIT, 1);
    wait_commit(port, state, error, entry);
    expect_equal(state, (model[port].error == 0) ? 2 : 3, {what, ": commit state"});
    expect_equal(error, model[port].error, {what, ": error code"});
    if (model[port].error == 0) active_eqd_max[port] = model[port].settings[2][16:0];
    outcome_count[model[port].error]++;
    expect_equal(assured_allocs[port], active_assured[port], {what, ": assured allocations"});
    expect_equal(entry, model[port].entry, {what, ": failing entry"});
    check_phases(port, what);
  endtask

  // Every phase of the active bank, and frames past the period that fold
  // onto them. A bank without a passed walk reads as empty.
  task automatic check_phases(int port, string what);
    int frames[$];
    int errors;
    for (int n = 0; n < (1 << active_phase_log2[port]); n++) frames.push_back(n);
    repeat (4) frames.push_back($urandom_range(0, 127));
    errors = 0;
    foreach (frames[i]) begin
      longint free_words;
      int     slots;
      int     n;
      n = frames[i] % (1 << active_phase_log2[port]);
      free_words = active_phase_filled[port] ? active_phase_free[port][n] : FRAME_WORDS;
      slots = active_phase_filled[port] ? active_phase_slots[port][n] : 0;
      phase_read_valid = 1'b1;
      phase_read_port  = PORT_W'(port);
      phase_read_frame = PHASE_W'(frames[i]);
      step();
      phase_read_valid = 1'b0;
      if ((longint'(phase_read_free) != free_words) || (int'(phase_read_slots) != slots)) begin
        if (errors == 0) begin
          $display("tb_regs: %s: port %0d frame %0d phase entry %0d %0d, expected %0d %0d", what,
                   port, frames[i], phase_read_free, phase_read_slots, free_words, slots);
        end
        errors++;
      end
    end
    expect_equal(errors, 0, {what, ": phase entries"});
  endtask

  task automatic expect_rejection(int port, int code, int entry, string what);
    model[port].check();
    expect_equal(model[port].error, code, {what, ": model error code"});
    expect_equal(model[port].entry, entry, {what, ": model entry"});
    commit_and_check(port, what);
  endtask

  // ===========================================================================
  // Datapath reads of the active bank
  // ===========================================================================

  task automatic read_active_onu(int port, int index, output onu_entry_t data);
    onu_read_valid[1] = 1'b1;
    onu_read_port[1]  = PORT_W'(port);
    onu_read_index[1] = ONU_W'(index);
    step();
    onu_read_valid[1] = 1'b0;
    data              = onu_read_data[1];
  endtask

  task automatic read_active_window(int port, int index, output window_entry_t data);
    window_read_valid = 1'b1;
    window_read_port  = PORT_W'(port);
    window_read_index = WINDOW_W'(index);
    step();
    window_read_valid = 1'b0;
    data              = window_read_data;
  endtask

  task automatic read_active_sla(int port, int alloc, output sla_entry_t data);
    sla_read_valid = 1'b1;
    sla_read_port  = PORT_W'(port);
    sla_read_alloc = ALLOC_W'(alloc);
    step();
    sla_read_valid = 1'b0;
    step();
    data = sla_read_data;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic drive_idle();
    psel                  = 1'b0;
    penable               = 1'b0;
    pwrite                = 1'b0;
    paddr                 = '0;
    pwdata                = '0;
    pstrb                 = '0;
    pprot                 = 3'b010;
    frame_status          = '0;
    solve_busy            = '0;
    live_hold             = '0;
    power_read_valid      = 1'b0;
    power_read_port       = '0;
    power_read_onu        = '0;
    sla_read_valid        = 1'b0;
    sla_read_port         = '0;
    sla_read_alloc        = '0;
    onu_read_valid        = '0;
    onu_read_port         = '0;
    onu_read_index        = '0;
    window_read_valid     = '0;
    window_read_port      = '0;
    window_read_index     = '0;
    phase_read_valid      = 1'b0;
    phase_read_port       = '0;
    phase_read_frame      = '0;
    fallback_read_valid   = '0;
    fallback_read_onu     = '0;
    live_read_valid       = '0;
    live_read_port        = '0;
    live_read_onu         = '0;
    ranging_write_valid   = '0;
    ranging_write_onu     = '0;
    ranging_write_eqd     = '0;
    ranging_write_ranged  = '0;
    wake_write_valid      = '0;
    wake_write_onu        = '0;
    wake_write_awake      = '0;
    ranging_command_ready = '1;
    ranging_result        = '0;
    event_in              = '0;
    malformed_hint        = 1'b0;
    scrub_slot            = 1'b0;
    ecc_corrected         = '0;
    ecc_uncorrectable     = '0;
    ecc_first_valid       = '0;
    ecc_first_instance    = '0;
    ecc_first_word        = '0;
    ecc_first_lane        = '0;
    ecc_scrub_writes      = '0;
    ecc_inject_done       = '0;
  endtask

  task automatic do_reset(int cycles, bit wait_sweep = 1);
    rst_n = 1'b0;
    drive_idle();
    step(cycles);
    rst_n = 1'b1;
    foreach (model[port]) model[port].clear();
    foreach (active_eqd_max[port]) active_eqd_max[port] = 0;
    foreach (active_phase_log2[port]) begin
      active_phase_log2[port]   = 0;
      active_phase_filled[port] = 0;
    end
    if (wait_sweep) step(SWEEP + 2);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Reset values, the sweep and the first access after it
  task automatic test_reset_and_sweep();
    logic [31:0] data;
    bit error;
    int waits;
    longint start_cycle;

    // A window read held through the sweep addresses the last swept word,
    // which reaches the RAMs in the first cycle after the sweep.
    rst_n = 1'b0;
    drive_idle();
    step(3);
    rst_n = 1'b1;
    step(100);
    apb(0, port_base(P - 1) + OFF_WINDOW + 8 * (WINDOWS_PER_PORT - 1) + 4, 0, 0, data, error,
        waits);
    expect_true(!error && (data === 32'h0), "last swept window word read after the sweep");
    expect_equal(waits, SWEEP - 100 + 2, "wait states of a table read after the sweep");

    // An access answered without a target waits for the sweep too
    rst_n = 1'b0;
    drive_idle();
    step(3);
    rst_n = 1'b1;
    step(100);
    apb(0, 'h00018, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "unmapped word read in the sweep");
    expect_equal(waits, SWEEP - 100, "wait states of an unmapped read until the sweep ends");

    rst_n = 1'b0;
    drive_idle();
    step(3);
    rst_n = 1'b1;
    foreach (model[port]) model[port].clear();
    start_cycle = cycle;

    // An access held through the sweep completes in cycle 513
    step(100);
    expect_true(!power_read_ready, "power coordinator read not taken in the sweep");
    apb(0, ADDR_STATUS, 0, 0, data, error, waits);
    expect_equal(data[0], 1, "ready after the sweep");
    expect_equal(waits, SWEEP - 100, "wait states until the sweep ends");
    expect_true(init_done && !init_sweep, "sweep done");
    expect_true(power_read_ready, "power coordinator read taken after the sweep");

    read_expect(ADDR_ID, 32'h4744_4241, "block id");
    read_expect(ADDR_VERSION, 32'h0001_0001, "version");
    read_expect(ADDR_GLOBAL_IRQ, 0, "global interrupt status reset");
    read_expect(ADDR_GLOBAL_IRQ_MASK, 32'h0000_0004, "global mask reset");
    read_expect(ADDR_SCRUB_INTERVAL, 32'h0001_28A1, "scrub interval reset");
    expect_equal(scrub_interval, SCRUB_RESET, "scrub interval output after reset");
    read_expect(ADDR_ECC_FIRST, 0, "first error reset");
    read_expect(ADDR_SCRUB_WRITES, 0, "scrub writes reset");
    read_expect(ADDR_ECC_TARGET, 0, "injection target reset");
    read_expect(ADDR_ECC_INJECT, 0, "injection command reset");
    for (int group = 0; group < GROUPS; group++) begin
      read_expect(ADDR_ECC_COUNT + 4 * group, 0, $sformatf("error count %0d reset", group));
    end
    expect_true(!inject_valid, "no injection pending after reset");
    read_expect(ADDR_SIZES0, {8'd0, 8'd64, 8'd4, 8'd4}, "sizes 0");
    read_expect(ADDR_SIZES1, {16'd128, 16'd512}, "sizes 1");
    read_expect(ADDR_SIZES2, {16'd256, 16'd38880}, "sizes 2");
    for (int port = 0; port < P; port++) begin
      read_expect(port_base(port) + OFF_COMMIT_STATUS, 0, "commit idle after reset");
      read_expect(port_base(port) + 4, 0, "timing reset value");
      read_expect(port_base(port) + OFF_SLA + 32 * 511 + 4 * 2, 0, "SLA swept");
      read_expect(port_base(port) + OFF_LIVE + 8 * 127, 0, "live state reset");
      read_expect(port_base(port) + OFF_IRQ_MASK, 0, "mask reset");
    end
    expect_true(port_cfg == '0, "active settings reset");
    expect_true(assured_allocs == '0, "no assured allocations after reset");
    expect_equal(copy_words_seen, 0, "no copy words after the sweep");
  endtask

  // Decoder outcomes and byte strobes
  task automatic test_decoder();
    logic [31:0] data;
    bit error;
    int waits;

    apb(0, 'h00018, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "unmapped global word");
    apb(0, port_base(0) + 'h8000, 0, 0, data, error, waits);
    expect_true(error, "unmapped port half");
    apb(0, 'h80000, 0, 0, data, error, waits);
    expect_true(error, "unmapped top quarter");
    apb(0, port_base(0) + OFF_SLA + 4 * 5, 0, 0, data, error, waits);
    expect_true(error, "SLA word 5 unmapped");
    apb(1, ADDR_ID, 1, 4'hF, data, error, waits);
    expect_true(error, "write to a read-only register");
    apb(1, port_base(1) + OFF_OCCUPANCY, 1, 4'hF, data, error, waits);
    expect_true(error, "write to a read-only window");
    apb(0, port_base(0) + OFF_COMMIT, 0, 0, data, error, waits);
    expect_true(!error && (data == 0), "write-only register reads 0");
    apb(1, port_base(0) + OFF_ONU, 32'h8000_0001, 4'h7, data, error, waits);
    expect_true(error, "partial table write refused");
    read_expect(port_base(0) + OFF_ONU, 0, "partial table write had no effect");
    apb(1, port_base(0) + OFF_LIVE, 5, 4'h1, data, error, waits);
    expect_true(error, "partial live write refused");
    apb(1, port_base(2) + 4, 32'hAABB_CCDD, 4'h5, data, error, waits);
    expect_true(!error && (waits == 1), "byte-strobe register write, one wait state");
    read_expect(port_base(2) + 4, 32'h00BB_00DD, "strobed bytes written");
    apb(1, port_base(2) + 4, 32'h1122_3344, 4'h0, data, error, waits);
    read_expect(port_base(2) + 4, 32'h00BB_00DD, "no strobe changes nothing");
    write_word(port_base(2) + 4, 0);
    write_word(port_base(0) + 8, 32'hFFFF_FFFF);
    read_expect(port_base(0) + 8, 32'h0001_FFFF, "eqd_max reserved bits read 0");
    write_word(port_base(0) + 8, 0);
    pprot = 3'b111;
    read_expect(ADDR_ID, 32'h4744_4241, "protection ignored");
    pprot = 3'b010;

    // Table round trips with masks
    write_word(port_base(3) + OFF_SLA + 32 * 7, 32'hFFFF_FFFF);
    read_expect(port_base(3) + OFF_SLA + 32 * 7, 32'hF07F_FFFF, "SLA word 0 mask");
    write_word(port_base(3) + OFF_SLA + 32 * 7 + 16, 32'hFFFF_FFFF);
    read_expect(port_base(3) + OFF_SLA + 32 * 7 + 16, 32'h0000_FFFF, "SLA word 4 mask");
    write_word(port_base(3) + OFF_WINDOW + 8 * 63 + 4, 32'hFFFF_FFFF);
    read_expect(port_base(3) + OFF_WINDOW + 8 * 63 + 4, 32'hC77F_FFFF, "window word 1 mask");
    write_word(port_base(3) + OFF_ONU + 4 * 127, 32'hFFFF_FFFF);
    read_expect(port_base(3) + OFF_ONU + 4 * 127, 32'h800F_FF03, "ONU mask");
    write_word(port_base(3) + OFF_PROFILE + 12, 32'hFFFF_FFFF);
    read_expect(port_base(3) + OFF_PROFILE + 12, 32'h00FF_FFFF, "profile mask");
    apb(0, port_base(3) + OFF_SLA + 32 * 7, 0, 0, data, error, waits);
    expect_equal(waits, 2, "table read has two wait states");
    write_word(port_base(3) + OFF_SLA + 32 * 7, 0);
    write_word(port_base(3) + OFF_SLA + 32 * 7 + 16, 0);
    write_word(port_base(3) + OFF_WINDOW + 8 * 63 + 4, 0);
    write_word(port_base(3) + OFF_ONU + 4 * 127, 0);
    write_word(port_base(3) + OFF_PROFILE + 12, 0);
  endtask

  // A disabled commit, the swap without frame timing and the copy
  task automatic test_commit_basic();
    int state, error, entry;
    onu_entry_t onu;
    window_entry_t window;
    sla_entry_t sla;
    logic [31:0] data;

    base_config(0);
    set_setting(0, 0, 0);
    commit_and_check(0, "disabled port commit");
    expect_equal(port_cfg[0].enable, 0, "disabled port stays disabled");
    read_expect(port_base(0) + OFF_PORT_STATUS, 32'h0004_0000, "bank 1 active");

    set_setting(0, 0, 1);
    commit_and_check(0, "base configuration");
    expect_equal(port_cfg[0].enable, 1, "port enabled");
    expect_equal(port_cfg[0].cutoff, 4000, "active cutoff");
    expect_equal(port_cfg[0].deadline, 20000, "active deadline");
    expect_equal(profiles[0][1].guard, 8, "active profile");
    expect_equal(alloc_enable[0][3:0], 4'hF, "active enable bits");
    expect_equal(alloc_assured[0][3:0], 4'h1, "active assured bits");
    read_active_onu(0, 3, onu);
    expect_true(onu.enable && (onu.profile == 1), "active ONU entry");
    read_active_window(0, 1, window);
    expect_true(window.enable && (window.start == 400) && (window.phase == 1), "active window");
    read_active_sla(0, 3, sla);
    expect_equal(sla.ce_words, 2 * (8 * 2 + 4), "circuit-emulation size");
    expect_equal(sla.ce_circuits, 2, "active SLA entry");
    read_expect(port_base(0) + OFF_SLA + 32 * 3 + 16, 0, "size hidden from the host");

    // The copy leaves the shadow equal to the active bank
    read_expect(port_base(0) + OFF_WINDOW + 8, {16'd200, 16'd400}, "shadow after copy");
    read_expect(port_base(0) + OFF_ONU + 12, 32'h8000_0001, "shadow ONU after copy");
    read_word(port_base(0) + OFF_EVENT_COUNT, data);
    expect_equal(data, 2, "two commits counted done");
  endtask

  // Every rejection, each from the base configuration
  task automatic test_rejections();
    int port;
    port = 1;
    base_config(port);
    commit_and_check(port, "base on port 1");

    set_setting(port, 1, {16'd9999, 16'd4000});
    expect_rejection(port, 1, 0, "deadline too early");
    set_setting(port, 1, {16'd10000, 16'd0});
    expect_rejection(port, 1, 0, "cutoff zero");
    set_setting(port, 1, {16'd10000, 16'd3999});
    expect_rejection(port, 1, 0, "cutoff below the minimum");
    set_setting(port, 1, {16'd10000, 16'd4000});
    commit_and_check(port, "cutoff at the minimum");
    expect_equal(port_cfg[port].cutoff, 4000, "lowest cutoff active");
    expect_equal(port_cfg[port].deadline, 10000, "earliest deadline active");
    set_setting(port, 1, {16'd38625, 16'd4000});
    expect_rejection(port, 2, 0, "deadline too late");
    set_setting(port, 1, {16'd38624, 16'd4000});
    set_setting(port, 4, {8'd0, 8'd8, 4'd5, 4'd4});
    expect_rejection(port, 3, 0, "assured poll period");
    set_setting(port, 4, {8'd0, 8'd8, 4'd2, 4'd4});
    set_setting(port, 3, {8'd2, 8'd1, 16'd0});
    expect_rejection(port, 4, 0, "minimum grant");
    set_setting(port, 3, {8'd2, 8'd1, 16'd4});
    set_setting(port, 6, 8);
    set_setting(port, 7, {16'd0, 16'd0});
    expect_rejection(port, 5, 0, "discovery size");
    set_setting(port, 7, {16'd100, 16'd0});
    set_setting(port, 8, {16'd100, 16'd0});

    set_live(port, 9, 2001, 1, 1);
    set_live(port, 9, 1500, 1);
    set_setting(port, 2, 1400);
    expect_rejection(port, 6, 9, "live delay above eqd_max");
    set_setting(port, 2, 2000);

    set_onu(port, 5, 1, 2);
    expect_rejection(port, 7, 5, "missing profile");
    set_onu(port, 5, 1, 1, 9, 0);
    expect_rejection(port, 8, 5, "wake period");
    set_onu(port, 5, 1, 1, 3, 8);
    expect_rejection(port, 8, 5, "wake phase");
    set_onu(port, 5, 1, 1, 3, 7);

    set_sla(port, 40, 1, 60);
    expect_rejection(port, 9, 40, "allocation of a disabled ONU");
    set_sla(port, 40, 1, 5, 3, 1);
    expect_rejection(port, 10, 40, "tier 3");
    set_sla(port, 40, 1, 5, 2, 0);
    expect_rejection(port, 10, 40, "sharing weight 0");
    set_sla(port, 40, 1, 5, 2, 1);

    set_window(port, 5, 1, 2000, 100, 41);
    expect_rejection(port, 11, 5, "window of a disabled allocation");
    set_window(port, 5, 1, 2000, 100, 40, 1, 2, 3, 6);
    expect_rejection(port, 12, 5, "window ONU not the allocation's");
    set_window(port, 5, 1, 2000, 100, 2);
    expect_rejection(port, 13, 5, "allocation with two windows");
    set_window(port, 5, 1, 2000, 100, 40, 1, 2, 4);
    expect_rejection(port, 14, 5, "window phase");
    set_window(port, 5, 1, 50, 20, 40, 1, 2, 3);
    expect_rejection(port, 15, 5, "window order");
    set_window(port, 5, 1, 599, 20, 40, 1, 2, 3);
    expect_rejection(port, 16, 5, "window overlap");
    set_window(port, 5, 1, 38870, 20, 40, 1, 2, 3);
    expect_rejection(port, 17, 5, "window past the frame");
    set_sla(port, 40, 1, 5, 2, 1, 0, 30);
    set_window(port, 5, 1, 2000, 49, 40, 1, 2, 3);
    expect_rejection(port, 18, 5, "window too small");
    set_window(port, 5, 1, 2000, 50, 40, 1, 2, 3);
    commit_and_check(port, "window exactly large enough");
    set_window(port, 1, 1, 400, 39, 3, 0, 1, 1);
    expect_rejection(port, 18, 1, "circuit-emulation window too small");
    set_window(port, 1, 1, 400, 200, 3, 0, 1, 1);

    // Discovery placement around windows
    set_setting(port, 7, {16'd90, 16'd300});
    set_setting(port, 8, {16'd50, 16'd200});
    commit_and_check(port, "discovery placed in gaps");
    expect_equal(model[port].serial_start, 600, "model serial start");
    expect_equal(model[port].ranging_start, 690, "model ranging start");
    expect_equal(port_cfg[port].serial_start, model[port].serial_start, "serial start");
    expect_equal(port_cfg[port].ranging_start, model[port].ranging_start, "ranging start");
    set_setting(port, 7, {16'd38000, 16'd200});
    expect_rejection(port, 19, 0, "no gap for the serial window");
    set_setting(port, 7, {16'd100, 16'd38700});
    set_setting(port, 8, {16'd100, 16'd38700});
    expect_rejection(port, 19, 1, "no gap for the ranging window");
    set_setting(port, 7, {16'd90, 16'd300});
    set_setting(port, 8, {16'd50, 16'd200});

    // Capacity and slots
    set_sla(port, 41, 1, 5, 1, 1, 39000);
    expect_rejection(port, 20, 0, "assured rates do not fit");
    set_sla(port, 41, 1, 5, 1, 1, 100);
    set_setting(port, 4, {8'd0, 8'd250, 4'd2, 4'd4});
    expect_rejection(port, 21, 0, "too many list entries");
    set_setting(port, 4, {8'd0, 8'd8, 4'd2, 4'd4});
    commit_and_check(port, "back to a valid configuration");
  endtask

  // Shadow writes during a commit are refused until the copy ends
  task automatic test_write_during_commit();
    int port, state, step_code, error, entry, refused_before;
    logic [31:0] data;
    bit write_error;
    int waits;
    window_entry_t window;

    port = 2;
    base_config(port);
    commit_and_check(port, "base on port 2");
    read_word(port_base(port) + OFF_EVENT_COUNT + 4 * 2, data);

    // Keep the port in sync so the commit waits for a frame start
    frame_status[port].in_sync = 1'b1;
    set_window(port, 2, 1, 800, 100, 0, 1);
    model[port].check();
    write_word(port_base(port) + OFF_COMMIT, 1);
    refused_before = 0;

    // Walk: writes refused, reads held
    commit_status(port, state, step_code, error, entry);
    expect_true((state == 1) && (step_code <= 1), "busy after the request");
    apb(1, port_base(port) + OFF_WINDOW + 8 * 3, {16'd50, 16'd850}, 4'hF, data, write_error, waits);
    expect_true(write_error, "shadow table write refused during the walk");
    refused_before++;
    apb(1, port_base(port) + 4, 0, 4'hF, data, write_error, waits);
    expect_true(write_error, "shadow setting write refused during the walk");
    refused_before++;
    apb(1, port_base(port) + OFF_COMMIT, 1, 4'hF, data, write_error, waits);
    expect_true(write_error, "second commit request refused");
    refused_before++;

    // Swap wait: still refused
    do
      commit_status(port, state, step_code, error, entry);
    while ((state == 1) && (step_code != 2));
    expect_equal(step_code, 2, "waiting for the frame start");
    apb(1, port_base(port) + OFF_WINDOW + 8 * 3 + 4, 32'h8000_0001, 4'hF, data, write_error, waits);
    expect_true(write_error, "shadow write refused while the swap waits");
    refused_before++;
    apb(0, port_base(port) + OFF_WINDOW + 8 * 2, 0, 0, data, write_error, waits);
    expect_true(!write_error && (data == {16'd100, 16'd800}), "shadow read during swap wait");
    read_active_window(port, 2, window);
    expect_true(!window.enable, "active bank unchanged before the swap");

    // A solve at the frame start delays the swap
    solve_busy[port] = 1'b1;
    frame_status[port].frame_start = 1'b1;
    step();
    frame_status[port].frame_start = 1'b0;
    step(3);
    commit_status(port, state, step_code, error, entry);
    expect_equal(step_code, 2, "no swap while the solve runs");
    solve_busy[port] = 1'b0;
    step(20);
    frame_status[port].frame_start = 1'b1;
    step();
    frame_status[port].frame_start = 1'b0;
    expect_equal(bank_swap[port], 1, "bank swap pulse in the cycle after the frame start");
    expect_true(port_cfg[port].enable, "active settings after the swap");
    read_active_window(port, 2, window);
    expect_true(window.enable && (window.start == 800), "new window active after the swap");

    wait_commit(port, state, error, entry);
    expect_equal(state, 2, "commit done after the copy");
    read_expect(port_base(port) + OFF_WINDOW + 8 * 3, 0, "refused write never reached a bank");
    read_active_window(port, 3, window);
    expect_true(!window.enable && (window.start == 0), "refused window not active");
    read_word(port_base(port) + OFF_EVENT_COUNT + 4 * 2, data);
    expect_equal(data, refused_before, "refused writes counted");
    frame_status[port].in_sync = 1'b0;
  endtask

  // Live state writes, hold-off during a solve and the writers' order
  task automatic test_live();
    int port;
    logic [31:0] data;
    bit error;
    int waits;

    port = 3;
    base_config(port);
    commit_and_check(port, "base on port 3");
    read_expect(port_base(port) + OFF_EQD_LIMIT, 2000, "eqd limit");
    set_live(port, 4, 2000, 1);
    set_live(port, 4, 2001, 1, 1);
    read_expect(port_base(port) + OFF_LIVE + 32, {7'd0, 1'b1, 24'd2000}, "refused delay kept");

    // Power state and wake request
    write_word(port_base(port) + OFF_LIVE + 36, 32'h0000_0111);
    read_expect(port_base(port) + OFF_LIVE + 36, 32'h0000_1011, "doze and awake");
    write_word(port_base(port) + OFF_LIVE + 36, 32'h0000_0100);
    read_expect(port_base(port) + OFF_LIVE + 36, 32'h0000_0000, "wake ignored while active");
    write_word(port_base(port) + OFF_LIVE + 36, 32'h0000_0002);
    read_expect(port_base(port) + OFF_LIVE + 36, 32'h0000_0002, "sleep, not awake");

    // Unit writes and a datapath read
    wake_write_valid[port] = 1'b1;
    wake_write_onu[port]   = 4;
    wake_write_awake[port] = 1'b1;
    step();
    wake_write_valid[port] = 1'b0;
    live_read_valid[2]     = 1'b1;
    live_read_port[2]      = 2'(port);
    live_read_onu[2]       = 4;
    step();
    live_read_valid[2] = 1'b0;
    expect_true(
        live_read_data[2].awake && (live_read_data[2].power == POWER_SLEEP) &&
                (live_read_data[2].eqd == 2000),
        "live read port");

    // Hold-off: a host write waits for the solve, ranging writes are not
    // ready, and awake writes are taken at once
    solve_busy[port] = 1'b1;
    step();
    expect_true(!ranging_write_ready[port], "ranging write held during the solve");
    expect_true(wake_write_ready[port], "awake write ready during the solve");
    fork
      begin
        apb(1, port_base(port) + OFF_LIVE + 40, 32'd777, 4'hF, data, error, waits);
        live_delay_seen = waits;
      end
      begin
        step(40);
        live_read_valid[3] = 1'b1;
        live_read_port[3]  = 2'(port);
        live_read_onu[3]   = 5;
        step();
        live_read_valid[3] = 1'b0;
        expect_equal(live_read_data[3].eqd, 0, "not written during the solve");
        wake_write_valid[port] = 1'b1;
        wake_write_onu[port]   = 4;
        wake_write_awake[port] = 1'b0;
        step();
        wake_write_valid[port] = 1'b0;
        live_read_valid[3]     = 1'b1;
        live_read_onu[3]       = 4;
        step();
        live_read_valid[3] = 1'b0;
        expect_true(!live_read_data[3].awake, "awake clear applied during the solve");
        wake_write_valid[port] = 1'b1;
        wake_write_awake[port] = 1'b1;
        step();
        wake_write_valid[port] = 1'b0;
        live_read_valid[3]     = 1'b1;
        step();
        live_read_valid[3] = 1'b0;
        expect_true(live_read_data[3].awake, "wake applied during the solve");
        solve_busy[port] = 1'b0;
      end
    join
    expect_true(live_delay_seen >= 40, "host live write held during the solve");
    read_expect(port_base(port) + OFF_LIVE + 40, 777, "written after the solve");

    // The power coordinator's hold after a list completion holds host and
    // ranging writes of its port only, and never awake writes or host reads
    live_hold[port] = 1'b1;
    step();
    expect_true(!ranging_write_ready[port], "ranging write held by the live hold");
    expect_true(wake_write_ready[port], "awake write ready during the live hold");
    expect_true(ranging_write_ready[port-1] && wake_write_ready[port-1], "other port not held");
    apb(0, port_base(port) + OFF_LIVE + 40, 0, 0, data, error, waits);
    expect_true(!error && (data == 777) && (waits == 1), "host live read not held");
    fork
      begin
        apb(1, port_base(port) + OFF_LIVE + 40, 32'd778, 4'hF, data, error, waits);
        live_delay_seen = waits;
      end
      begin
        step(30);
        live_read_valid[3] = 1'b1;
        live_read_port[3]  = 2'(port);
        live_read_onu[3]   = 5;
        step();
        live_read_valid[3] = 1'b0;
        expect_equal(live_read_data[3].eqd, 777, "not written during the live hold");
        live_hold[port] = 1'b0;
      end
    join
    expect_true(live_delay_seen >= 30, "host live write held by the live hold");
    expect_true(ranging_write_ready[port], "ranging write ready after the live hold");
    read_expect(port_base(port) + OFF_LIVE + 40, 778, "written after the live hold");

    // Ranging and host write of one ONU in one cycle: the ranging result wins
    ranging_write_valid[port]  = 1'b1;
    ranging_write_onu[port]    = 6;
    ranging_write_eqd[port]    = 1234;
    ranging_write_ranged[port] = 1'b1;
    ranging_write_valid[port]  = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 20'(port_base(port) + OFF_LIVE + 48);
    pwdata  = 32'd55;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    ranging_write_valid[port] = 1'b1;
    step();
    ranging_write_valid[port] = 1'b0;
    expect_equal(pready, 1, "live write in one wait state");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    read_expect(port_base(port) + OFF_LIVE + 48, {7'd0, 1'b1, 24'd1234},
                "ranging result applied after the host write");

    // Cutoff cycle: the ranging write port is still open and a host write
    // that reaches its access cycle then waits for the solve. From the next
    // cycle ranging results wait as well.
    fork
      begin
        apb(1, port_base(port) + OFF_LIVE + 64, 32'd600, 4'hF, data, error, waits);
        live_delay_seen = waits;
      end
      begin
        step();
        solve_busy[port]           = 1'b1;
        ranging_write_valid[port]  = 1'b1;
        ranging_write_onu[port]    = 7;
        ranging_write_eqd[port]    = 1100;
        ranging_write_ranged[port] = 1'b1;
        #0.1;
        expect_true(ranging_write_ready[port], "ranging write open in the cutoff cycle");
        step();
        ranging_write_eqd[port] = 1200;
        expect_true(!ranging_write_ready[port], "ranging write held after the cutoff cycle");
        live_read_valid[3] = 1'b1;
        live_read_port[3]  = 2'(port);
        live_read_onu[3]   = 7;
        step();
        live_read_valid[3] = 1'b0;
        expect_true((live_read_data[3].eqd == 1100) && live_read_data[3].ranged,
                    "cutoff cycle ranging write seen by the first read");
        step(20);
        expect_true(!ranging_write_ready[port], "ranging write held while the solve runs");
        live_read_valid[3] = 1'b1;
        step();
        live_read_valid[3] = 1'b0;
        expect_equal(live_read_data[3].eqd, 1100, "held ranging write not applied");
        solve_busy[port] = 1'b0;
        #0.1;
        expect_true(ranging_write_ready[port], "ranging write ready at the end of the solve");
        step();
        ranging_write_valid[port] = 1'b0;
        live_read_valid[3]        = 1'b1;
        step();
        live_read_valid[3] = 1'b0;
        expect_equal(live_read_data[3].eqd, 1200, "held ranging write applied after the solve");
      end
    join
    expect_true(live_delay_seen >= 20, "host live write held from the cutoff cycle");
    read_expect(port_base(port) + OFF_LIVE + 64, 600, "host write of the cutoff cycle applied");

    // A commit that lowers eqd_max lowers the limit while it is pending
    frame_status[port].in_sync = 1'b1;
    set_setting(port, 2, 1500);
    set_live(port, 4, 1000, 1);
    set_live(port, 6, 1000, 1);
    model[port].check();
    write_word(port_base(port) + OFF_COMMIT, 1);
    read_expect(port_base(port) + OFF_EQD_LIMIT, 1500, "limit while the commit is pending");
    frame_status[port].in_sync = 1'b0;
    begin
      int state, error, entry;
      wait_commit(port, state, error, entry);
      expect_equal(state, 2, "lowered eqd_max committed");
    end
  endtask

  // Wake sweep reads of the power coordinator: taken in every cycle, also
  // beside the other ONU reads and during a commit, with data one cycle later
  task automatic test_power_reads();
    int port;
    int state, step_code, error, entry;
    int entry_errors, live_errors, other_errors, ready_lows, ready_errors;
    int phase;
    bit done;
    bit swapped;
    logic [31:0] old_entry;

    port = 0;
    for (int o = 4; o < 128; o++) begin
      phase = (o * 7) % (1 << (o % 9));
      set_onu(port, o, (o % 3) != 0, o % 2, o % 9, phase);
    end
    for (int o = 0; o < 128; o += 5) set_live(port, o, 10 * o, o % 2);
    commit_and_check(port, "ONU table for the wake sweep reads");

    // One sweep of the port, with both datapath ONU reads of the same port
    entry_errors = 0;
    live_errors  = 0;
    other_errors = 0;
    ready_lows   = 0;
    for (int o = 0; o < 128; o++) begin
      power_read_valid  = 1'b1;
      power_read_port   = PORT_W'(port);
      power_read_onu    = ONU_W'(o);
      onu_read_valid    = '1;
      onu_read_port     = '{PORT_W'(port), PORT_W'(port)};
      onu_read_index[0] = ONU_W'((o + 1) % 128);
      onu_read_index[1] = ONU_W'((o + 2) % 128);
      if (!power_read_ready) ready_lows++;
      step();
      if (32'(power_read_entry) !== model[port].onu[o]) entry_errors++;
      if ((power_read_live.eqd !== model[port].live_eqd[o]) ||
          (power_read_live.ranged !== model[port].live_ranged[o])) begin
        live_errors++;
      end
      if ((32'(onu_read_data[0]) !== model[port].onu[(o+1)%128]) ||
          (32'(onu_read_data[1]) !== model[port].onu[(o+2)%128])) begin
        other_errors++;
      end
    end
    power_read_valid = 1'b0;
    onu_read_valid   = '0;
    expect_equal(ready_lows, 0, "wake sweep read taken in every cycle");
    expect_equal(entry_errors, 0, "wake sweep ONU entries");
    expect_equal(live_errors, 0, "wake sweep live states");
    expect_equal(other_errors, 0, "datapath ONU reads beside the wake sweep");

    // Reads through a commit give the old entry up to the swap cycle and the
    // new one from the bank swap pulse on
    old_entry = model[port].onu[7];
    set_onu(port, 7, 1, 1, 3, 5);
    frame_status[port].in_sync = 1'b1;
    model[port].check();
    write_word(port_base(port) + OFF_COMMIT, 1);
    done         = 0;
    swapped      = 0;
    entry_errors = 0;
    ready_lows   = 0;
    ready_errors = 0;
    fork
      begin
        while (!done) begin
          bit new_bank;
          bit taken;
          power_read_valid = 1'b1;
          power_read_port  = PORT_W'(port);
          power_read_onu   = 7;
          swapped          = swapped || bank_swap[port];
          new_bank         = swapped;

          // The sweep waits exactly for the walk and copy reads of the
          // shared ONU copy.
          #0.1;
          taken = power_read_ready;
          if (!taken) ready_lows++;
          if (taken === (u_dut.u_store.i_walk_onu_read || u_dut.u_store.onu_copy_read)) begin
            ready_errors++;
          end
          step();
          if (taken && (32'(power_read_entry) !== (new_bank ? model[port].onu[7] : old_entry)))
          begin
            entry_errors++;
          end
        end
        power_read_valid = 1'b0;
      end
      begin
        do begin
          commit_status(port, state, step_code, error, entry);
        end while ((state == 1) && (step_code != 2));
        expect_equal(step_code, 2, "power read commit waits for the frame start");
        expect_true(commit_active, "commit activity while the swap waits");
        frame_status[port].frame_start = 1'b1;
        step();
        frame_status[port].frame_start = 1'b0;
        wait_commit(port, state, error, entry);
        expect_equal(state, 2, "power read commit done");
        step(2);
        expect_true(!commit_active, "no commit activity after the commit");
        done = 1;
      end
    join
    frame_status[port].in_sync = 1'b0;
    expect_true(swapped, "bank swap seen by the power reads");
    expect_true(ready_lows > 100, $sformatf("wake sweep reads held by the walk and copy (%0d)",
                                            ready_lows));
    expect_equal(ready_errors, 0, "wake sweep ready against the walk and copy reads");
    expect_equal(entry_errors, 0, "wake sweep entries around the swap");
  endtask

  // Placer window reads and fallback reads of every port beside the shared
  // reads, and both through a commit
  task automatic test_port_reads();
    int window_errors, fallback_errors, onu_errors;
    int power_errors, ready_errors, power_taken;
    int fallback_onu[P];
    int window_port, window_index;
    int onu_port [2];
    int onu_index[2];
    int power_port, power_onu;
    bit taken;
    bit done;
    bit swapped;
    logic [63:0] old_window;
    logic [31:0] old_onu;

    do_reset(4);
    for (int port = 0; port < P; port++) begin
      for (int w = 0; w < WINDOWS_PER_PORT; w++) begin
        set_window(port, w, 1'($urandom_range(0, 1)), $urandom_range(0, 65535), $urandom_range(
                   0, 65535), $urandom_range(0, 511), $urandom_range(0, 1), $urandom_range(0, 7),
                   $urandom_range(0, 127), $urandom_range(0, 127));
      end
      for (int o = 0; o < ONUS_PER_PORT; o++) begin
        set_onu(port, o, 1'($urandom_range(0, 1)), $urandom_range(0, 3), $urandom_range(0, 15),
                $urandom_range(0, 255));
      end
      commit_and_check(port, "tables of a disabled port for the per-port reads");
    end

    // Placer reads of random ports and windows
    window_errors = 0;
    for (int t = 0; t < 3 * WINDOWS_PER_PORT; t++) begin
      window_port       = $urandom_range(0, P - 1);
      window_index      = $urandom_range(0, WINDOWS_PER_PORT - 1);
      window_read_valid = ((t % 3) != 2);
      window_read_port  = PORT_W'(window_port);
      window_read_index = WINDOW_W'(window_index);
      step();
      if (window_read_valid && (64'(window_read_data) !== {
              model[window_port].window[window_index][1],
              model[window_port].window[window_index][0]
          })) begin
        window_errors++;
      end
    end
    window_read_valid = 1'b0;
    expect_equal(window_errors, 0, "placer window reads of every port");

    // Fallback reads of random ports in every cycle, each on its port's own
    // copy, beside both datapath ONU reads and a wake sweep over every port
    fallback_errors = 0;
    onu_errors      = 0;
    power_errors    = 0;
    ready_errors    = 0;
    power_taken     = 0;
    power_port      = 0;
    power_onu       = 0;
    while (power_port < P) begin
      for (int port = 0; port < P; port++) begin
        fallback_onu[port] = $urandom_range(0, 2) ? $urandom_range(0, ONUS_PER_PORT - 1) : -1;
        fallback_read_valid[port] = (fallback_onu[port] >= 0);
        fallback_read_onu[port] = ONU_W'((fallback_onu[port] >= 0) ? fallback_onu[port] : 0);
      end
      for (int read = 0; read < 2; read++) begin
        onu_port[read]       = $urandom_range(0, P - 1);
        onu_index[read]      = $urandom_range(0, ONUS_PER_PORT - 1);
        onu_read_valid[read] = 1'b1;
        onu_read_port[read]  = PORT_W'(onu_port[read]);
        onu_read_index[read] = ONU_W'(onu_index[read]);
      end
      power_read_valid = 1'b1;
      power_read_port  = PORT_W'(power_port);
      power_read_onu   = ONU_W'(power_onu);

      // No walk or copy runs, so every sweep read is taken.
      #0.1;
      if (!power_read_ready) ready_errors++;
      taken = power_read_ready;
      step();
      for (int port = 0; port < P; port++) begin
        if ((fallback_onu[port] >= 0) &&
            (32'(fallback_read_entry[port]) !== model[port].onu[fallback_onu[port]])) begin
          fallback_errors++;
        end
      end
      for (int read = 0; read < 2; read++) begin
        if (32'(onu_read_data[read]) !== model[onu_port[read]].onu[onu_index[read]]) onu_errors++;
      end
      if (taken) begin
        power_taken++;
        if (32'(power_read_entry) !== model[power_port].onu[power_onu]) power_errors++;
        power_onu++;
        if (power_onu == ONUS_PER_PORT) begin
          power_onu = 0;
          power_port++;
        end
      end
    end
    fallback_read_valid = '0;
    onu_read_valid      = '0;
    power_read_valid    = 1'b0;
    expect_equal(fallback_errors, 0, "fallback reads of every port");
    expect_equal(onu_errors, 0, "solver and placer ONU reads beside the fallback reads");
    expect_equal(power_errors, 0, "wake sweep entries beside the fallback reads");
    expect_equal(ready_errors, 0, "wake sweep read taken in every cycle without a walk or copy");
    expect_equal(power_taken, P * ONUS_PER_PORT, "wake sweep reads taken");

    // Window and fallback reads through a commit give the old bank up to the
    // swap cycle and the new one from the bank swap pulse on
    old_window = {model[1].window[5][1], model[1].window[5][0]};
    old_onu    = model[1].onu[9];
    set_window(1, 5, 1, 1234, 56, 78, 1, 2, 3, 4);
    set_onu(1, 9, 1, 2, 5, 17);
    model[1].check();
    write_word(port_base(1) + OFF_COMMIT, 1);
    done            = 0;
    swapped         = 0;
    window_errors   = 0;
    fallback_errors = 0;
    fork
      begin
        while (!done) begin
          bit new_bank;
          // The placer reads every other cycle, which leaves the window
          // copy room to run.
          window_read_valid      = !window_read_valid;
          window_read_port       = 1;
          window_read_index      = 5;
          fallback_read_valid[1] = 1'b1;
          fallback_read_onu[1]   = 9;
          swapped                = swapped || bank_swap[1];
          new_bank               = swapped;
          step();
          if (window_read_valid && (64'(window_read_data) !== (new_bank ?
              {model[1].window[5][1], model[1].window[5][0]} : old_window))) begin
            window_errors++;
          end
          if (32'(fallback_read_entry[1]) !== (new_bank ? model[1].onu[9] : old_onu)) begin
            fallback_errors++;
          end
        end
        window_read_valid   = 1'b0;
        fallback_read_valid = '0;
      end
      begin
        int state, error, entry;
        wait_commit(1, state, error, entry);
        expect_equal(state, 2, "per-port read commit done");
        done = 1;
      end
    join
    expect_true(swapped, "bank swap seen by the per-port reads");
    expect_equal(window_errors, 0, "placer window reads around the swap");
    expect_equal(fallback_errors, 0, "fallback reads around the swap");
  endtask

  // Host reads behind the readers of the shared ONU copy and of window
  // copy 0, a background copy that meets host writes of another port, single
  // entry writes beside the other entries of a RAM word, and a reset in the
  // middle of a copy
  task automatic test_shared_storage();
    logic [31:0] data;
    logic [31:0] old_word;
    bit error;
    int waits;
    int state, step_code, commit_error, entry;
    int errors;
    int writes;
    bit done;
    onu_entry_t onu_data;
    window_entry_t window_data;

    do_reset(4);
    for (int port = 0; port < P; port++) begin
      for (int w = 0; w < WINDOWS_PER_PORT; w++) begin
        set_window(port, w, 1'($urandom_range(0, 1)), $urandom_range(0, 65535), $urandom_range(
                   0, 65535), $urandom_range(0, 511), $urandom_range(0, 1), $urandom_range(0, 7),
                   $urandom_range(0, 127), $urandom_range(0, 127));
      end
      for (int o = 0; o < ONUS_PER_PORT; o++) begin
        set_onu(port, o, 1'($urandom_range(0, 1)), $urandom_range(0, 3), $urandom_range(0, 15),
                $urandom_range(0, 255));
      end
      commit_and_check(port, "tables of a disabled port for the shared storage");
    end

    // An idle table read has two wait states.
    apb(0, port_base(3) + OFF_ONU + 4 * 11, 0, 0, data, error, waits);
    expect_true(!error && (data == model[3].onu[11]), "idle host ONU read");
    expect_equal(waits, 2, "idle host ONU read wait states");

    // Fallback reads of every port in 40 cycles leave a host ONU read of
    // port 3 alone, since each fallback has a copy of its own.
    errors = 0;
    fork
      begin
        for (int t = 0; t < 40; t++) begin
          fallback_read_valid = '1;
          for (int port = 0; port < P; port++) fallback_read_onu[port] = ONU_W'(t + port);
          step();
          for (int port = 0; port < P; port++) begin
            if (32'(fallback_read_entry[port]) !== model[port].onu[t+port]) errors++;
          end
        end
        fallback_read_valid = '0;
      end
      begin
        step(3);
        apb(0, port_base(3) + OFF_ONU + 4 * 11, 0, 0, data, error, waits);
        expect_true(!error && (data == model[3].onu[11]), "host ONU read beside fallback reads");
        expect_equal(waits, 2, "host ONU read beside fallback reads, wait states");
      end
    join
    expect_equal(errors, 0, "fallback reads beside a host read");

    // Wake sweep reads hold a host ONU read too.
    fork
      begin
        for (int t = 0; t < 40; t++) begin
          power_read_valid = 1'b1;
          power_read_port  = 2;
          power_read_onu   = ONU_W'(t);
          step();
        end
        power_read_valid = 1'b0;
      end
      begin
        step(3);
        apb(0, port_base(1) + OFF_ONU + 4 * 100, 0, 0, data, error, waits);
        expect_true(!error && (data == model[1].onu[100]), "host ONU read behind sweep reads");
        expect_true(waits > 30, $sformatf("host ONU read waits for the sweep (%0d)", waits));
      end
    join

    // Placer window reads hold a host window read.
    fork
      begin
        for (int t = 0; t < 40; t++) begin
          window_read_valid = 1'b1;
          window_read_port  = PORT_W'(t % P);
          window_read_index = WINDOW_W'(t);
          step();
        end
        window_read_valid = 1'b0;
      end
      begin
        step(3);
        apb(0, port_base(2) + OFF_WINDOW + 8 * 9 + 4, 0, 0, data, error, waits);
        expect_true(!error && (data == model[2].window[9][1]), "host window read behind the placer");
        expect_true(waits > 30, $sformatf("host window read waits for the placer (%0d)", waits));
      end
    join

    // Port 0 copies eight latency-critical windows while the host writes
    // single ONU entries and single window words of port 1, and the placer
    // reads port 0 in some cycles.
    for (int w = 0; w < 8; w++) begin
      set_window(0, 8 * w + 3, 1, 1000 * w, 100, 40 + w, 1, 0, 0, 5);
    end
    model[0].check();
    write_word(port_base(0) + OFF_COMMIT, 1);
    while (!bank_swap[0]) step();
    writes            = 0;
    done              = 0;
    errors            = 0;
    onu_copy_holds    = 0;
    window_copy_holds = 0;
    fork
      begin
        while (commit_busy[0]) begin
          if (writes % 3 == 2) begin
            old_word = 32'($urandom) & 32'hC77F_FFFF;
            write_word(port_base(1) + OFF_WINDOW + 8 * (writes % 64) + 4, old_word);
            model[1].window[writes%64][1] = old_word;
          end else begin
            set_onu(1, (writes * 5) % 128, 1'($urandom_range(0, 1)), $urandom_range(0, 3),
                    $urandom_range(0, 15), $urandom_range(0, 255));
          end
          writes++;
        end
        done = 1;
      end
      begin
        while (!done) begin
          window_read_valid = ($urandom_range(0, 3) == 0);
          window_read_port  = 0;
          window_read_index = WINDOW_W'($urandom_range(0, WINDOWS_PER_PORT - 1));
          step();
        end
        window_read_valid = 1'b0;
      end
    join
    expect_true(writes > 40, $sformatf("host writes during the copy (%0d)", writes));
    $display("tb_regs: copy words held for host writes: %0d ONU, %0d window", onu_copy_holds,
             window_copy_holds);
    expect_true((onu_copy_holds > 0) && (window_copy_holds > 0), "copy words held for host writes");
    commit_status(0, state, step_code, commit_error, entry);
    expect_equal(state, 2, "copy beside host writes done");

    // Both shadow banks read back whole, and port 1's new bank after its commit
    for (int o = 0; o < ONUS_PER_PORT; o++) begin
      read_word(port_base(0) + OFF_ONU + 4 * o, data);
      if (data !== model[0].onu[o]) errors++;
      read_word(port_base(1) + OFF_ONU + 4 * o, data);
      if (data !== model[1].onu[o]) errors++;
    end
    for (int w = 0; w < WINDOWS_PER_PORT; w++) begin
      for (int word = 0; word < 2; word++) begin
        read_word(port_base(0) + OFF_WINDOW + 8 * w + 4 * word, data);
        if (data !== model[0].window[w][word]) errors++;
        read_word(port_base(1) + OFF_WINDOW + 8 * w + 4 * word, data);
        if (data !== model[1].window[w][word]) errors++;
      end
    end
    expect_equal(errors, 0, "shadow banks after a copy that met host writes");
    commit_and_check(1, "port 1 written during the copy of port 0");
    for (int o = 0; o < ONUS_PER_PORT; o++) begin
      read_active_onu(1, o, onu_data);
      if (32'(onu_data) !== model[1].onu[o]) errors++;
      read_active_onu(0, o, onu_data);
      if (32'(onu_data) !== model[0].onu[o]) errors++;
    end
    for (int w = 0; w < WINDOWS_PER_PORT; w++) begin
      read_active_window(1, w, window_data);
      if (64'(window_data) !== {model[1].window[w][1], model[1].window[w][0]}) errors++;
    end
    expect_equal(errors, 0, "active banks after the copy and the commit");

    // A reset in the middle of a copy clears both banks of every port.
    commit_and_check(2, "port 2 before the reset");
    set_onu(2, 6, 1, 1, 2, 3);
    model[2].check();
    write_word(port_base(2) + OFF_COMMIT, 1);
    while (!bank_swap[2]) step();
    step(40);
    expect_true(commit_busy[2], "reset lands in the copy");
    do_reset(3);
    for (int port = 0; port < P; port++) begin
      read_active_onu(port, 6, onu_data);
      if (onu_data !== '0) errors++;
      read_active_window(port, 3, window_data);
      if (window_data !== '0) errors++;
      read_word(port_base(port) + OFF_ONU + 4 * 6, data);
      if (data !== '0) errors++;
      read_word(port_base(port) + OFF_WINDOW + 8 * 3 + 4, data);
      if (data !== '0) errors++;
    end
    expect_equal(errors, 0, "tables cleared by a reset in the copy");

    // A table write set up in the first cycle after reset waits for the
    // sweep, which does not overwrite it.
    do_reset(3, 0);
    old_word = {1'b1, 11'd0, 4'd1, 8'd1, 6'd0, 2'd3};
    apb(1, port_base(2) + OFF_ONU + 4 * 6, old_word, 4'hF, data, error, waits);
    model[2].onu[6] = old_word;
    expect_true(!error, "table write held through the sweep");
    expect_true(waits >= SWEEP - 2, $sformatf("table write waits for the sweep (%0d)", waits));
    read_word(port_base(2) + OFF_ONU + 4 * 6, data);
    expect_equal(data, old_word, "table write held through the sweep, read back");
    commit_and_check(2, "first commit after the reset");
    read_active_onu(2, 6, onu_data);
    expect_equal(32'(onu_data), model[2].onu[6], "active entry of the first commit after reset");
  endtask

  // Placer reads that delay the window words past SLA entry 511 make the
  // last window word end the copy, and a host read held through the copy
  // returns that word as copied.
  task automatic test_window_copy_last();
    logic [31:0] data;
    logic [31:0] old_word;
    bit error;
    int waits;
    int state, commit_error, entry;

    old_word = model[2].window[63][1];
    set_window(2, 63, 1, 2000, 40, 7, 0, 0, 0, 3);
    expect_true(model[2].window[63][1] != old_word, "last window changed by the commit");
    model[2].check();
    write_word(port_base(2) + OFF_COMMIT, 1);
    while (!bank_swap[2]) step();
    fork
      begin
        for (int t = 0; t < 600; t++) begin
          window_read_valid = 1'b1;
          window_read_port  = PORT_W'(t % P);
          window_read_index = WINDOW_W'(t % WINDOWS_PER_PORT);
          step();
        end
        window_read_valid = 1'b0;
      end
      begin
        step(10);
        apb(0, port_base(2) + OFF_WINDOW + 8 * 63 + 4, 0, 0, data, error, waits);
        expect_true(!error && (data == model[2].window[63][1]),
                    "host read of the last window word after a copy that it ends");
        expect_true(waits > 590, $sformatf("host read waits for the window copy (%0d)", waits));
      end
    join
    wait_commit(2, state, commit_error, entry);
    expect_equal(state, 2, "commit done after a copy that its window words end");
  endtask

  // Counters, interrupts and o_irq
  task automatic test_events();
    logic [31:0] data;
    bit error;
    int waits;

    write_word(port_base(0) + OFF_IRQ_MASK, 32'hFFFF);
    write_word(port_base(0) + OFF_IRQ_STATUS, 32'hFFFF);
    step(3);
    expect_equal(irq, 0, "interrupt low after clear");
    event_in[0][3] = 1'b1;  // event 7, ranging failed
    step();
    event_in[0][3] = 1'b0;
    expect_equal(irq, 0, "interrupt not yet raised");
    step();
    expect_equal(irq, 1, "interrupt two cycles after the pulse");
    read_expect(port_base(0) + OFF_EVENT_COUNT + 4 * 7, 1, "event counted");
    read_expect(port_base(0) + OFF_EVENT_COUNT + 4 * 7, 0, "read clears the count");

    // Pulse and W1C of the same bit in one cycle: the bit stays set
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 20'(port_base(0) + OFF_IRQ_STATUS);
    pwdata  = 32'h0000_0080;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    event_in[0][3] = 1'b1;
    step();
    event_in[0][3] = 1'b0;
    while (!pready) step();
    step();
    psel    = 1'b0;
    penable = 1'b0;
    read_word(port_base(0) + OFF_IRQ_STATUS, data);
    expect_equal(data[7], 1, "pulse wins over clear");
    write_word(port_base(0) + OFF_IRQ_STATUS, 32'h0000_0080);
    read_word(port_base(0) + OFF_IRQ_STATUS, data);
    expect_equal(data[7], 0, "cleared by W1C");

    // Read and pulse in one cycle: the read returns the old count
    event_in[0][4] = 1'b1;  // event 8
    step(5);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 20'(port_base(0) + OFF_EVENT_COUNT + 4 * 8);
    step();
    penable = 1'b1;
    step();
    event_in[0][4] = 1'b0;
    while (!pready) step();
    data = prdata;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    expect_equal(data, 6, "count before the read cycle");
    read_expect(port_base(0) + OFF_EVENT_COUNT + 4 * 8, 1, "pulse in the read cycle kept");

    // Saturation
    event_in[1][8] = 1'b1;  // event 12
    step(70000);
    event_in[1][8] = 1'b0;
    read_expect(port_base(1) + OFF_EVENT_COUNT + 4 * 12, 65535, "counter saturates");

    // Global malformed hint interrupt
    write_word(ADDR_GLOBAL_IRQ_MASK, 1);
    malformed_hint = 1'b1;
    step();
    malformed_hint = 1'b0;
    step(2);
    read_expect(ADDR_MALFORMED_HINTS, 1, "malformed hint counted");
    read_word(ADDR_STATUS, data);
    expect_equal(data[20], 1, "global interrupt pending");
    write_word(ADDR_GLOBAL_IRQ, 1);
    write_word(ADDR_GLOBAL_IRQ_MASK, 0);
    for (int port = 0; port < P; port++) begin
      write_word(port_base(port) + OFF_IRQ_MASK, 0);
    end
    step(2);
    expect_equal(irq, 0, "interrupt low when masked");
  endtask

  // Four ports swap at one frame start. The copies run in turn from the port
  // after the last one that copied, and datapath reads of the first port's
  // SLA table during its copy delay the streams.
  task automatic test_copy_streams();
    int state, step_code, error, entry;
    int length, first;
    longint swap_seen;

    set_sla(0, 1, 0, 1, 2, 20);
    for (int port = 0; port < P; port++) begin
      set_sla(port, 60, 1, 2, 0, 0, 0, 10);
      set_window(port, 20, 1, 36000, 100, 60, 1);
      set_sla(port, 61, 1, 3, 0, 0, 50);
    end

    // Port 1 copies last, so port 2 is first in turn
    commit_and_check(1, "port 1 before the common swap");
    expect_equal(copy_port_order[$], 1, "port 1 copied last");
    for (int port = 0; port < P; port++) begin
      frame_status[port].in_sync = 1'b1;
      model[port].check();
      expect_equal(model[port].error, 0, $sformatf("copy test configuration of port %0d", port));
      write_word(port_base(port) + OFF_COMMIT, 1);
    end
    for (int port = 0; port < P; port++) begin
      do begin
        commit_status(port, state, step_code, error, entry);
        if (step_code != 2) step(50);
      end while ((state == 1) && (step_code != 2));
      expect_equal(step_code, 2, $sformatf("port %0d waits for the frame start", port));
    end

    first = (copy_port_order.size() == 0) ? 0 : (copy_port_order[$] + 1) % P;
    copy_port_order.delete();
    for (int port = 0; port < P; port++) frame_status[port].frame_start = 1'b1;
    step();
    for (int port = 0; port < P; port++) frame_status[port].frame_start = 1'b0;
    expect_true(bank_swap == '1, "four swaps in one cycle");
    swap_seen = cycle;
    step(19);
    for (int read = 0; read < 100; read++) begin
      sla_read_valid = 1'b1;
      sla_read_port  = PORT_W'(first);
      sla_read_alloc = ALLOC_W'(read * 5);
      step();
    end
    sla_read_valid = 1'b0;
    for (int port = 0; port < P; port++) begin
      wait_commit(port, state, error, entry);
      expect_equal(state, 2, $sformatf("port %0d done after its copy", port));
      expect_equal(assured_allocs[port], model[port].assured_allocs(), $sformatf(
                   "assured allocations of port %0d", port));
      frame_status[port].in_sync = 1'b0;
    end
    expect_equal(assured_allocs[0], 2, "assured count with a disabled allocation");
    expect_equal(copy_port_order.size(), P, "one copy run per port");
    foreach (copy_port_order[run]) begin
      expect_equal(copy_port_order[run], (first + run) % P, $sformatf("copy run %0d in turn", run));
    end
    length = int'(copy_last_cycle - swap_seen);
    $display("tb_regs: four copies ended %0d cycles after the bank swap", length);
    expect_equal(length, P * (ALLOCS_PER_PORT + 2) + 100, "copy length with 100 datapath reads");
  endtask

  // Reads passed to other units, with the time-out
  // ===========================================================================
  // Error correction registers
  // ===========================================================================

  // Sampled at the rising edge, so each value is the one of the cycle that
  // the edge ends.
  longint interval_write_cycle;
  longint interval_change_cycle;
  int interval_writes;
  logic [31:0] interval_last;
  longint ready_cycle;
  longint inject_rise_cycle;
  longint inject_fall_cycle;
  bit inject_valid_last;
  logic [35:0] command_last;
  int command_changes;

  always @(posedge clk) begin
    logic [35:0] command;
    command = {inject_instance, inject_word, inject_lane, inject_first, inject_second, inject_two};
    if (scrub_interval_write === 1'b1) begin
      interval_writes++;
      interval_write_cycle = longint'(cycle);
    end
    if (scrub_interval !== interval_last) interval_change_cycle = longint'(cycle);
    interval_last = scrub_interval;
    if (pready) ready_cycle = longint'(cycle);
    if (inject_valid && !inject_valid_last) inject_rise_cycle = longint'(cycle);
    if (!inject_valid && inject_valid_last) inject_fall_cycle = longint'(cycle);
    if (rst_n && inject_valid && inject_valid_last && (command !== command_last)) begin
      command_changes++;
    end
    inject_valid_last = inject_valid;
    command_last      = command;
  end

  function automatic logic [31:0] ecc_word(int ram, int lane, int word);
    return 32'((ram << 16) | (lane << 12) | word);
  endfunction

  function automatic logic [31:0] inject_one(int position);
    return 32'h8000_0000 | 32'(position);
  endfunction

  function automatic logic [31:0] inject_two_bits(int first, int second);
    return 32'h8001_0000 | 32'(second << 8) | 32'(first);
  endfunction

  // Report of one group's owner for the cycle that starts at this edge
  task automatic report_group(int group, int corrected, int uncorrectable, int ram = 0,
                              int word = 0, int lane = 0);
    ecc_corrected[group]      = 5'(corrected);
    ecc_uncorrectable[group]  = 5'(uncorrectable);
    ecc_first_valid[group]    = (uncorrectable != 0);
    ecc_first_instance[group] = 7'(ram);
    ecc_first_word[group]     = 12'(word);
    ecc_first_lane[group]     = 2'(lane);
  endtask

  task automatic clear_reports();
    ecc_corrected      = '0;
    ecc_uncorrectable  = '0;
    ecc_first_valid    = '0;
    ecc_first_instance = '0;
    ecc_first_word     = '0;
    ecc_first_lane     = '0;
    ecc_scrub_writes   = '0;
    ecc_inject_done    = '0;
    scrub_slot         = 1'b0;
  endtask

  task automatic read_count(int group, int corrected, int uncorrectable, string what);
    read_expect(ADDR_ECC_COUNT + 4 * group, 32'((uncorrectable << 16) | corrected), what);
  endtask

  // Access, byte strobes and the scrub interval path
  task automatic test_ecc_registers();
    logic [31:0] data;
    bit error;
    int waits;
    int writes;

    apb(0, ADDR_ECC_CLEAR, 0, 0, data, error, waits);
    expect_true(!error && (data == 0), "ECC_CLEAR reads 0");
    apb(0, ADDR_ECC_COUNT + 4 * GROUPS, 0, 0, data, error, waits);
    expect_true(error, "word after the last error count unmapped");
    apb(0, 'h0005C, 0, 0, data, error, waits);
    expect_true(error, "word between the injection and the counts unmapped");
    write_word(ADDR_ECC_FIRST, 32'hFFFF_FFFF, 1);
    write_word(ADDR_SCRUB_WRITES, 1, 1);
    write_word(ADDR_ECC_COUNT, 1, 1);
    write_word(ADDR_ECC_COUNT + 4 * (GROUPS - 1), 1, 1);
    read_expect(ADDR_ECC_COUNT, 0, "read-only count unchanged");

    // Global interrupt bits and mask
    write_word(ADDR_GLOBAL_IRQ_MASK, 32'hFFFF_FFFF);
    read_expect(ADDR_GLOBAL_IRQ_MASK, 32'h0000_0007, "global mask bits");
    write_word(ADDR_GLOBAL_IRQ_MASK, 32'h0000_0004);

    // SCRUB_INTERVAL with byte strobes. The power coordinator sees the write
    // in the access cycle and the new value from the next cycle.
    writes = interval_writes;
    apb(1, ADDR_SCRUB_INTERVAL, 32'h1234_5678, 4'h5, data, error, waits);
    expect_true(!error && (waits == 1), "scrub interval write, one wait state");
    expect_equal(interval_writes, writes + 1, "one interval write pulse");
    expect_equal(interval_write_cycle, ready_cycle - 1, "pulse in the access cycle");
    expect_equal(interval_change_cycle, ready_cycle, "new interval from the next cycle");
    expect_equal(scrub_interval, 32'h0034_2878, "strobed interval output");
    read_expect(ADDR_SCRUB_INTERVAL, 32'h0034_2878, "strobed interval read");
    apb(1, ADDR_SCRUB_INTERVAL, 32'h0000_0009, 4'h0, data, error, waits);
    expect_true(!error, "interval write without strobes");
    expect_equal(interval_writes, writes + 1, "no pulse for a write that changes nothing");
    read_expect(ADDR_SCRUB_INTERVAL, 32'h0034_2878, "no strobe changes nothing");
    write_word(ADDR_SCRUB_INTERVAL, 0);
    expect_equal(scrub_interval, 0, "interval 0");
    expect_equal(interval_writes, writes + 2, "pulse for a write of 0");
    write_word(ADDR_SCRUB_INTERVAL, SCRUB_RESET);
    expect_equal(scrub_interval, SCRUB_RESET, "interval restored");

    // Target and command fields read back as written
    write_word(ADDR_ECC_TARGET, 32'hFFFF_FFFF);
    read_expect(ADDR_ECC_TARGET, 32'h007F_3FFF, "target fields");
    apb(1, ADDR_ECC_TARGET, 32'h0, 4'h2, data, error, waits);
    read_expect(ADDR_ECC_TARGET, 32'h007F_00FF, "target byte 1 written alone");
    write_word(ADDR_ECC_INJECT, 32'h3FFF_FFFF);
    read_expect(ADDR_ECC_INJECT, 32'h0001_7F7F, "command fields");
    write_word(ADDR_ECC_INJECT, 32'h7FFF_0000);
    read_expect(ADDR_ECC_INJECT, 32'h0001_7F7F, "fields kept by a cancel without a command");
    expect_true(!inject_valid, "bit 30 alone starts nothing");
    write_word(ADDR_ECC_TARGET, 0);
    write_word(ADDR_ECC_INJECT, 0);
  endtask

  // Counters, interrupt causes, first error and clear
  task automatic test_ecc_counts();
    logic [31:0] data;
    int sum;

    write_word(ADDR_ECC_CLEAR, 1);
    write_word(ADDR_GLOBAL_IRQ, 32'h7);
    write_word(ADDR_GLOBAL_IRQ_MASK, 32'h2);
    step(2);
    expect_equal(irq, 0, "interrupt low before any error");

    // A lane counted in one cycle is added at the end of the next, and the
    // corrected cause raises the interrupt in the cycle after that.
    report_group(GROUP_CREDIT, 3, 0);
    step();
    clear_reports();
    step();
    expect_equal(irq, 0, "no interrupt in the cycle of the add");
    step();
    expect_equal(irq, 1, "corrected error interrupt three cycles after the report");
    read_count(GROUP_CREDIT, 3, 0, "corrected lanes of one cycle added");
    read_expect(ADDR_GLOBAL_IRQ, 32'h2, "corrected cause");
    write_word(ADDR_GLOBAL_IRQ, 32'h2);
    step(2);
    expect_equal(irq, 0, "interrupt low after the clear");

    // The reset mask enables the uncorrectable cause alone
    write_word(ADDR_GLOBAL_IRQ_MASK, 32'h4);
    report_group(GROUP_WORK, 2, 0);
    step();
    clear_reports();
    step(3);
    expect_equal(irq, 0, "corrected error masked");
    report_group(GROUP_WORK, 0, 2, 83, 200, 1);
    step();
    clear_reports();
    step(2);
    expect_equal(irq, 1, "uncorrectable error interrupt");
    read_count(GROUP_WORK, 2, 2, "work group counts");
    read_expect(ADDR_GLOBAL_IRQ, 32'h6, "both causes set");
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(83, 1, 200), "first error of the work RAM");
    read_word(ADDR_STATUS, data);
    expect_equal(data[20], 1, "global interrupt pending");
    write_word(ADDR_GLOBAL_IRQ, 32'h6);
    step(2);
    expect_equal(irq, 0, "interrupt low after both causes clear");

    // Every group counts on its own, the tables group has no reporter here
    for (int group = 0; group < GROUPS; group++) begin
      if (group == GROUP_TABLES) continue;
      report_group(group, group + 1, 0);
    end
    step();
    clear_reports();
    step(2);
    read_count(GROUP_OCCUPANCY, 1, 0, "occupancy group");
    read_count(GROUP_CREDIT, 5, 0, "credit group");
    read_count(GROUP_ESTIMATE, 3, 0, "estimate group");
    read_count(GROUP_WORK, 6, 2, "work group");
    read_count(GROUP_TABLES, 0, 0, "tables group");
    read_count(GROUP_LISTS, 6, 0, "lists group");
    read_count(GROUP_SUPERVISOR, 7, 0, "supervisor group");

    // A later error leaves the first one in place
    report_group(GROUP_ESTIMATE, 0, 1, 79, 3, 0);
    step();
    clear_reports();
    step(2);
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(83, 1, 200), "first error held");
    read_count(GROUP_ESTIMATE, 3, 1, "estimate group after a second error");

    // Tie rule: the lowest instance of the cycle that sets the first error
    write_word(ADDR_ECC_CLEAR, 1);
    read_expect(ADDR_ECC_FIRST, 0, "first error cleared");
    read_count(GROUP_CREDIT, 0, 0, "counts cleared");
    report_group(GROUP_SUPERVISOR, 0, 1, 92, 5, 0);
    report_group(GROUP_LISTS, 0, 2, 84, 17, 1);
    report_group(GROUP_WORK, 0, 1, 83, 255, 1);
    report_group(GROUP_CREDIT, 0, 1, 76, 511, 0);
    report_group(GROUP_ESTIMATE, 0, 1, 80, 0, 0);
    step();
    clear_reports();
    step(2);
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(76, 0, 511), "lowest instance taken");
    write_word(ADDR_ECC_CLEAR, 1);
    report_group(GROUP_LISTS, 0, 1, 91, 255, 1);
    report_group(GROUP_SUPERVISOR, 0, 1, 95, 127, 0);
    report_group(GROUP_OCCUPANCY, 0, 1, 74, 'hABC, 0);
    step();
    clear_reports();
    step(2);
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(74, 0, 'hABC), "hint word first");

    // Scrub writes of several owners in one cycle add together
    write_word(ADDR_ECC_CLEAR, 1);
    scrub_slot = 1'b1;
    sum        = 0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group == GROUP_TABLES) continue;
      ecc_scrub_writes[group] = 5'(group + 1);
      sum += group + 1;
    end
    step();
    clear_reports();
    step(2);
    read_expect(ADDR_SCRUB_WRITES, sum, "scrub writes of one cycle");

    // Saturation, and the causes still set at a saturated counter
    scrub_slot = 1'b1;
    report_group(GROUP_OCCUPANCY, 31, 31, 61, 7, 0);
    ecc_scrub_writes[GROUP_SUPERVISOR] = 5'd31;
    step(2200);
    clear_reports();
    step(2);
    read_count(GROUP_OCCUPANCY, 65535, 65535, "counters saturate");
    read_expect(ADDR_SCRUB_WRITES, 65535, "scrub writes saturate");
    write_word(ADDR_GLOBAL_IRQ, 32'h7);
    report_group(GROUP_OCCUPANCY, 1, 1, 60, 7, 0);
    step();
    clear_reports();
    step(2);
    read_count(GROUP_OCCUPANCY, 65535, 65535, "saturated counters stay");
    read_expect(ADDR_GLOBAL_IRQ, 32'h6, "causes set at a saturated counter");
    write_word(ADDR_GLOBAL_IRQ, 32'h7);

    // ECC_CLEAR in one cycle with errors and scrub writes. What is added at
    // the end of the clear cycle or later is counted, what was added before
    // is not.
    report_group(GROUP_ESTIMATE, 7, 0);
    step();
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 20'(ADDR_ECC_CLEAR);
    pwdata = 32'h1;
    pstrb  = 4'hF;
    clear_reports();
    report_group(GROUP_ESTIMATE, 3, 0);
    report_group(GROUP_SUPERVISOR, 0, 1, 93, 100, 0);
    scrub_slot                     = 1'b1;
    ecc_scrub_writes[GROUP_LISTS]  = 5'd2;
    step();
    penable = 1'b1;
    clear_reports();
    report_group(GROUP_ESTIMATE, 5, 0);
    scrub_slot                    = 1'b1;
    ecc_scrub_writes[GROUP_LISTS] = 5'd4;
    step();
    clear_reports();
    expect_true(pready && !pslverr, "clear written in one access cycle");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    step(2);
    read_count(GROUP_ESTIMATE, 8, 0, "errors of the clear cycle counted after it");
    read_count(GROUP_OCCUPANCY, 0, 0, "saturated counter cleared");
    read_count(GROUP_SUPERVISOR, 0, 1, "uncorrectable of the clear cycle");
    read_expect(ADDR_SCRUB_WRITES, 6, "scrub writes of the clear cycle counted after it");
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(93, 0, 100),
                "first error of the clear cycle");
    write_word(ADDR_ECC_CLEAR, 1);
    write_word(ADDR_GLOBAL_IRQ, 32'h7);
  endtask

  // Start, acceptance, refusals, busy, done and cancel
  task automatic try_command(int ram, int lane, int word, logic [31:0] command, bit accept,
                             string what);
    logic [31:0] data;
    bit error;
    int waits;
    write_word(ADDR_ECC_TARGET, ecc_word(ram, lane, word));
    write_word(ADDR_ECC_INJECT, 32'h0000_0102);
    apb(1, ADDR_ECC_INJECT, command, 4'hF, data, error, waits);
    expect_equal(error, !accept, {what, ": refusal"});
    expect_equal(inject_valid, accept, {what, ": pending"});
    if (accept) begin
      expect_true((inject_instance == ram) && (inject_word == word) &&
                  (inject_lane == lane) && (inject_first == command[6:0]) &&
                  (inject_two == command[16]) &&
                  (!command[16] || (inject_second == command[14:8])),
                  {what, ": command outputs"});
      write_word(ADDR_ECC_INJECT, 32'h4000_0000);
      expect_true(!inject_valid, {what, ": cancelled"});
    end else begin
      read_expect(ADDR_ECC_INJECT, 32'h0000_0102, {what, ": refused command stores nothing"});
    end
  endtask

  task automatic test_ecc_injection();
    logic [31:0] data;
    bit error;
    int waits;
    int changes;

    // Accepted commands, one per kind of RAM, at the last word, lane and
    // bit of each
    try_command(0, 0, 511, inject_one(38), 1, "SLA column, bit 38");
    try_command(5, 0, 0, inject_one(21), 1, "size column, bit 21");
    try_command(47, 0, 511, inject_one(21), 1, "size column of port 3, bank 1");
    try_command(48, 3, 'hFF, inject_one(21), 1, "ONU copy 0, port 3, bank 1");
    try_command(50, 0, 0, inject_two_bits(0, 21), 1, "shared ONU copy, two bits");
    try_command(54, 3, 'h3F, inject_one(21), 1, "fallback copy of port 3");
    try_command(56, 1, 'h1FF, inject_one(38), 1, "window copy 1, lane 1");
    try_command(57, 0, 'h3FF, inject_one(29), 1, "phase table");
    try_command(61, 0, 511, inject_one(46), 1, "demand RAM");
    try_command(65, 0, 511, inject_one(25), 1, "flight RAM");
    try_command(66, 0, 0, inject_one(13), 1, "link RAM");
    try_command(73, 0, 511, inject_one(22), 1, "kept entry RAM");
    try_command(74, 0, 'hFFF, inject_one(21), 1, "hint RAM, port 3, slot 1");
    try_command(78, 0, 511, inject_one(63), 1, "credit RAM, bit 63");
    try_command(82, 0, 511, inject_one(29), 1, "estimate RAM");
    try_command(83, 1, 255, inject_one(54), 1, "work RAM, lane 1");
    try_command(84, 0, 255, inject_one(55), 1, "list buffer lane 0, bit 55");
    try_command(91, 1, 0, inject_one(54), 1, "list buffer lane 1, bit 54");
    try_command(95, 0, 127, inject_one(54), 1, "supervisor counters");
    try_command(75, 0, 0, inject_one(0), 1, "first bit 0 with one flip");
    try_command(75, 0, 0, 32'h8000_7F05, 1, "second bit unused with one flip");

    // Refused commands
    try_command(96, 0, 0, inject_one(0), 0, "instance 96");
    try_command(127, 0, 0, inject_one(0), 0, "instance 127");
    try_command(0, 0, 512, inject_one(0), 0, "SLA word 512");
    try_command(0, 1, 0, inject_one(0), 0, "SLA lane 1");
    try_command(0, 0, 0, inject_one(39), 0, "SLA bit 39");
    try_command(11, 0, 0, inject_one(22), 0, "size column bit 22");
    try_command(49, 0, 'h100, inject_one(0), 0, "ONU word past the port field");
    try_command(51, 0, 'h40, inject_one(0), 0, "fallback word past the bank");
    try_command(51, 0, 0, inject_one(22), 0, "fallback bit 22");
    try_command(55, 2, 0, inject_one(0), 0, "window lane 2");
    try_command(55, 0, 'h200, inject_one(0), 0, "window word past the port field");
    try_command(57, 0, 'h400, inject_one(0), 0, "phase word past the port field");
    try_command(57, 0, 0, inject_one(30), 0, "phase bit 30");
    try_command(58, 0, 0, inject_one(47), 0, "demand bit 47");
    try_command(62, 0, 0, inject_one(26), 0, "flight bit 26");
    try_command(66, 0, 0, inject_one(14), 0, "link bit 14");
    try_command(70, 0, 0, inject_one(23), 0, "kept entry bit 23");
    try_command(74, 1, 0, inject_one(0), 0, "hint lane 1");
    try_command(75, 0, 0, inject_one(64), 0, "credit bit 64");
    try_command(79, 0, 0, inject_one(30), 0, "estimate bit 30");
    try_command(83, 2, 0, inject_one(0), 0, "work lane 2");
    try_command(83, 0, 256, inject_one(0), 0, "work word 256");
    try_command(85, 1, 0, inject_one(55), 0, "list buffer lane 1, bit 55");
    try_command(85, 0, 256, inject_one(0), 0, "list buffer word 256");
    try_command(92, 0, 128, inject_one(0), 0, "supervisor counter word 128");
    try_command(92, 0, 0, inject_one(55), 0, "supervisor counter bit 55");
    try_command(75, 0, 0, inject_two_bits(10, 10), 0, "two equal bits");
    try_command(75, 0, 0, inject_two_bits(10, 64), 0, "second bit past the codeword");

    // A command is pending from the cycle after its start, and its fields
    // are held. Every other write of the target or command is refused.
    write_word(ADDR_ECC_TARGET, ecc_word(77, 0, 300));
    apb(1, ADDR_ECC_INJECT, inject_one(63), 4'hF, data, error, waits);
    expect_true(!error, "command started");
    expect_equal(inject_rise_cycle, ready_cycle, "pending from the cycle after the start");
    read_expect(ADDR_ECC_INJECT, 32'h8000_003F, "bit 31 reads 1 while pending");
    changes = command_changes;
    write_word(ADDR_ECC_TARGET, ecc_word(78, 0, 1), 1);
    write_word(ADDR_ECC_INJECT, inject_one(1), 1);
    write_word(ADDR_ECC_INJECT, 32'h0000_0005, 1);
    read_expect(ADDR_ECC_TARGET, ecc_word(77, 0, 300), "target unchanged while pending");
    read_expect(ADDR_ECC_INJECT, 32'h8000_003F, "command unchanged while pending");
    expect_true(inject_valid && (inject_instance == 77) && (inject_word == 300) &&
                (inject_first == 63) && !inject_two, "command outputs held");
    expect_equal(command_changes, changes, "no output change while pending");

    // The owner's done pulse ends the command
    step(20);
    scrub_slot                     = 1'b1;
    ecc_inject_done[GROUP_CREDIT] = 1'b1;
    expect_true(inject_valid, "pending in the cycle of the done pulse");
    step();
    clear_reports();
    expect_true(!inject_valid, "done the cycle after the pulse");
    read_expect(ADDR_ECC_INJECT, 32'h0000_003F, "bit 31 reads 0 after the write");

    // Cancel: pending through the cancel cycle, and a write taken in that
    // cycle may still reach its array in the next one
    apb(1, ADDR_ECC_INJECT, inject_two_bits(1, 2), 4'hF, data, error, waits);
    expect_true(!error && inject_valid, "second command started");
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 20'(ADDR_ECC_INJECT);
    pwdata = 32'h4000_1234;
    pstrb  = 4'hF;
    step();
    penable = 1'b1;
    step();
    expect_true(pready && !pslverr, "cancel accepted");
    scrub_slot                    = 1'b1;
    ecc_inject_done[GROUP_CREDIT] = 1'b1;
    step();
    clear_reports();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    expect_equal(inject_fall_cycle, ready_cycle, "not pending from the cycle after the cancel");
    expect_true(!inject_valid, "late done pulse starts nothing");
    read_expect(ADDR_ECC_INJECT, 32'h0001_0201, "a cancel stores nothing else");
    write_word(ADDR_ECC_INJECT, 32'h4000_0000);
    expect_true(!inject_valid, "cancel without a command does nothing");
    read_expect(ADDR_ECC_INJECT, 32'h0001_0201, "cancel without a command stores nothing");
    write_word(ADDR_ECC_TARGET, ecc_word(75, 0, 4));
    write_word(ADDR_ECC_INJECT, 32'hC000_0307);
    expect_true(!inject_valid, "start and cancel together start nothing");
    read_expect(ADDR_ECC_INJECT, 32'h0001_0201, "start and cancel together store nothing");

    // Reset ends a pending command
    write_word(ADDR_ECC_INJECT, inject_one(5));
    expect_true(inject_valid, "command pending before reset");
    do_reset(3);
    expect_true(!inject_valid, "reset ends the command");
    read_expect(ADDR_ECC_INJECT, 0, "command cleared by reset");
    read_expect(ADDR_ECC_TARGET, 0, "target cleared by reset");
  endtask

  // ===========================================================================
  // Error correction of the table RAMs
  // ===========================================================================

  // RAM instances of the tables
  function automatic int sla_ram(int port, int bank, int column);
    return 12 * port + 6 * bank + column;
  endfunction

  function automatic int onu_word(int port, int bank, int onu);
    return (port << 6) | (bank << 5) | (onu >> 2);
  endfunction

  function automatic int window_word(int port, int bank, int window);
    return (port << 7) | (bank << 6) | window;
  endfunction

  // A pending command is made in the next slot in which its RAM reads.
  task automatic inject(int ram, int lane, int word, logic [31:0] command, string what);
    write_word(ADDR_ECC_TARGET, ecc_word(ram, lane, word));
    write_word(ADDR_ECC_INJECT, command);
    expect_true(inject_valid, {what, ": injection pending"});
    run_slots(1);
    expect_true(!inject_valid, {what, ": injection made in the first slot"});
  endtask

  // Slots back to back, then four idle cycles
  task automatic run_slots(int slots);
    scrub_slot = 1'b1;
    step(4 * slots);
    scrub_slot = 1'b0;
    step(4);
  endtask

  task automatic read_table(int address, output logic [31:0] data, output bit error);
    int waits;
    apb(0, address, 0, 0, data, error, waits);
  endtask

  task automatic commit_expect(int port, int code, int entry, string what);
    int state, error, entry_read;
    write_word(port_base(port) + OFF_COMMIT, 1);
    wait_commit(port, state, error, entry_read);
    expect_equal(state, (code == 0) ? 2 : 3, {what, ": commit state"});
    expect_equal(error, code, {what, ": error code"});
    expect_equal(entry_read, entry, {what, ": failing entry"});
  endtask

  task automatic read_scrub_writes(int expected, string what);
    read_expect(ADDR_SCRUB_WRITES, 32'(expected), what);
  endtask

  // SLA column scrub: the word is written back corrected in s + 3, one flip
  // then a scrub then a second flip leave a correctable word, and the counts
  // follow every read whose data are used.
  task automatic test_ecc_sla_scrub();
    logic [31:0] data;
    bit error;
    int write_at;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    set_sla(0, 5, 1, 0, 1, 10, 500);

    // Port 0 has not swapped, so bank 1 is its shadow bank.
    inject(sla_ram(0, 1, 1), 0, 5, inject_one(3), "SLA flip");
    read_count(GROUP_TABLES, 0, 0, "injection counts nothing");
    read_scrub_writes(0, "injection adds no scrub write");
    read_table(port_base(0) + OFF_SLA + 32 * 5 + 4, data, error);
    expect_true(!error && (data == model[0].sla[5][1]), "SLA host read corrected");
    read_count(GROUP_TABLES, 1, 0, "host read counts its corrected lane");

    // The injection slot left the column's scrub address at 0, so five slots
    // read words 0 to 4 and the sixth reads word 5.
    run_slots(5);
    read_scrub_writes(0, "clean words are not written");
    write_at = -1;
    scrub_slot = 1'b1;
    for (int offset = 0; offset < 6; offset++) begin
      if (offset == 4) scrub_slot = 1'b0;
      if (u_dut.g_port[0].u_tables.g_bank[1].g_column[1].u_ram.i_enable &&
          u_dut.g_port[0].u_tables.g_bank[1].g_column[1].u_ram.i_write) begin
        write_at = offset;
      end
      step();
    end
    step(2);
    expect_equal(write_at, 3, "SLA scrub write in s + 3");
    read_scrub_writes(1, "one SLA scrub write");
    read_count(GROUP_TABLES, 2, 0, "scrub read counts its corrected lane");
    read_table(port_base(0) + OFF_SLA + 32 * 5 + 4, data, error);
    expect_true(!error && (data == model[0].sla[5][1]), "SLA word clean after its scrub");
    read_count(GROUP_TABLES, 2, 0, "read after the scrub is clean");

    // A second flip after the scrub leaves a correctable word.
    inject(sla_ram(0, 1, 1), 0, 5, inject_one(17), "second SLA flip");
    read_table(port_base(0) + OFF_SLA + 32 * 5 + 4, data, error);
    expect_true(!error && (data == model[0].sla[5][1]), "second flip corrected");
    read_count(GROUP_TABLES, 3, 0, "second flip counts as corrected");

    // Two flips with no write between them read uncorrectable: the host read
    // ends with an error and reads 0, and the first error names the word.
    inject(sla_ram(0, 1, 2), 0, 9, inject_one(0), "first of two SLA flips");
    inject(sla_ram(0, 1, 2), 0, 9, inject_one(38), "second of two SLA flips");
    read_table(port_base(0) + OFF_SLA + 32 * 9 + 8, data, error);
    expect_true(error && (data == 0), "uncorrectable SLA host read");
    read_count(GROUP_TABLES, 3, 1, "uncorrectable host read counted");
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(sla_ram(0, 1, 2), 0, 9),
                "first uncorrectable SLA word");
    write_word(ADDR_ECC_CLEAR, 1);
    read_scrub_writes(0, "clear empties the scrub writes");
    read_expect(ADDR_ECC_FIRST, 0, "clear empties the first error");
  endtask

  // A double error that only the scrub finds is reported at the word the
  // scrub read, in an SLA column of the active and of the shadow bank and in
  // a size column. No host or datapath read of these columns comes first.
  task automatic test_ecc_sla_scrub_first();
    int ram  [3];
    int word [3];
    int first[3];
    ram   = '{sla_ram(0, 0, 0), sla_ram(1, 1, 3), sla_ram(3, 1, 5)};
    word  = '{49, 200, 511};
    first = '{0, 3, 20};
    foreach (ram[index]) begin
      do_reset(3);
      inject(ram[index], 0, word[index], inject_two_bits(first[index], first[index] + 1),
             $sformatf("double error in SLA instance %0d", ram[index]));
      read_count(GROUP_TABLES, 0, 0, "injection counts nothing");
      read_expect(ADDR_ECC_FIRST, 0, "no first error before the scrub");

      // The injection slot left the scrub address at 0.
      run_slots(word[index] + 1);
      read_count(GROUP_TABLES, 0, 1, "scrub read counts the uncorrectable lane");
      read_scrub_writes(0, "an uncorrectable word is not written back");
      read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(ram[index], 0, word[index]),
                  $sformatf("first error of the scrub in SLA instance %0d", ram[index]));
    end
  endtask

  // Checks 22 to 24 on disabled and enabled entries, the repair of a table
  // lane from a clean copy, and a host rewrite of an SLA entry
  task automatic test_ecc_commit_checks();
    logic [31:0] data;
    bit error;
    int write_at;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(0);

    // SLA entry 7 is disabled, entry 1 enabled.
    inject(sla_ram(0, 1, 2), 0, 7, inject_two_bits(0, 10), "bad disabled SLA entry");
    commit_expect(0, 23, 7, "check 23 on a disabled entry");
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(sla_ram(0, 1, 2), 0, 7),
                "first error of the walk read");
    read_count(GROUP_TABLES, 0, 1, "walk read counted once");
    set_sla(0, 7, 0, 0);
    inject(sla_ram(0, 1, 0), 0, 1, inject_two_bits(3, 33), "bad enabled SLA entry");
    commit_expect(0, 23, 1, "check 23 on an enabled entry");
    set_sla(0, 1, 1, 1, 2, 20, 0);

    // ONU 9 is disabled. Only the shared copy, which the walk reads, is bad.
    inject(50, 1, onu_word(0, 1, 9), inject_two_bits(2, 20), "bad shared ONU lane");
    write_word(ADDR_ECC_CLEAR, 1);
    commit_expect(0, 22, 9, "check 22 on a disabled entry");
    read_count(GROUP_TABLES, 0, 1, "walk read of the ONU lane counted");

    // The walk's read asked for a repair, which the next slot makes from a
    // copy that reads clean. The write port takes it in s + 2.
    write_at = -1;
    scrub_slot = 1'b1;
    for (int offset = 0; offset < 6; offset++) begin
      if (offset == 4) scrub_slot = 1'b0;
      if (u_dut.u_store.u_rams.g_onu[2].u_ram.i_write) write_at = offset;
      step();
    end
    step(2);
    expect_equal(write_at, 2, "ONU repair write in s + 2");
    read_scrub_writes(1, "repair writes the one bad copy");
    read_count(GROUP_TABLES, 0, 2, "repair read counts the lane again");
    read_table(port_base(0) + OFF_ONU + 4 * 9, data, error);
    expect_true(!error && (data == model[0].onu[9]), "ONU entry repaired");

    // Window 5 is disabled, window 0 enabled, each bad in copy 1 only.
    inject(56, 1, window_word(0, 1, 5), inject_two_bits(0, 38), "bad disabled window");
    commit_expect(0, 24, 5, "check 24 on a disabled window");
    run_slots(1);
    inject(56, 0, window_word(0, 1, 0), inject_two_bits(4, 5), "bad enabled window");
    commit_expect(0, 24, 0, "check 24 on an enabled window");
    run_slots(1);
    read_count(GROUP_TABLES, 0, 6, "walk and repair reads of both windows");
    read_scrub_writes(3, "window repairs write copy 1 only");

    // Every repair and rewrite lets the commit pass.
    commit_and_check(0, "commit after the repairs");
  endtask

  // Repair requests of datapath readers, and a request dropped while another
  // is pending
  task automatic test_ecc_repairs();
    logic [31:0] data;
    bit error;
    onu_entry_t entry;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(1);
    commit_and_check(1, "port 1 configured");

    // Port 1 is now active in bank 1. ONU 2 is bad in the solver's copy and
    // ONU 3 in the placer's copy, both in the same word.
    inject(48, 2, onu_word(1, 1, 2), inject_two_bits(1, 7), "bad solver ONU lane");
    inject(49, 3, onu_word(1, 1, 7), inject_two_bits(1, 7), "bad placer ONU lane");
    onu_read_valid[0] = 1'b1;
    onu_read_port[0]  = PORT_W'(1);
    onu_read_index[0] = ONU_W'(2);
    step();
    onu_read_valid[0] = 1'b0;
    expect_true(onu_read_bad[0], "solver read flags the bad ONU entry");
    read_active_onu(1, 7, entry);
    expect_true(onu_read_bad[1], "placer read flags the bad ONU entry");
    step(2);
    read_count(GROUP_TABLES, 0, 2, "both datapath reads counted");

    // The first request is repaired in the next slot, and the second, made
    // while it was pending, was dropped.
    run_slots(1);
    read_scrub_writes(1, "first request repaired");
    onu_read_valid[0] = 1'b1;
    onu_read_port[0]  = PORT_W'(1);
    onu_read_index[0] = ONU_W'(2);
    step();
    onu_read_valid[0] = 1'b0;
    expect_true(!onu_read_bad[0] && (32'(onu_read_data[0]) == model[1].onu[2]),
                "solver copy repaired");
    read_active_onu(1, 7, entry);
    expect_true(onu_read_bad[1], "dropped request left the placer copy bad");
    step(2);
    run_slots(1);
    read_scrub_writes(2, "second request repaired");
    read_active_onu(1, 7, entry);
    expect_true(!onu_read_bad[1], "placer copy repaired");
    step(2);
    read_count(GROUP_TABLES, 0, 5, "reads and repair reads counted");
  endtask

  // Size words and the copy stream of an entry whose word 0 turned bad after
  // the walk read it
  task automatic test_ecc_size_and_copy();
    sla_entry_t entry;
    int state, error, entry_read;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(2);
    commit_and_check(2, "port 2 configured");

    // Port 2 is active in bank 1. A credit lookup neither judges nor counts
    // the size column.
    inject(sla_ram(2, 1, 5), 0, 101, inject_two_bits(0, 1), "bad active size word");
    inject(sla_ram(2, 0, 5), 0, 100, inject_two_bits(0, 1), "bad shadow size word");
    read_active_sla(2, 101, entry);
    expect_true(!sla_read_bad && (entry.ce_words == 3), "size column not judged");
    step(2);
    read_count(GROUP_TABLES, 0, 0, "size column not counted on a lookup");

    // The walk clears every size word, and the copy of the passing commit
    // rewrites the other bank.
    commit_and_check(2, "commit over a bad size word");
    read_active_sla(2, 100, entry);
    expect_true(!sla_read_bad && (entry.ce_words == 0), "walk rewrote the size word");
    commit_and_check(2, "commit back to bank 1");
    read_active_sla(2, 101, entry);
    expect_true(!sla_read_bad && (entry.ce_words == 0), "copy rewrote the size word");
    read_count(GROUP_TABLES, 0, 0, "no bad size word read by a copy");

    // Word 0 of entry 1 turns bad in the shadow bank after the walk's SLA
    // step. The copy sends it disabled and writes it to the new shadow bank
    // as stored.
    write_word(port_base(2) + OFF_COMMIT, 1);
    step(3000);
    copy_word0_bad[2][1] = 1;
    inject(sla_ram(2, 0, 0), 0, 1, inject_two_bits(5, 6), "word 0 bad after the walk");
    wait_commit(2, state, error, entry_read);
    expect_equal(state, 2, "commit passes after its walk read the entry");
    expect_equal(error, 0, "no error code");
    copy_word0_bad[2][1] = 0;
    read_active_sla(2, 1, entry);
    expect_true(sla_read_bad, "lookup of the bad entry flagged");
    commit_expect(2, 23, 1, "bad word copied into the shadow bank");
    set_sla(2, 1, 1, 1, 2, 20, 0);
    commit_and_check(2, "host rewrite of the bad entry");
  endtask

  // A host write landing on the table's scrub word in s makes the table skip
  // the slot and keep its scrub address.
  task automatic test_ecc_scrub_skip();
    int reads;
    bit skipped;
    bit landing;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);

    // 32 slots bring the ONU scrub address to word {0, 1, 0}.
    run_slots(32);
    fork
      set_onu(0, 1, 1, 1);
      begin
        // The slot starts in the cycle after the write port takes the write.
        // The slot input is driven at the falling edge and the RAM ports
        // sampled at the next rising edge, as the test drives every input.
        @(posedge clk iff (u_dut.u_store.onu_write === 1'b1));
        @(negedge clk);
        scrub_slot = 1'b1;
        @(posedge clk);
        landing = u_dut.u_store.onu_write_r;
        skipped = !u_dut.u_store.u_rams.g_onu[0].u_ram.i_read;
        step(3);
        scrub_slot = 1'b0;
      end
    join
    step(4);
    expect_true(landing, "host write lands in s");
    expect_true(skipped, "no scrub read of the landing word");
    reads = 0;
    scrub_slot = 1'b1;
    @(posedge clk);
    if (u_dut.u_store.u_rams.g_onu[0].u_ram.i_read &&
        (u_dut.u_store.u_rams.g_onu[0].u_ram.i_read_addr == onu_word(0, 1, 0))) begin
      reads++;
    end
    step(3);
    scrub_slot = 1'b0;
    step(4);
    expect_equal(reads, 1, "next slot reads the kept scrub word");
    read_count(GROUP_TABLES, 0, 0, "no error from the meeting");
  endtask

  // Check 24 at a window read after the window step: the command is made
  // pending while the window step reads window copy 1 in every cycle, so its
  // slot falls in the gap before the phase step.
  task automatic test_ecc_later_window_read();
    int state, error, entry;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(0);
    write_word(ADDR_ECC_TARGET, ecc_word(56, 0, window_word(0, 1, 1)));
    write_word(port_base(0) + OFF_COMMIT, 1);
    while (!(u_dut.u_walk.o_window_read && (u_dut.u_walk.o_window_index == 0))) step();
    scrub_slot = 1'b1;
    write_word(ADDR_ECC_INJECT, inject_two_bits(0, 1));
    while (inject_valid) step();
    scrub_slot = 1'b0;
    expect_true(!(u_dut.u_walk.u_window.i_check && u_dut.u_walk.issuing_r),
                "later window read: injection made after the window step's reads");
    wait_commit(0, state, error, entry);
    expect_equal(state, 3, "later window read: commit rejected");
    expect_equal(error, 24, "later window read: error code");
    expect_equal(entry, 1, "later window read: the window as entry");
  endtask

  // Fallback, wake sweep and host readers: the flag of the lane each uses,
  // the first error's word and lane, and the repair of a fallback copy
  task automatic test_ecc_readers();
    logic [31:0] data;
    bit error;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(3);
    set_onu(3, 5, 1, 1, 2, 1);
    commit_and_check(3, "port 3 configured");

    // Port 3 is active in bank 1. ONU 5 is lane 1 of fallback word {1, 1}.
    inject(54, 1, 33, inject_two_bits(3, 9), "bad fallback lane");
    fallback_read_valid[3] = 1'b1;
    fallback_read_onu[3]   = ONU_W'(4);
    step();
    fallback_read_valid[3] = 1'b0;
    expect_true(!fallback_read_bad[3], "lane of another ONU reads clean");
    step(2);
    read_count(GROUP_TABLES, 0, 0, "unused lane not counted");
    fallback_read_valid[3] = 1'b1;
    fallback_read_onu[3]   = ONU_W'(5);
    step();
    fallback_read_valid[3] = 1'b0;
    expect_true(fallback_read_bad[3], "fallback read flags its bad lane");
    step(2);
    read_count(GROUP_TABLES, 0, 1, "fallback lane counted");
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(54, 1, 33), "fallback first error");
    run_slots(1);
    read_scrub_writes(1, "fallback lane repaired from another copy");
    fallback_read_valid[3] = 1'b1;
    step();
    fallback_read_valid[3] = 1'b0;
    expect_true(!fallback_read_bad[3] && (32'(fallback_read_entry[3]) == model[3].onu[5]),
                "fallback entry after the repair");

    // Wake sweep read of a bad shared lane
    inject(50, 2, onu_word(3, 1, 6), inject_two_bits(0, 15), "bad shared lane of the active bank");
    while (!power_read_ready) step();
    power_read_valid = 1'b1;
    power_read_port  = PORT_W'(3);
    power_read_onu   = ONU_W'(6);
    step();
    power_read_valid = 1'b0;
    expect_true(power_read_bad, "wake sweep read flags the bad entry");

    // Host reads of a window word: only the word read is judged
    inject(55, 0, window_word(3, 0, 2), inject_two_bits(7, 30), "bad shadow window word");
    read_table(port_base(3) + OFF_WINDOW + 8 * 2, data, error);
    expect_true(error && (data == 0), "host read of the bad window word");
    read_table(port_base(3) + OFF_WINDOW + 8 * 2 + 4, data, error);
    expect_true(!error && (data == model[3].window[2][1]), "other word of the window");
  endtask

  // A window word that turns bad in the shadow bank after the walk read it:
  // the copy sends no latency-critical word for it, writes the bad lane into
  // both copies of the new shadow bank, and the next commit is rejected
  // until the host rewrites the window.
  task automatic test_ecc_window_copy();
    int state, error, entry;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(1);
    set_window(1, 4, 1, 2000, 100, 1, 1);
    commit_and_check(1, "latency-critical window configured");

    // Bank 0 is now the shadow bank of port 1.
    write_word(ADDR_ECC_TARGET, ecc_word(55, 1, window_word(1, 0, 4)));
    write_word(port_base(1) + OFF_COMMIT, 1);
    step(2000);
    lc_window_bad[1][4] = 1;
    write_word(ADDR_ECC_INJECT, inject_two_bits(2, 35));
    run_slots(1);
    expect_true(!inject_valid, "window copy 0 made bad after the walk's reads");
    wait_commit(1, state, error, entry);
    expect_equal(state, 2, "commit passes on window copy 1");
    lc_window_bad[1][4] = 0;
    commit_expect(1, 24, 4, "bad lane copied into window copy 1");
    set_window(1, 4, 1, 2000, 100, 1, 1);
    commit_and_check(1, "host rewrite of the window");
  endtask

  // Phase table: the solver read's flag, a corrected entry, and the scrub
  // write of s + 2
  task automatic test_ecc_phase_table();
    int write_at;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    base_config(0);
    commit_and_check(0, "port 0 phases written");

    // Port 0 is active in bank 1, whose phase n is word {0, 1, n}.
    inject(57, 0, 128, inject_two_bits(1, 29), "bad phase entry");
    inject(57, 0, 129, inject_one(4), "correctable phase entry");
    phase_read_valid = 1'b1;
    phase_read_port  = PORT_W'(0);
    phase_read_frame = PHASE_W'(0);
    step();
    expect_true(phase_read_bad, "solver read flags the bad phase entry");
    phase_read_frame = PHASE_W'(1);
    step();
    phase_read_valid = 1'b0;
    expect_true(!phase_read_bad && (int'(phase_read_free) == active_phase_free[0][1]) &&
                (int'(phase_read_slots) == active_phase_slots[0][1]),
                "corrected phase entry");
    step(2);
    read_count(GROUP_TABLES, 1, 1, "phase reads counted");
    read_expect(ADDR_ECC_FIRST, 32'h8000_0000 | ecc_word(57, 0, 128), "phase first error");

    // The injections kept the scrub address at 0, so 128 slots read words
    // 0 to 127. Word 128 cannot be corrected, and word 129 is written back.
    run_slots(129);
    read_scrub_writes(0, "uncorrectable phase entry not written");
    write_at = -1;
    scrub_slot = 1'b1;
    for (int offset = 0; offset < 6; offset++) begin
      if (offset == 4) scrub_slot = 1'b0;
      if (u_dut.u_phases.g_slice[0].u_table.i_write) write_at = offset;
      step();
    end
    step(2);
    expect_equal(write_at, 2, "phase scrub write in s + 2");
    read_scrub_writes(1, "one phase scrub write");
    read_count(GROUP_TABLES, 2, 2, "scrub reads of both phase entries counted");
  endtask

  // Lane limits of the table RAMs' injection commands. A start that names
  // the first lane past the RAM's own is refused, and its last lane is taken.
  task automatic test_ecc_lane_limits();
    do_reset(3);
    try_command(sla_ram(1, 0, 2), 0, 7, inject_one(3), 1, "SLA column, lane 0");
    try_command(sla_ram(1, 0, 2), 1, 7, inject_one(3), 0, "SLA column, lane 1");
    try_command(48, 3, 7, inject_one(3), 1, "ONU copy 0, lane 3");
    try_command(55, 1, 7, inject_one(3), 1, "window copy 0, lane 1");
    try_command(56, 2, 7, inject_one(3), 0, "window copy 1, lane 2");
    try_command(57, 0, 7, inject_one(3), 1, "phase table, lane 0");
    try_command(57, 1, 7, inject_one(3), 0, "phase table, lane 1");
  endtask

  // A host write of the word after the slot's read drops the injection
  // write, and the command is made again in the next slot, on the new word.
  task automatic test_ecc_scrub_drop();
    logic [31:0] data;
    bit error;
    bit read_made;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);

    // SLA column 3 of port 2's shadow bank 1, word 20. The host write is
    // taken in s + 1.
    write_word(ADDR_ECC_TARGET, ecc_word(sla_ram(2, 1, 3), 0, 20));
    write_word(ADDR_ECC_INJECT, inject_one(6));
    fork
      write_word(port_base(2) + OFF_SLA + 32 * 20 + 12, 32'h1234_5678);
      begin
        scrub_slot = 1'b1;
        @(posedge clk);
        read_made = u_dut.g_port[2].u_tables.g_bank[1].g_column[3].inject_read;
        step(3);
        scrub_slot = 1'b0;
      end
    join
    expect_true(read_made, "SLA injection read made in s");
    step(4);
    expect_true(inject_valid, "SLA injection dropped by the host write");
    run_slots(1);
    expect_true(!inject_valid, "SLA injection made in the next slot");
    read_table(port_base(2) + OFF_SLA + 32 * 20 + 12, data, error);
    expect_true(!error && (data == (32'h1234_5678 & 32'hFF0F_FFFF)),
                "host data kept and its flip corrected");

    // ONU copy 1, word {2, 1, 1}: the host write of ONU 5 of port 2 is taken
    // in s + 1, before the injection write of s + 2.
    write_word(ADDR_ECC_TARGET, ecc_word(49, 1, onu_word(2, 1, 5)));
    write_word(ADDR_ECC_INJECT, inject_two_bits(0, 1));
    fork
      set_onu(2, 5, 1, 1, 1, 1);
      begin
        scrub_slot = 1'b1;
        @(posedge clk);
        read_made = u_dut.u_store.onu_slot_read;
        step(3);
        scrub_slot = 1'b0;
      end
    join
    expect_true(read_made, "ONU injection read made in s");
    step(4);
    expect_true(inject_valid, "ONU injection dropped by the host write");
    run_slots(1);
    expect_true(!inject_valid, "ONU injection made in the next slot");
    read_count(GROUP_TABLES, 1, 0, "only the host read counted");
  endtask

  // A scrub write of a table copy is dropped when a reader takes its word in
  // the cycle in which the write would reach the array, and an injection
  // dropped this way is made in the next slot.
  task automatic test_ecc_landing_read();
    onu_entry_t entry;
    window_entry_t window;
    bit cancelled;

    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);

    // ONU 1 of port 0 is lane 1 of word {0, 0, 0}, the ONU scrub address
    // after the injection slot. The solver reads it in s + 3.
    inject(48, 1, onu_word(0, 0, 1), inject_one(4), "flip in ONU copy 0");
    scrub_slot = 1'b1;
    step(3);
    onu_read_valid[0] = 1'b1;
    onu_read_port[0]  = PORT_W'(0);
    onu_read_index[0] = ONU_W'(1);
    #0.5 cancelled = u_dut.u_store.u_rams.onu_cancel[0];
    step();
    onu_read_valid[0] = 1'b0;
    entry             = onu_read_data[0];
    scrub_slot        = 1'b0;
    step(4);
    expect_true(cancelled, "ONU scrub write cancelled by the read of its word");
    expect_true(entry == '0, "landing-cycle read returns the stored entry, corrected");
    read_scrub_writes(0, "dropped ONU scrub write not counted");
    read_count(GROUP_TABLES, 2, 0, "scrub read and solver read counted");
    onu_read_valid[0] = 1'b1;
    step();
    onu_read_valid[0] = 1'b0;
    entry             = onu_read_data[0];
    expect_true(entry == '0, "ONU entry still corrected");
    step(2);
    read_count(GROUP_TABLES, 3, 0, "flip still stored after the dropped write");

    // Window 3 of port 0 in window copy 0, read by the placer in s + 3 of
    // the injection slot
    write_word(ADDR_ECC_TARGET, ecc_word(55, 1, window_word(0, 0, 3)));
    write_word(ADDR_ECC_INJECT, inject_one(2));
    scrub_slot = 1'b1;
    step(3);
    window_read_valid = 1'b1;
    window_read_port  = PORT_W'(0);
    window_read_index = WINDOW_W'(3);
    #0.5 cancelled = u_dut.u_store.u_rams.window_cancel[0];
    step();
    window_read_valid = 1'b0;
    scrub_slot        = 1'b0;
    step(4);
    expect_true(cancelled, "window injection write cancelled by the placer read");
    expect_true(inject_valid, "cancelled injection still pending");
    run_slots(1);
    expect_true(!inject_valid, "cancelled injection made in the next slot");
    read_active_window(0, 3, window);
    expect_true(window == '0, "window entry corrected after the injection");
    read_scrub_writes(0, "injection writes not counted");
  endtask

  // Forty SLA columns read a corrected lane in one slot. Each injected
  // column keeps its scrub address in its own injection slot while the
  // others advance, so after forty slots all of them are at word 39.
  task automatic test_ecc_table_lanes();
    do_reset(3);
    write_word(ADDR_ECC_CLEAR, 1);
    for (int port = 0; port < P; port++) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int column = 0; column < 5; column++) begin
          inject(sla_ram(port, bank, column), 0, 39, inject_one(column + 3),
                 $sformatf("flip in SLA instance %0d", sla_ram(port, bank, column)));
        end
      end
    end
    read_count(GROUP_TABLES, 0, 0, "injections count nothing");
    run_slots(1);
    read_count(GROUP_TABLES, 40, 0, "forty corrected lanes of one cycle counted");
    read_scrub_writes(40, "forty scrub writes of one cycle counted");
  endtask

  task automatic test_host_reads();
    logic [31:0] data;
    bit error;
    int waits;

    host_read_delay = 0;
    apb(0, port_base(1) + OFF_OCCUPANCY + 8 * 300 + 4, 0, 0, data, error, waits);
    expect_true(!error && (data == {8'd1, 5'd1, 9'd300, 8'h5A, 1'b0, 1'b1}), "occupancy read");
    expect_equal(waits, 2, "fastest host read");
    host_read_delay = 100;
    apb(0, port_base(2) + OFF_SUPERVISOR + 8 * 5, 0, 0, data, error, waits);
    expect_true(!error && (data == {8'd0, 5'd2, 9'd5, 8'h5A, 1'b0, 1'b0}), "supervisor read");
    expect_equal(waits, 102, "host read waits for the owner");
    apb(0, ADDR_ACTIVITY + 4 * 17, 0, 0, data, error, waits);
    expect_true(!error && (data[31:24] == 4), "activity read");
    apb(0, ADDR_ACTIVITY + 4 * 18, 0, 0, data, error, waits);
    expect_true(error, "activity past the last counter");
    write_word(ADDR_ACTIVITY_CLEAR, 1);

    // An answer with the owner's error flag ends with PSLVERR and reads 0,
    // and is no time-out.
    host_read_bad = 1;
    host_read_delay = 0;
    apb(0, port_base(0) + OFF_OCCUPANCY + 8 * 17, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "uncorrectable occupancy read");
    expect_equal(waits, 2, "uncorrectable read answered at once");
    host_read_delay = 7;
    apb(0, port_base(1) + 'h2000 + 8 * 511 + 4, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "uncorrectable credit read");
    expect_equal(waits, 9, "uncorrectable read waits for the owner");
    apb(0, port_base(2) + 'h3000 + 8 * 40, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "uncorrectable estimate read");
    apb(0, port_base(3) + OFF_SUPERVISOR + 8 * 127 + 4, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "uncorrectable supervisor read");
    host_read_bad = 0;
    for (int port = 0; port < P; port++) begin
      read_expect(port_base(port) + OFF_EVENT_COUNT + 4 * 3, 0,
                  $sformatf("uncorrectable read of port %0d is no time-out", port));
    end
    apb(0, port_base(2) + 'h3000 + 8 * 40, 0, 0, data, error, waits);
    expect_true(!error && (data == {8'd3, 5'd2, 9'd40, 8'h5A, 1'b0, 1'b0}),
                "clean estimate read after the error");
    host_read_delay = -1;
    apb(0, port_base(3) + 'h3000, 0, 0, data, error, waits);
    expect_true(error && (data == 0), "host read timed out");
    expect_equal(waits, TIMEOUT + 1, "time-out bound");
    read_expect(port_base(3) + OFF_EVENT_COUNT + 4 * 3, 1, "time-out counted");
    host_read_delay = 0;
  endtask

  // Random configurations against the model. Each trial injects at most one
  // kind of fault into an otherwise valid configuration.
  task automatic test_random(int count);
    int port;
    int distinct;
    port = 0;
    foreach (outcome_count[code]) outcome_count[code] = 0;
    for (int trial = 0; trial < count; trial++) begin
      int windows, position, fault, cutoff, deadline, eqd_max;
      fault    = $urandom_range(0, 15);
      cutoff   = $urandom_range(CUTOFF_MIN, CUTOFF_MIN + 3000);
      deadline = cutoff + 6000 + $urandom_range(0, 20000);
      // Timing faults: a cutoff below the minimum or a deadline too early
      if (fault == 0) begin
        if ($urandom_range(0, 1) == 0) cutoff = $urandom_range(0, CUTOFF_MIN - 1);
        else deadline = cutoff + 6000 - $urandom_range(1, 20);
      end
      eqd_max = (fault == 6) ? $urandom_range(0, 500) : $urandom_range(2000, 3000);
      set_setting(port, 0, 1);
      set_setting(port, 1, {16'(deadline), 16'(cutoff)});
      set_setting(port, 2, eqd_max);
      set_setting(port, 3, {
                  8'($urandom_range(0, 8)),
                  8'($urandom_range(0, 8)),
                  16'((fault == 11) ? 0 : $urandom_range(1, 20))
                  });
      set_setting(port, 4, {
                  8'd0,
                  8'((fault == 10) ? 250 : $urandom_range(0, 40)),
                  4'((fault == 12) ? 3 : $urandom_range(0, 2)),
                  4'd2
                  });
      set_setting(port, 5, $urandom_range(0, 30));
      set_setting(port, 6, ($urandom_range(0, 2) != 0) ? $urandom_range(1, 16) : 0);
      set_setting(port, 7, {16'($urandom_range(1, 400)), 16'($urandom_range(0, 38000))});
      set_setting(port, 8, {16'($urandom_range(1, 400)), 16'($urandom_range(0, 38000))});
      for (int profile = 0; profile < 4; profile++) begin
        set_profile(port, profile, $urandom_range(0, 8), $urandom_range(0, 8), $urandom_range(
                    (fault == 1) ? 0 : 1, 4));
      end
      for (int o = 0; o < 12; o++) begin
        int wake_log2;
        wake_log2 = $urandom_range(0, 8);
        set_onu(port, o, 1, $urandom_range(0, 3), (fault == 2) ? $urandom_range(0, 9) : wake_log2,
                (fault == 2) ? $urandom_range(0, 255) : $urandom_range(0, (1 << wake_log2) - 1));
      end
      for (int a = 0; a < 24; a++) begin
        int tier;
        tier = $urandom_range(0, 2);
        set_sla(port, a, (a < 16) || ($urandom_range(0, 1) == 0), $urandom_range(
                0, (fault == 3) ? 15 : 11), (fault == 4) ? $urandom_range(0, 3) : tier,
                (fault == 4) ? $urandom_range(0, 2) : $urandom_range(1, 9), ($urandom_range(0, 2
                ) == 0) ? $urandom_range(1, (fault == 5) ? 9000 : 400) : 0, $urandom_range(0, 100),
                ($urandom_range(0, 3) == 0) ? $urandom_range(1, 2) : 0, $urandom_range(0, 40));
      end
      windows  = $urandom_range(0, 12);
      position = $urandom_range(0, 2000);
      for (int w = 0; w < 16; w++) begin
        int size, gap;
        size = $urandom_range(400, 900);
        gap  = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 1500);
        if ((fault == 7) && ($urandom_range(0, 3) == 0)) gap = -$urandom_range(1, 300);
        position = position + gap;
        if (position < 0) position = 0;
        set_window(port, w, w < windows, position, size, ((fault == 8) && ($urandom_range(0, 3
                   ) == 0)) ? $urandom_range(0, 30) : w, $urandom_range(0, 1), $urandom_range(0, 3),
                   (fault == 9) ? $urandom_range(0, 8) : $urandom_range(0, 7),
                   ((fault == 13) && ($urandom_range(0, 3) == 0)) ? $urandom_range(0, 11) : -1);
        // Keep the phase below the period unless a phase fault is wanted
        if ((fault != 9) && (model[port].window[w][1][22:16] >= (1 << model[port].window[w][1][26:24])))
        begin
          set_window(port, w, w < windows, position, size, model[port].window[w][1][8:0],
                     model[port].window[w][1][30], model[port].window[w][1][26:24], 0);
        end
        position = position + size;
      end
      for (int o = 0; o < 12; o++) begin
        int eqd;
        eqd = $urandom_range(0, 2000);
        if (eqd <= active_eqd_max[port]) set_live(port, o, eqd, $urandom_range(0, 1));
      end
      commit_and_check(port, $sformatf("random configuration %0d", trial));
    end
    distinct = 0;
    foreach (outcome_count[code]) begin
      if (outcome_count[code] > 0) distinct++;
      $display("tb_regs: random commits with outcome %0d: %0d", code, outcome_count[code]);
    end
    expect_true((outcome_count[0] > 0) && (distinct >= 8), "random commits reach varied outcomes");
  endtask

  // The longest walk, with a 128-frame period, and a table read held by it
  task automatic test_walk_length();
    int port, state, step_code, error, entry, waits;
    longint start_cycle, walk_cycles;
    logic [31:0] data;
    bit read_error;

    port = 3;
    set_window(port, 7, 1, 30000, 200, 1, 1, 7, 127);
    set_setting(port, 6, 4);
    set_setting(port, 7, {16'd50, 16'd0});
    set_setting(port, 8, {16'd50, 16'd0});
    frame_status[port].in_sync = 1'b1;
    model[port].check();
    expect_equal(model[port].error, 0, "long walk configuration valid");
    write_word(port_base(port) + OFF_COMMIT, 1);
    start_cycle = walk_start_cycle;
    apb(0, port_base(port) + OFF_SLA + 32 * 1, 0, 0, data, read_error, waits);
    expect_true(!read_error && (data == model[port].sla[1][0]), "table read during the walk");
    expect_true(waits > 8000, "table read held by the walk");
    do begin
      commit_status(port, state, step_code, error, entry);
    end while ((state == 1) && (step_code <= 1));
    walk_cycles = walk_done_cycle - start_cycle;
    $display("tb_regs: longest walk took %0d cycles of its slot of 10,000", walk_cycles);
    expect_true(walk_cycles < 10000, "walk within its slot");
    expect_equal(step_code, 2, "long walk passed");
    frame_status[port].in_sync = 1'b0;
    wait_commit(port, state, error, entry);
    expect_equal(state, 2, "long walk committed");
  endtask

  // Exact walk slot: the swap of an in-sync port at the first frame start
  // from 10,000 cycles after its walk start, and a queued port's walk in the
  // cycle its slot is freed
  task automatic wait_cycle(longint target);
    while (longint'(cycle) < target) step();
  endtask

  task automatic pulse_frame_start(int port);
    frame_status[port].frame_start = 1'b1;
    step();
    frame_status[port].frame_start = 1'b0;
  endtask

  task automatic test_commit_slot();
    int state, error, entry;
    longint walk_first;
    longint queued_start;

    // Shadow enable 0 passes without checks, so only the slot counts.
    set_setting(1, 0, 0);
    set_setting(2, 0, 0);
    frame_status[1].in_sync = 1'b1;
    frame_status[2].in_sync = 1'b0;
    wait_cycle(longint'(cycle) + 5);
    write_word(port_base(1) + OFF_COMMIT, 1);
    write_word(port_base(2) + OFF_COMMIT, 1);
    walk_first = commit_ready_cycle[1];
    expect_equal(walk_start_cycle, walk_first, "walk starts in the cycle after the request");

    // A frame start one cycle before the slot ends is too early.
    wait_cycle(walk_first + 9999);
    pulse_frame_start(1);
    step(2);
    expect_equal(swap_cycle[1] > walk_first, 0, "no swap before the slot ends");
    queued_start = walk_start_cycle;
    expect_equal(queued_start, walk_first + 10000, "queued walk starts as the slot is freed");

    // The next frame start swaps, here three cycles after the slot end.
    wait_cycle(walk_first + 10003);
    pulse_frame_start(1);
    step(2);
    expect_equal(swap_cycle[1], walk_first + 10004, "swap at the first frame start after the slot");

    // The out-of-sync port swaps as its own slot ends.
    wait_cycle(queued_start + 10004);
    expect_equal(swap_cycle[2], queued_start + 10001, "out-of-sync swap as the slot ends");
    wait_commit(1, state, error, entry);
    expect_equal(state, 2, "slot commit of port 1 done");
    wait_commit(2, state, error, entry);
    expect_equal(state, 2, "slot commit of port 2 done");
    frame_status[1].in_sync = 1'b0;
  endtask

  // Reset in mid-commit and mid-transfer, and an access right after the sweep
  task automatic test_reset_in_traffic();
    logic [31:0] data;
    bit error;
    int waits;

    base_config(0);
    frame_status[0].in_sync = 1'b1;
    write_word(port_base(0) + OFF_COMMIT, 1);
    step(30);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 20'(port_base(1) + 4);
    pwdata  = 32'h1234_5678;
    pstrb   = 4'hF;
    step();
    penable = 1'b1;
    rst_n   = 1'b0;
    step();
    expect_true(!pready && !irq, "outputs low in reset");
    step(2);
    drive_idle();
    rst_n = 1'b1;
    foreach (model[port]) model[port].clear();

    // Reset that starts in the response cycle of a read, with an interrupt
    // pending: every host output is low in the first reset cycle.
    step(SWEEP + 2);
    write_word(port_base(2) + 4, 32'h2710_0064);
    write_word(port_base(2) + OFF_IRQ_MASK, 32'hFFFF);
    event_in[2][3] = 1'b1;
    step();
    event_in[2][3] = 1'b0;
    step(3);
    expect_equal(irq, 1, "interrupt pending before the reset");
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 20'(port_base(2) + 4);
    step();
    penable = 1'b1;
    while (!pready) step();
    rst_n = 1'b0;
    @(posedge clk);
    expect_true(!pready && !pslverr && (prdata == '0) && !irq,
                "host outputs low in the first reset cycle");
    step(2);
    drive_idle();
    rst_n = 1'b1;
    foreach (model[port]) model[port].clear();

    // A transfer set up in the last cycle of the sweep
    step(SWEEP - 1);
    apb(0, port_base(0) + OFF_COMMIT_STATUS, 0, 0, data, error, waits);
    expect_true(!error && (data == 0), "commit lost in reset");
    expect_equal(waits, 1, "access in the first cycle after the sweep");
    read_expect(port_base(1) + 4, 0, "write in reset lost");
    read_expect(port_base(0) + OFF_SLA, 0, "tables swept after reset");
    expect_true(port_cfg[0] == '0, "active bank cleared");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  int phase_start_cycle = 0;

  function automatic void phase_end(string name);
    $display("%s: %s took %0d cycles, %0d in all", NAME, name, cycle - phase_start_cycle, cycle);
    phase_start_cycle = cycle;
  endfunction

  initial begin
    passed          = 0;
    failed          = 0;
    cycle           = 0;
    host_read_delay = 0;
    rst_n           = 1'b0;
    foreach (model[port]) model[port] = new();
    foreach (swap_cycle[port]) swap_cycle[port] = 0;
    drive_idle();

    if (ECC_TABLES) begin
      test_reset_and_sweep();
      phase_end("reset and sweep");
      test_ecc_sla_scrub();
      test_ecc_sla_scrub_first();
      test_ecc_commit_checks();
      test_ecc_repairs();
      test_ecc_size_and_copy();
      phase_end("SLA and commit checks");
      test_ecc_scrub_skip();
      test_ecc_later_window_read();
      test_ecc_readers();
      test_ecc_window_copy();
      test_ecc_phase_table();
      test_ecc_lane_limits();
      test_ecc_scrub_drop();
      test_ecc_landing_read();
      test_ecc_table_lanes();
      phase_end("readers, drops and counts");
    end else if (PART == 0) begin
      test_reset_and_sweep();
      test_decoder();
      test_commit_basic();
      test_rejections();
      test_write_during_commit();
      phase_end("commits and rejections");
      test_live();
      test_power_reads();
      test_events();
      test_host_reads();
      phase_end("live state, events and host reads");
      test_walk_length();
      test_commit_slot();
      test_copy_streams();
      test_window_copy_last();
      phase_end("walk length, commit slot and copies");
    end else begin
      // Each half draws its own commits from the run's seed.
      void'($urandom(32'(PART) ^ $urandom()));
      test_reset_and_sweep();

      // Wake sweep reads of random ports share the walk's ONU RAM throughout
      // the random commits.
      sweep_noise = 1;
      fork
        begin
          while (sweep_noise) begin
            power_read_valid = ($urandom_range(0, 1) == 1);
            power_read_port  = PORT_W'($urandom_range(0, P - 1));
            power_read_onu   = ONU_W'($urandom_range(0, ONUS_PER_PORT - 1));
            step();
          end
          power_read_valid = 1'b0;
        end
        begin
          test_random(RANDOM_COMMITS);
          sweep_noise = 0;
        end
      join
      phase_end("random commits");
      if (PART == 2) begin
        test_reset_in_traffic();
        test_port_reads();
        test_shared_storage();
        phase_end("reset in traffic, port reads and shared storage");
        test_ecc_registers();
        test_ecc_counts();
        test_ecc_injection();
        phase_end("error registers, counts and injection");
      end
    end
    if (!ECC_TABLES) begin
      expect_equal(shadow_mismatches, 0, "shadow access output on every cycle");
      expect_true(shadow_cycles > 1000, "shadow accesses seen");
    end
    expect_equal(commit_active_orphans, 0, "commit activity only with a busy commit");
    expect_true(cycle <= WATCHDOG_CYCLES / 2, $sformatf(
                "run took %0d cycles, at most half of its watchdog", cycle));

    $display("%s: %0d passed, %0d failed", NAME, passed, failed);
    if (failed > 0) $fatal(1, "%s: failures", NAME);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("%s: %0d passed, %0d failed", NAME, passed, failed + 1);
    $fatal(1, "%s: watchdog time-out", NAME);
  end

endmodule
