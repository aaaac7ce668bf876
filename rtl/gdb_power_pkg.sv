// =============================================================================
// gdb_power_pkg.sv : ONU eligibility, activity counters and scrub slots
// =============================================================================

package gdb_power_pkg;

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
  // Scrub slots
  // ===========================================================================

  localparam int unsigned SCRUB_INTERVAL_W = 32;
  localparam int unsigned SCRUB_SLOT_CYCLES = 4;
  localparam int unsigned SCRUB_CYCLE_W = $clog2(SCRUB_SLOT_CYCLES);

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  // Shared eligibility rules
  import gdb_pkg::wake_window;
  import gdb_pkg::onu_eligible;
  export gdb_pkg::wake_window, gdb_pkg::onu_eligible;

endpackage
