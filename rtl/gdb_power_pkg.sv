// =============================================================================
// gdb_power_pkg.sv : ONU eligibility rule and activity counter layout
// =============================================================================

package gdb_power_pkg;

  import gdb_pkg::*;

  // ===========================================================================
  // Activity counters
  // ===========================================================================

  localparam int unsigned ACTIVITY_W = 32;

  // Window order of the activity counters, one 32-bit word each
  typedef enum logic [4:0] {
    ACTIVITY_CYCLES           = 5'd0,
    ACTIVITY_SOLVER           = 5'd1,
    ACTIVITY_CREDIT           = 5'd2,
    ACTIVITY_INGRESS          = 5'd3,
    ACTIVITY_MONITOR          = 5'd4,
    ACTIVITY_PLACER           = 5'd5,
    ACTIVITY_GRANT            = 5'd6,
    ACTIVITY_SUPERVISOR       = 5'd7,
    ACTIVITY_STATE_RAMS       = 5'd8,
    ACTIVITY_SOLVE            = 5'd9,
    ACTIVITY_GROUP_OCCUPANCY  = 5'd10,
    ACTIVITY_GROUP_CREDIT     = 5'd11,
    ACTIVITY_GROUP_ESTIMATE   = 5'd12,
    ACTIVITY_GROUP_WORK       = 5'd13,
    ACTIVITY_GROUP_ACTIVE     = 5'd14,
    ACTIVITY_GROUP_SHADOW     = 5'd15,
    ACTIVITY_GROUP_LISTS      = 5'd16,
    ACTIVITY_GROUP_SUPERVISOR = 5'd17
  } activity_e;

  localparam int unsigned ACTIVITY_COUNTERS = 18;
  localparam int unsigned ACTIVITY_INDEX_W = 5;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  function automatic int unsigned init_sweep_cycles(int unsigned allocs_per_port,
                                                    int unsigned grants_per_list);
    return (allocs_per_port > 2 * grants_per_list) ? allocs_per_port : 2 * grants_per_list;
  endfunction

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  // Whole entries are passed, and each rule reads only its own fields.
  /* verilator lint_off UNUSEDSIGNAL */

  // Frame n is a wake window of the ONU when n mod 2^wake_log2 equals
  // wake_phase. A phase of 2^wake_log2 or more never matches.
  function automatic logic wake_window(onu_entry_t entry, logic [SFC_W-1:0] frame);
    logic [SFC_W-1:0] mask;
    mask = (SFC_W'(1) << entry.wake_log2) - SFC_W'(1);
    return (frame & mask) == SFC_W'(entry.wake_phase);
  endfunction

  // Every reader of the ONU entry and live state (solver, placer, grant
  // output fallback) applies this rule to the values it reads.
  function automatic logic onu_eligible(onu_entry_t entry, onu_live_t live,
                                        logic [SFC_W-1:0] frame);
    logic granted_always;
    granted_always = (live.power == POWER_ACTIVE) || live.awake || wake_window(entry, frame);
    return entry.enable && live.ranged && (live.power != POWER_OFF) && granted_always;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
