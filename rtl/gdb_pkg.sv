// =============================================================================
// gdb_pkg.sv : shared parameters, types and field layouts
// =============================================================================

package gdb_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Defaults for the full-size block. Every module takes these as overridable
  // parameters, so the small formal build (two ports, eight allocations, short
  // frame) elaborates from the same source. Stream and table field widths
  // below are fixed at the full-size values and do not shrink.
  localparam int unsigned NUM_PORTS         = 4;
  localparam int unsigned FRAME_WORDS       = 38880;
  localparam int unsigned ALLOCS_PER_PORT   = 512;
  localparam int unsigned ONUS_PER_PORT     = 128;
  localparam int unsigned GRANTS_PER_LIST   = 256;
  localparam int unsigned PROFILES_PER_PORT = 4;
  localparam int unsigned WINDOWS_PER_PORT  = 64;

  // Initialization sweep length, one RAM entry per cycle
  localparam int unsigned INIT_SWEEP_CYCLES = (ALLOCS_PER_PORT > 2 * GRANTS_PER_LIST) ?
      ALLOCS_PER_PORT : 2 * GRANTS_PER_LIST;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned PORT_W    = 2;
  localparam int unsigned ALLOC_W   = 9;
  localparam int unsigned ONU_W     = 7;
  localparam int unsigned PROFILE_W = 2;
  localparam int unsigned WINDOW_W  = 6;
  localparam int unsigned ENTRY_W   = 8;   // grant list entry index
  localparam int unsigned WORD_W    = 16;  // positions and sizes in words
  localparam int unsigned START_W   = 18;  // transmit start, up to FRAME + EQD
  localparam int unsigned EQD_W     = 17;  // equalization delay in words
  localparam int unsigned OCC_W     = 24;  // reported occupancy in words
  localparam int unsigned SFC_W     = 16;  // superframe count
  localparam int unsigned TAG_W     = 4;   // frame tag, low bits of the count
  localparam int unsigned WEIGHT_W  = 8;
  localparam int unsigned RATE_W    = 16;  // words per frame
  localparam int unsigned DEPTH_W   = 20;  // bucket depth and tokens in words
  localparam int unsigned PERIOD_W  = 3;   // log2 of a period in frames
  localparam int unsigned PHASE_W   = 7;
  localparam int unsigned STREAM_W  = 64;

  localparam int unsigned APB_ADDR_W = 20;
  localparam int unsigned APB_DATA_W = 32;

  // ===========================================================================
  // Report stream word
  // ===========================================================================

  // Occupancy left after the burst that carried the report. rx_tag is the
  // frame tag of the grant whose burst carried it.
  typedef struct packed {
    logic [OCC_W-1:0]   occupancy;  // 39:16
    logic [TAG_W-1:0]   rx_tag;     // 15:12
    logic [2:0]         reserved;   // 11:9
    logic [ALLOC_W-1:0] alloc;      //  8:0
  } report_t;

  localparam int unsigned REPORT_W = $bits(report_t);

  // ===========================================================================
  // Hint stream word
  // ===========================================================================

  typedef struct packed {
    logic [31:0]        reserved_high;  // 63:32
    logic [WORD_W-1:0]  words;          // 31:16
    logic [4:0]         reserved_low;   // 15:11
    logic [PORT_W-1:0]  port;           // 10:9
    logic [ALLOC_W-1:0] alloc;          //  8:0
  } hint_t;

  // ===========================================================================
  // Burst-receiver event word
  // ===========================================================================

  typedef enum logic [3:0] {
    EVENT_NONE        = 4'd0,
    EVENT_START       = 4'd1,  // value_a: receive position of the first word
    EVENT_END         = 4'd2,  // value_a: receive position of the last word
    EVENT_LOSS        = 4'd3,  // value_a: expected receive position
    EVENT_IDLE_ENERGY = 4'd4,  // value_a: receive position
    EVENT_USAGE       = 4'd5,  // value_a: granted words, value_b: used words
    EVENT_RANGING     = 4'd6   // value_b: measured equalization delay
  } event_kind_e;

  typedef struct packed {
    logic [23:0]        value_b;  // 63:40
    logic [WORD_W-1:0]  value_a;  // 39:24
    logic [ALLOC_W-1:0] alloc;    // 23:15
    logic [ONU_W-1:0]   onu;      // 14:8
    logic [TAG_W-1:0]   rx_tag;   //  7:4
    logic [3:0]         kind;     //  3:0
  } burst_event_t;

  // ===========================================================================
  // Grant stream word
  // ===========================================================================

  typedef enum logic [1:0] {
    GRANT_DYNAMIC = 2'd0,  // solver grant inside an ONU burst
    GRANT_WINDOW  = 2'd1,  // fixed or latency-critical window
    GRANT_SERIAL  = 2'd2,  // serial-number quiet window, broadcast
    GRANT_RANGING = 2'd3   // ranging window of one ONU
  } grant_kind_e;

  typedef struct packed {
    logic                 reserved;        // 63
    logic [TAG_W-1:0]     frame_tag;       // 62:59
    logic [1:0]           kind;            // 58:57
    logic                 fallback;        // 56
    logic                 last_of_burst;   // 55
    logic                 first_of_burst;  // 54
    logic                 mgmt;            // 53
    logic                 report;          // 52
    logic [PROFILE_W-1:0] profile;         // 51:50
    logic [WORD_W-1:0]    size;            // 49:34
    logic [START_W-1:0]   start;           // 33:16
    logic [ONU_W-1:0]     onu;             // 15:9
    logic [ALLOC_W-1:0]   alloc;           //  8:0
  } grant_t;

  // ===========================================================================
  // Table entries
  // ===========================================================================

  typedef enum logic [1:0] {
    TIER_NONE         = 2'd0,
    TIER_NON_ASSURED  = 2'd1,
    TIER_BEST_EFFORT  = 2'd2
  } tier_e;

  // SLA entry, five 32-bit columns, word 0 at the bottom
  typedef struct packed {
    logic [15:0]         ce_words;       // word 4, circuit-emulation size
    logic [WORD_W-1:0]   fixed_words;
    logic [WEIGHT_W-1:0] weight;         // word 3
    logic [3:0]          reserved3;
    logic [DEPTH_W-1:0]  peak_depth;
    logic [RATE_W-1:0]   peak_rate;      // word 2
    logic [RATE_W-1:0]   assured_rate;
    logic [11:0]         reserved1;      // word 1
    logic [DEPTH_W-1:0]  assured_depth;
    logic                enable;         // word 0
    logic                reporting;
    logic [1:0]          tier;
    logic [4:0]          reserved0;
    logic [ONU_W-1:0]    onu;
    logic [7:0]          ce_overhead;    // bytes per packet
    logic [7:0]          ce_circuits;    // E1 circuits, 0 if none
  } sla_entry_t;

  localparam int unsigned SLA_COLUMNS = 5;

  typedef struct packed {
    logic                 enable;     // 31
    logic [10:0]          reserved2;  // 30:20
    logic [3:0]           wake_log2;  // 19:16
    logic [7:0]           wake_phase; // 15:8
    logic [5:0]           reserved0;  //  7:2
    logic [PROFILE_W-1:0] profile;    //  1:0
  } onu_entry_t;

  typedef struct packed {
    logic [7:0] reserved;   // 31:24
    logic [7:0] delimiter;  // 23:16
    logic [7:0] preamble;   // 15:8
    logic [7:0] guard;      //  7:0
  } profile_entry_t;

  typedef enum logic {
    WINDOW_FIXED = 1'b0,
    WINDOW_LC    = 1'b1
  } window_kind_e;

  // Window entry, two columns. start and size are receive-time positions and
  // include the owning ONU's burst overhead.
  typedef struct packed {
    logic                enable;       // 63
    logic                kind;         // 62
    logic [2:0]          reserved3;    // 61:59
    logic [PERIOD_W-1:0] period_log2;  // 58:56
    logic                reserved2;    // 55
    logic [PHASE_W-1:0]  phase;        // 54:48
    logic [ONU_W-1:0]    onu;          // 47:41, the allocation's ONU
    logic [ALLOC_W-1:0]  alloc;        // 40:32
    logic [WORD_W-1:0]   size;         // 31:16
    logic [WORD_W-1:0]   start;        // 15:0
  } window_entry_t;

  // ===========================================================================
  // ONU live state
  // ===========================================================================

  typedef enum logic [1:0] {
    POWER_ACTIVE  = 2'd0,
    POWER_DOZE    = 2'd1,  // eligible in wake windows only
    POWER_SLEEP   = 2'd2,  // eligible in wake windows only
    POWER_OFF     = 2'd3   // deactivated, never eligible
  } power_state_e;

  typedef struct packed {
    logic [EQD_W-1:0] eqd;
    logic             ranged;
    logic [1:0]       power;
    logic             awake;     // woken by backlog or host until next wake window
    logic             mgmt_req;  // management slot requested
  } onu_live_t;

  // ===========================================================================
  // Frame timer outputs, one set per port
  // ===========================================================================

  typedef struct packed {
    logic              frame_start;  // word 0 of the upstream frame
    logic              cutoff;       // report cutoff strobe
    logic              deadline;     // list deadline strobe
    logic              in_sync;
    logic [WORD_W-1:0] position;
    logic [SFC_W-1:0]  count;        // superframe count, +1 at frame_start
  } frame_status_t;

  // ===========================================================================
  // Solver and ingress walk
  // ===========================================================================

  // One linked allocation per cycle, head to tail, ONU by ONU
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [ONU_W-1:0]   onu;
    logic               onu_first;
    logic               onu_last;
    logic               last;       // last entry of the walk
    logic [OCC_W-1:0]   demand;     // outstanding demand, 0 if stale
    logic               poll;       // poll mark set
  } walk_entry_t;

  // In walk order, one per walk entry
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic               unlink;
    logic               clear;      // drop demand, used on an ONU mismatch
  } walk_decision_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [WORD_W-1:0]  words;      // granted payload for the target frame
    logic               poll_done;  // poll mark served
    logic [TAG_W-1:0]   tag;        // target frame tag
  } writeback_t;

  // ===========================================================================
  // Solver to placer
  // ===========================================================================

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [ONU_W-1:0]   onu;
    logic [WORD_W-1:0]  words;
    logic               report;
    logic               mgmt;
    logic               onu_first;
    logic               onu_last;
    logic               last;
  } grant_record_t;

  // ===========================================================================
  // Placed list entry, as held in the list buffers
  // ===========================================================================

  typedef struct packed {
    grant_t              grant;
    logic [WORD_W-1:0]   rx_position;  // receive position of the first payload word
    logic                placeholder;  // window not granted this frame, never streamed
    logic [WINDOW_W-1:0] window;
    logic [PERIOD_W-1:0] period_log2;
    logic [PHASE_W-1:0]  phase;
  } list_entry_t;

  // ===========================================================================
  // Per-port settings, active bank
  // ===========================================================================

  // Field view of one port's settings. The register layout that holds them is
  // the register unit's own. serial_start and ranging_start are written by the
  // commit, not by the host.
  typedef struct packed {
    logic                enable;
    logic [WORD_W-1:0]   cutoff;             // word position of the report cutoff
    logic [WORD_W-1:0]   deadline;           // word position of the list deadline
    logic [EQD_W-1:0]    eqd_max;            // receive offset and ranging limit
    logic [WORD_W-1:0]   min_grant;
    logic [7:0]          report_words;       // poll grant of a reporting allocation
    logic [7:0]          mgmt_words;         // burst words added by a management flag
    logic [3:0]          poll_log2;
    logic [3:0]          assured_poll_log2;
    logic [WORD_W-1:0]   probe_words;        // poll size of a non-reporting allocation
    logic [7:0]          poll_slots;         // polls served per frame at most
    logic [7:0]          stale_frames;
    logic [7:0]          discovery_period;   // frames between discovery frames, 0 off
    logic [WORD_W-1:0]   serial_offset;      // preferred start of the quiet window
    logic [WORD_W-1:0]   serial_size;
    logic [WORD_W-1:0]   ranging_offset;
    logic [WORD_W-1:0]   ranging_size;
    logic [WORD_W-1:0]   serial_start;       // placed by the commit
    logic [WORD_W-1:0]   ranging_start;      // placed by the commit
    logic [OCC_W-1:0]    wake_threshold;
    logic [7:0]          burst_tolerance;    // words
    logic [7:0]          ranging_timeout;    // frames
  } port_cfg_t;

  // ===========================================================================
  // Credit engine
  // ===========================================================================

  typedef struct packed {
    sla_entry_t         sla;
    logic [DEPTH_W-1:0] assured_tokens;  // refilled to the current frame
    logic [DEPTH_W-1:0] peak_tokens;
  } entitlement_t;

  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [DEPTH_W-1:0] assured_words;
    logic [DEPTH_W-1:0] peak_words;
  } debit_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [WORD_W-1:0] profile_overhead(profile_entry_t profile);
    return WORD_W'(profile.guard) + WORD_W'(profile.preamble) + WORD_W'(profile.delimiter);
  endfunction

  // Frame n is a wake window of the ONU when n mod 2^wake_log2 equals
  // wake_phase, so a phase of 2^wake_log2 or more never matches.
  // Whole entries are passed, and the rules read only their own fields.
  /* verilator lint_off UNUSEDSIGNAL */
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
