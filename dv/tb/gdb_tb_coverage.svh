// =============================================================================
// gdb_tb_coverage.svh : cover points of the ports and the reference model
// =============================================================================

typedef enum int {
  PHASE_BEFORE_CUTOFF  = 0,
  PHASE_SOLVING        = 1,
  PHASE_AFTER_DEADLINE = 2
} frame_phase_e;

typedef enum int {
  STREAM_REPORT = 0,
  STREAM_EVENT  = 1,
  STREAM_GRANT  = 2,
  STREAM_HINT   = 3
} stream_e;

// Frame timing
typedef enum int {
  TIMING_ACQUISITION,
  TIMING_PULSE_IN_PLACE,
  TIMING_MISPLACED_PULSE,
  TIMING_LONG_PULSE,
  TIMING_FLYWHEEL_1,
  TIMING_FLYWHEEL_2,
  TIMING_FLYWHEEL_3,
  TIMING_SYNC_LOSS,
  TIMING_DISABLE_MID_FRAME,
  TIMING_CUTOFF_AT_DEADLINE,
  TIMING_COUNT_WRAP
} timing_item_e;

// Commit requests, refusals and swaps
typedef enum int {
  COMMIT_ITEM_REFUSED_WRITE,
  COMMIT_ITEM_SWAP_AT_FRAME_START,
  COMMIT_ITEM_SWAP_WITHOUT_SYNC,
  COMMIT_ITEM_SWAP_NEXT_TO_SLOT_END,
  COMMIT_ITEM_WALK_QUEUED
} commit_item_e;

typedef enum int {
  SOLVE_NA_WHOLE,
  SOLVE_NA_LEVEL,
  SOLVE_BE_WHOLE,
  SOLVE_BE_LEVEL,
  SOLVE_FILL,
  SOLVE_FILL_SKIPS_ONU,
  SOLVE_ENTRIES_EXHAUSTED,
  SOLVE_EXTRA_SLOTS_EXHAUSTED,
  SOLVE_ONU_MISMATCH,
  SOLVE_POLLS_BEYOND_SLOTS
} solve_item_e;

typedef enum int {
  FALLBACK_PLACEHOLDER,
  FALLBACK_DROPPED_BY_PHASE,
  FALLBACK_DROPPED_BY_ELIGIBILITY,
  FALLBACK_MOVED_BY_DELAY
} fallback_item_e;

typedef enum int {
  POWER_AWAKE_BY_REPORT,
  POWER_AWAKE_BY_HOST,
  POWER_AWAKE_CLEARED,
  POWER_WAKE_IN_DISCOVERY_FRAME
} power_item_e;

typedef enum int {
  DISCOVERY_WITHOUT_RANGING,
  DISCOVERY_WITH_RANGING,
  DISCOVERY_RANGING_DONE,
  DISCOVERY_OUT_OF_RANGE,
  DISCOVERY_TIME_OUT,
  DISCOVERY_QUEUE_FULL,
  DISCOVERY_KEPT_OVER_FALLBACK
} discovery_item_e;

typedef enum int {
  SUPERVISOR_ON_TIME,
  SUPERVISOR_LATE,
  SUPERVISOR_LOST_BY_SKIP,
  SUPERVISOR_LOST_BY_LOSS,
  SUPERVISOR_LOST_BY_CLOSE,
  SUPERVISOR_ROGUE_START,
  SUPERVISOR_ROGUE_END,
  SUPERVISOR_IDLE_ENERGY,
  SUPERVISOR_STALE,
  SUPERVISOR_IN_DISCOVERY
} supervisor_item_e;

typedef enum int {
  MONITOR_RAISE,
  MONITOR_LOWER,
  MONITOR_FULL_UNCHANGED,
  MONITOR_ACTIVATION,
  MONITOR_FIFO_FULL,
  MONITOR_HELD_IN_GATHER
} monitor_item_e;

