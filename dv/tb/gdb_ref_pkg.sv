// =============================================================================
// gdb_ref_pkg.sv : reference model and invariant checker classes
// =============================================================================

package gdb_ref_pkg;

  import gdb_pkg::*;

  // The model computes in int and longint and widens packed fields on purpose
  /* verilator lint_off WIDTHEXPAND */

  // ===========================================================================
  // Solve records
  // ===========================================================================

  // One walk entry as the solver sees it, with its entitlement and ONU
  typedef struct {
    int unsigned alloc;
    int unsigned onu;
    longint      demand;
    bit          poll;
    bit          stale;
    sla_entry_t  sla;
    longint      assured_tokens;
    longint      peak_tokens;
    bit          eligible;
    longint      charge;
    bit          mgmt_req;
  } gdb_ref_walk_t;

  // Gather, Level, Count and Grant values of one walk entry
  typedef struct {
    int unsigned alloc;
    int unsigned onu;
    int unsigned tier;
    bit          skip;
    bit          unlink;
    bit          clear;
    bit          stale;
    bit          poll_mark;
    bit          poll_served;
    bit          work;
    bit          extra_only;
    bit          left_out;
    bit          report;
    longint      charge;
    longint      d;
    longint      dm;
    longint      a;
    longint      c;
    longint      x;
    longint      w;
    longint      pg;
    int          bucket;
    longint      t;
    longint      s;
    longint      gb;
    longint      f;
    longint      gf;
  } gdb_ref_work_t;

  // Port events of the register unit, by index
  localparam int unsigned PORT_EVENTS = 16;
  localparam int unsigned COUNTER_MAX = 65535;
  localparam int unsigned EVENT_SYNC_ERROR = 4;
  localparam int unsigned EVENT_SYNC_LOSS = 5;
  localparam int unsigned EVENT_RANGING_DONE = 6;
  localparam int unsigned EVENT_RANGING_FAILED = 7;
  localparam int unsigned EVENT_LOST_BURST = 8;
  localparam int unsigned EVENT_LATE_BURST = 9;
  localparam int unsigned EVENT_ROGUE = 10;
  localparam int unsigned EVENT_MALFORMED_REPORT = 11;
  localparam int unsigned EVENT_BURST_ERROR = 12;
  localparam int unsigned EVENT_HINT_DROPPED = 13;
  localparam int unsigned EVENT_FALLBACK = 14;
  localparam int unsigned EVENT_PLACER_FAULT = 15;

  // Events whose counts the model predicts
  localparam logic [PORT_EVENTS-1:0] PREDICTED_EVENTS = 16'hFFF0;

  // Port event held in acceptance order
  typedef enum int {
    REF_REPORT,
    REF_USAGE,
    REF_RANGING,
    REF_SWEEP,
    REF_LIVE_WORD,
    REF_LIVE_STATE,
    REF_HINT,
    REF_SYNC,
    REF_COMMAND,
    REF_BURST,
    REF_ACTIVATION
  } gdb_ref_event_kind_e;

  typedef struct {
    gdb_ref_event_kind_e kind;
    int unsigned         port;
    longint unsigned     cycle;
    int unsigned         count;
    logic [63:0]         data;
    int unsigned         onu;
    int unsigned         word;
    onu_live_t           live;
  } gdb_ref_event_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Tag f is earlier than tag g when (g - f) mod 16 lies in 1 to 7
  function automatic bit tag_earlier(int unsigned f, int unsigned g);
    int unsigned distance;
    distance = (g - f) & ((1 << TAG_W) - 1);
    return distance >= 1 && distance <= 7;
  endfunction

  function automatic string format_grant(grant_t grant);
    return $sformatf(
        {
          "alloc %0d onu %0d start %0d size %0d prof %0d rep %0d mgmt %0d ",
          "first %0d last %0d fb %0d kind %0d tag %0d"
        },
        grant.alloc,
        grant.onu,
        grant.start,
        grant.size,
        grant.profile,
        grant.report,
        grant.mgmt,
        grant.first_of_burst,
        grant.last_of_burst,
        grant.fallback,
        grant.kind,
        grant.frame_tag
    );
  endfunction

  `include "gdb_ref_tables.sv"
  `include "gdb_ref_list.sv"
  `include "gdb_ref_solve.sv"
  `include "gdb_ref_place.sv"
  `include "gdb_ref_supervisor.sv"
  `include "gdb_ref_ecc.sv"
  `include "gdb_ref_port.sv"
  `include "gdb_ref_build.sv"
  `include "gdb_ref_model.sv"
  `include "gdb_ref_commit.sv"
  `include "gdb_check_invariants.sv"

  /* verilator lint_on WIDTHEXPAND */

endpackage