// Rows of the malformed-input table, in table order
typedef enum int {
  MALFORMED_REPORT_RESERVED,
  MALFORMED_REPORT_ALLOC,
  MALFORMED_HINT_RESERVED,
  MALFORMED_HINT_PORT,
  MALFORMED_HINT_ALLOC,
  MALFORMED_EVENT_KIND,
  MALFORMED_EVENT_ONU,
  MALFORMED_USAGE_ALLOC,
  MALFORMED_USAGE_WORDS,
  MALFORMED_RANGING_IDLE,
  MALFORMED_STALE_TAG,
  MALFORMED_LOSS_UNMATCHED,
  MALFORMED_SYNC_MISPLACED,
  MALFORMED_SYNC_DISABLED,
  MALFORMED_APB_ERROR
} malformed_item_e;

// Outcomes of the RAM error correction, for each counting group
typedef enum int {
  ECC_CORRECTED,
  ECC_UNCORRECTABLE,
  ECC_SCRUB_WRITE_MADE,
  ECC_SCRUB_WRITE_DROPPED,
  ECC_INJECTION_DONE
} ecc_outcome_e;

class gdb_tb_coverage;

  int unsigned port;
  int unsigned phase;
  int unsigned distance;
  int unsigned stream;
  int unsigned side;
  int unsigned run;
  int unsigned kind;
  bit          fallback;
  bit          first_cycle_access;
  bit          frozen;
  bit          init_sweep;
  int unsigned item;
  int unsigned code;
  int unsigned power;
  bit          wake_window;
  int unsigned ecc_group;

  // Injection command as the host sees it
  int unsigned inject_instance;
  bit          inject_started;
  int unsigned inject_group;

  // ===========================================================================
  // 6.1 Frame timing
  // ===========================================================================

  covergroup frame_timing_cg;
    cp_item: coverpoint item {
      bins acquisition = {TIMING_ACQUISITION};
      bins pulse_in_place = {TIMING_PULSE_IN_PLACE};
      bins misplaced_pulse = {TIMING_MISPLACED_PULSE};
      bins long_pulse = {TIMING_LONG_PULSE};
      bins flywheel_1 = {TIMING_FLYWHEEL_1};
      bins flywheel_2 = {TIMING_FLYWHEEL_2};
      bins flywheel_3 = {TIMING_FLYWHEEL_3};
      bins sync_loss = {TIMING_SYNC_LOSS};
      bins disable_mid_frame = {TIMING_DISABLE_MID_FRAME};
      bins cutoff_at_deadline = {TIMING_CUTOFF_AT_DEADLINE};
      bins count_wrap = {TIMING_COUNT_WRAP};
    }
  endgroup

  // ===========================================================================
  // 6.2 Commit
  // ===========================================================================

  covergroup commit_code_cg;
    cp_code: coverpoint code {bins each[] = {[1 : 21]};}
  endgroup

  covergroup commit_request_cg;
    cp_phase: coverpoint phase {bins each[] = {[PHASE_BEFORE_CUTOFF : PHASE_AFTER_DEADLINE]};}
  endgroup

  covergroup commit_cg;
    cp_item: coverpoint item {
      bins refused_write = {COMMIT_ITEM_REFUSED_WRITE};
      bins swap_at_frame_start = {COMMIT_ITEM_SWAP_AT_FRAME_START};
      bins swap_without_sync = {COMMIT_ITEM_SWAP_WITHOUT_SYNC};
      bins swap_next_to_slot_end = {COMMIT_ITEM_SWAP_NEXT_TO_SLOT_END};
      bins walk_queued = {COMMIT_ITEM_WALK_QUEUED};
    }
  endgroup

  // ===========================================================================
  // 6.3 Reports and hints
  // ===========================================================================

  // Report timing in the frame and tag distance to the last published list
  covergroup report_cg;
    cp_port: coverpoint port {bins each[] = {[0 : NUM_PORTS - 1]};}
    cp_phase: coverpoint phase {bins each[] = {[PHASE_BEFORE_CUTOFF : PHASE_AFTER_DEADLINE]};}
    cp_distance: coverpoint distance {bins each[] = {[0 : 15]};}
    cp_frozen: coverpoint frozen;
    phase_x_port: cross cp_phase, cp_port;
  endgroup

  // Hints within four cycles of a cutoff, before (0) or after (1) it
  covergroup hint_cg;
    cp_side: coverpoint side {bins ahead = {0}; bins behind = {1};}
  endgroup

  // ===========================================================================
  // 6.4 Solve
  // ===========================================================================

  covergroup solve_cg;
    cp_item: coverpoint item {
      bins non_assured_whole = {SOLVE_NA_WHOLE};
      bins non_assured_level = {SOLVE_NA_LEVEL};
      bins best_effort_whole = {SOLVE_BE_WHOLE};
      bins best_effort_level = {SOLVE_BE_LEVEL};
      bins leftover_fill = {SOLVE_FILL};
      bins fill_skips_onu = {SOLVE_FILL_SKIPS_ONU};
      bins entries_exhausted = {SOLVE_ENTRIES_EXHAUSTED};
      bins extra_slots_exhausted = {SOLVE_EXTRA_SLOTS_EXHAUSTED};
      bins onu_mismatch = {SOLVE_ONU_MISMATCH};
      bins polls_beyond_slots = {SOLVE_POLLS_BEYOND_SLOTS};
    }
  endgroup

  // ===========================================================================
  // 6.5 Fallback
  // ===========================================================================

  covergroup fallback_cg;
    cp_run: coverpoint run {bins one = {1}; bins two = {2}; bins more = {[3 : $]};}
  endgroup

  covergroup fallback_entry_cg;
    cp_item: coverpoint item {
      bins placeholder = {FALLBACK_PLACEHOLDER};
      bins dropped_by_phase = {FALLBACK_DROPPED_BY_PHASE};
      bins dropped_by_eligibility = {FALLBACK_DROPPED_BY_ELIGIBILITY};
      bins moved_by_delay = {FALLBACK_MOVED_BY_DELAY};
    }
  endgroup

  covergroup grant_cg;
    cp_kind: coverpoint kind {bins each[] = {[0 : 3]};}
    cp_fallback: coverpoint fallback;
    kind_x_fallback: cross cp_kind, cp_fallback;
  endgroup

  // ===========================================================================
  // 6.6 Power
  // ===========================================================================

  covergroup power_state_cg;
    cp_power: coverpoint power {bins each[] = {[POWER_ACTIVE : POWER_OFF]};}
    cp_wake_window: coverpoint wake_window;
    power_x_window: cross cp_power, cp_wake_window;
  endgroup

  covergroup power_cg;
    cp_item: coverpoint item {
      bins awake_by_report = {POWER_AWAKE_BY_REPORT};
      bins awake_by_host = {POWER_AWAKE_BY_HOST};
      bins awake_cleared = {POWER_AWAKE_CLEARED};
      bins wake_in_discovery_frame = {POWER_WAKE_IN_DISCOVERY_FRAME};
    }
  endgroup

  // ===========================================================================
  // 6.7 Discovery
  // ===========================================================================

  covergroup discovery_cg;
    cp_item: coverpoint item {
      bins without_ranging = {DISCOVERY_WITHOUT_RANGING};
      bins with_ranging = {DISCOVERY_WITH_RANGING};
      bins ranging_done = {DISCOVERY_RANGING_DONE};
      bins out_of_range = {DISCOVERY_OUT_OF_RANGE};
      bins time_out = {DISCOVERY_TIME_OUT};
      bins queue_full = {DISCOVERY_QUEUE_FULL};
      bins kept_over_fallback = {DISCOVERY_KEPT_OVER_FALLBACK};
    }
  endgroup

  // ===========================================================================
  // 6.8 Burst supervisor
  // ===========================================================================

  covergroup supervisor_cg;
    cp_item: coverpoint item {
      bins on_time = {SUPERVISOR_ON_TIME};
      bins late = {SUPERVISOR_LATE};
      bins lost_by_skip = {SUPERVISOR_LOST_BY_SKIP};
      bins lost_by_loss = {SUPERVISOR_LOST_BY_LOSS};
      bins lost_by_close = {SUPERVISOR_LOST_BY_CLOSE};
      bins rogue_start = {SUPERVISOR_ROGUE_START};
      bins rogue_end = {SUPERVISOR_ROGUE_END};
      bins idle_energy = {SUPERVISOR_IDLE_ENERGY};
      bins stale = {SUPERVISOR_STALE};
      bins in_discovery = {SUPERVISOR_IN_DISCOVERY};
    }
  endgroup

  // ===========================================================================
  // 6.9 Traffic monitor
  // ===========================================================================

  covergroup monitor_cg;
    cp_item: coverpoint item {
      bins raise = {MONITOR_RAISE};
      bins lower = {MONITOR_LOWER};
      bins full_unchanged = {MONITOR_FULL_UNCHANGED};
      bins activation = {MONITOR_ACTIVATION};
      bins fifo_full = {MONITOR_FIFO_FULL};
      bins held_in_gather = {MONITOR_HELD_IN_GATHER};
    }
  endgroup

  // ===========================================================================
  // 6.10 Malformed input
  // ===========================================================================

  covergroup malformed_cg;
    cp_row: coverpoint item {
      bins report_reserved = {MALFORMED_REPORT_RESERVED};
      bins report_alloc = {MALFORMED_REPORT_ALLOC};
      bins hint_reserved = {MALFORMED_HINT_RESERVED};
      bins hint_port = {MALFORMED_HINT_PORT};
      bins hint_alloc = {MALFORMED_HINT_ALLOC};
      bins event_kind = {MALFORMED_EVENT_KIND};
      bins event_onu = {MALFORMED_EVENT_ONU};
      bins usage_alloc = {MALFORMED_USAGE_ALLOC};
      bins usage_words = {MALFORMED_USAGE_WORDS};
      bins ranging_idle = {MALFORMED_RANGING_IDLE};
      bins stale_tag = {MALFORMED_STALE_TAG};
      bins loss_unmatched = {MALFORMED_LOSS_UNMATCHED};
      bins sync_misplaced = {MALFORMED_SYNC_MISPLACED};
      bins sync_disabled = {MALFORMED_SYNC_DISABLED};
      bins apb_error = {MALFORMED_APB_ERROR};
    }
  endgroup

  // ===========================================================================
  // 6.11 Streams and 6.12 Reset
  // ===========================================================================

  covergroup stall_cg;
    cp_stream: coverpoint stream {bins each[] = {[STREAM_REPORT : STREAM_HINT]};}
    cp_init_sweep: coverpoint init_sweep;
  endgroup

  covergroup reset_cg;
    cp_phase: coverpoint phase {bins each[] = {[PHASE_BEFORE_CUTOFF : PHASE_AFTER_DEADLINE]};}
    cp_access: coverpoint first_cycle_access;
  endgroup

  // ===========================================================================
  // 6.13 Error correction
  // ===========================================================================

  covergroup ecc_cg;
    cp_group: coverpoint ecc_group {bins each[] = {[0 : gdb_ref_ecc::GROUPS - 1]};}
    cp_outcome: coverpoint item {
      bins corrected = {ECC_CORRECTED};
      bins uncorrectable = {ECC_UNCORRECTABLE};
      bins scrub_write_made = {ECC_SCRUB_WRITE_MADE};
      bins scrub_write_dropped = {ECC_SCRUB_WRITE_DROPPED};
      bins injection_done = {ECC_INJECTION_DONE};
    }
    group_x_outcome: cross cp_group, cp_outcome;
  endgroup

  function new();
    frame_timing_cg   = new();
    commit_code_cg    = new();
    commit_request_cg = new();
    commit_cg         = new();
    report_cg         = new();
    hint_cg           = new();
    solve_cg          = new();
    fallback_cg       = new();
    fallback_entry_cg = new();
    grant_cg          = new();
    power_state_cg    = new();
    power_cg          = new();
    discovery_cg      = new();
    supervisor_cg     = new();
    monitor_cg        = new();
    malformed_cg      = new();
    stall_cg          = new();
    reset_cg          = new();
    ecc_cg            = new();
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function void report(int unsigned port_index, int unsigned frame_phase,
                       int unsigned tag_distance, bit port_frozen = 0);
    port     = port_index;
    phase    = frame_phase;
    distance = tag_distance;
    frozen   = port_frozen;
    report_cg.sample();
  endfunction

  function void stall(stream_e stalled, bit in_sweep = 0);
    stream     = stalled;
    init_sweep = in_sweep;
    stall_cg.sample();
  endfunction

  function void hint_near_cutoff(bit after);
    side = after;
    hint_cg.sample();
  endfunction

  function void fallback_run(int unsigned length);
    run = length;
    fallback_cg.sample();
  endfunction

  function void grant(grant_t word);
    kind     = word.kind;
    fallback = word.fallback;
    grant_cg.sample();
  endfunction

  function void reset_seen(int unsigned frame_phase, bit access);
    phase              = frame_phase;
    first_cycle_access = access;
    reset_cg.sample();
  endfunction

  function void commit_request(int unsigned frame_phase);
    phase = frame_phase;
    commit_request_cg.sample();
  endfunction

  function void commit_rejected(int unsigned error_code);
    code = error_code;
    commit_code_cg.sample();
  endfunction

  function void timing(timing_item_e seen);
    item = seen;
    frame_timing_cg.sample();
  endfunction

  function void commit_seen(commit_item_e seen);
    item = seen;
    commit_cg.sample();
  endfunction

  function void solve_seen(solve_item_e seen);
    item = seen;
    solve_cg.sample();
  endfunction

  function void fallback_entry(fallback_item_e seen);
    item = seen;
    fallback_entry_cg.sample();
  endfunction

  function void power_state(int unsigned state, bit in_wake_window);
    power       = state;
    wake_window = in_wake_window;
    power_state_cg.sample();
  endfunction

  function void power_seen(power_item_e seen);
    item = seen;
    power_cg.sample();
  endfunction

  function void discovery(discovery_item_e seen);
    item = seen;
    discovery_cg.sample();
  endfunction

  function void supervisor(supervisor_item_e seen);
    item = seen;
    supervisor_cg.sample();
  endfunction

  function void monitor(monitor_item_e seen);
    item = seen;
    monitor_cg.sample();
  endfunction

  function void malformed(malformed_item_e seen);
    item = seen;
    malformed_cg.sample();
  endfunction

  function void ecc_seen(int unsigned group_index, ecc_outcome_e seen);
    ecc_group = group_index;
    item      = seen;
    ecc_cg.sample();
  endfunction

  // Every host access of the global error registers. A count read above 0
  // shows its outcome in its group. A finished injection is a read of
  // ECC_INJECT with bit 31 clear after a start that was taken and not
  // cancelled. Scrub writes are one total, so a read that agrees with the
  // model's total takes the groups from the model.
  function void ecc_access(bit write, logic [19:0] address, logic [31:0] data, bit error,
                           gdb_ref_ecc model);
    if (error) return;
    if (write) begin
      if (address == gdb_ref_ecc::ECC_TARGET && !inject_started) inject_instance = data[22:16];
      if (address == gdb_ref_ecc::ECC_INJECT && data[30]) inject_started = 0;
      else if (address == gdb_ref_ecc::ECC_INJECT && data[31] && !inject_started &&
               inject_instance < gdb_ref_ecc::INSTANCES) begin
        inject_started = 1;
        inject_group   = model.group(inject_instance);
      end
      return;
    end

    if (address == gdb_ref_ecc::ECC_INJECT && inject_started && !data[31]) begin
      inject_started = 0;
      ecc_seen(inject_group, ECC_INJECTION_DONE);
    end
    if (address >= gdb_ref_ecc::ECC_COUNT &&
        address < gdb_ref_ecc::ECC_COUNT + 4 * gdb_ref_ecc::GROUPS && address[1:0] == 0) begin
      if (data[15:0] != 0) ecc_seen((address - gdb_ref_ecc::ECC_COUNT) / 4, ECC_CORRECTED);
      if (data[31:16] != 0) ecc_seen((address - gdb_ref_ecc::ECC_COUNT) / 4, ECC_UNCORRECTABLE);
    end
    if (address == gdb_ref_ecc::SCRUB_WRITES && data[15:0] != 0 &&
        data[15:0] == model.scrub_writes) begin
      foreach (model.group_writes[g]) begin
        if (model.group_writes[g] != 0) ecc_seen(g, ECC_SCRUB_WRITE_MADE);
      end
    end
  endfunction

endclass
