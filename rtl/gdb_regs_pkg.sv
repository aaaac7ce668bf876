// =============================================================================
// gdb_regs_pkg.sv : register unit types, offsets and codes
// =============================================================================

package gdb_regs_pkg;

  // ===========================================================================
  // Identification and limits
  // ===========================================================================

  localparam logic [31:0] BLOCK_ID = 32'h4744_4241;
  localparam logic [31:0] VERSION = 32'h0001_0001;

  localparam int unsigned SOLVE_BUDGET = 6000;
  localparam int unsigned CUTOFF_MIN = 4000;
  localparam int unsigned HOST_READ_TIMEOUT = 8192;
  localparam int unsigned EVENTS = 16;
  localparam int unsigned EXTERNAL_EVENTS = 12;
  localparam int unsigned COUNTER_W = 16;
  localparam int unsigned ACTIVITY_COUNTERS = 18;
  localparam int unsigned SETTINGS_WORDS = 11;
  localparam int unsigned WAKE_LOG2_MAX = 8;

  // ===========================================================================
  // Host request routing
  // ===========================================================================

  typedef enum logic [3:0] {
    REGION_NONE          = 4'd0,   // answered by the decoder itself
    REGION_GLOBAL        = 4'd1,
    REGION_GLOBAL_EVENTS = 4'd2,
    REGION_SETTINGS      = 4'd3,
    REGION_PROFILE       = 4'd4,
    REGION_COMMIT        = 4'd5,
    REGION_PORT_MISC     = 4'd6,
    REGION_PORT_EVENTS   = 4'd7,
    REGION_SLA           = 4'd8,
    REGION_ONU           = 4'd9,
    REGION_WINDOW        = 4'd10,
    REGION_LIVE          = 4'd11,
    REGION_HOST_READ     = 4'd12,
    REGION_ECC           = 4'd13
  } region_e;

  // Owners of the read-only live windows
  typedef enum logic [2:0] {
    TARGET_SUPERVISOR = 3'd0,
    TARGET_OCCUPANCY  = 3'd1,
    TARGET_CREDIT     = 3'd2,
    TARGET_ESTIMATE   = 3'd3,
    TARGET_ACTIVITY   = 3'd4
  } host_target_e;

  localparam int unsigned HOST_TARGETS = 5;

  typedef struct packed {
    logic [3:0]  region;
    logic [2:0]  target;
    logic [1:0]  port;
    logic [8:0]  index;   // table entry, or register word within its region
    logic [2:0]  word;    // word within a table entry
    logic        write;
    logic [31:0] wdata;
    logic [3:0]  strobe;
    logic        error;   // static error found by the decoder
  } host_request_t;

  typedef struct packed {
    logic        done;
    logic        error;
    logic        refused;  // shadow write refused while the commit is busy
    logic [31:0] rdata;
  } host_response_t;

  // ===========================================================================
  // Register words
  // ===========================================================================

  // Global block, word index
  localparam logic [5:0] GLOBAL_BLOCK_ID = 6'h00;
  localparam logic [5:0] GLOBAL_VERSION = 6'h01;
  localparam logic [5:0] GLOBAL_SIZES0 = 6'h02;
  localparam logic [5:0] GLOBAL_SIZES1 = 6'h03;
  localparam logic [5:0] GLOBAL_SIZES2 = 6'h04;
  localparam logic [5:0] GLOBAL_STATUS = 6'h05;
  localparam logic [5:0] GLOBAL_IRQ = 6'h08;
  localparam logic [5:0] GLOBAL_IRQ_MASK = 6'h09;
  localparam logic [5:0] GLOBAL_MALFORMED_HINTS = 6'h0A;
  localparam logic [5:0] GLOBAL_ACTIVITY_CLEAR = 6'h0C;
  localparam logic [5:0] GLOBAL_SCRUB_INTERVAL = 6'h10;
  localparam logic [5:0] GLOBAL_ECC_CLEAR = 6'h11;
  localparam logic [5:0] GLOBAL_ECC_FIRST = 6'h12;
  localparam logic [5:0] GLOBAL_SCRUB_WRITES = 6'h13;
  localparam logic [5:0] GLOBAL_ECC_TARGET = 6'h14;
  localparam logic [5:0] GLOBAL_ECC_INJECT = 6'h15;
  localparam logic [5:0] GLOBAL_ECC_COUNT = 6'h18;  // to 6'h1E

  // Port block, word index
  localparam logic [5:0] PORT_ENABLE = 6'h00;
  localparam logic [5:0] PORT_TIMING = 6'h01;
  localparam logic [5:0] PORT_EQD_MAX = 6'h02;
  localparam logic [5:0] PORT_GRANT_SIZES = 6'h03;
  localparam logic [5:0] PORT_POLL = 6'h04;
  localparam logic [5:0] PORT_PROBE = 6'h05;
  localparam logic [5:0] PORT_DISCOVERY = 6'h06;
  localparam logic [5:0] PORT_SERIAL_WINDOW = 6'h07;
  localparam logic [5:0] PORT_RANGING_WINDOW = 6'h08;
  localparam logic [5:0] PORT_WAKE_THRESHOLD = 6'h09;
  localparam logic [5:0] PORT_SUPERVISION = 6'h0A;
  localparam logic [5:0] PORT_PLACED = 6'h0C;
  localparam logic [5:0] PORT_EQD_LIMIT = 6'h0D;
  localparam logic [5:0] PORT_STATUS = 6'h0E;
  localparam logic [5:0] PORT_RANGING_RESULT = 6'h0F;
  localparam logic [5:0] PORT_COMMIT = 6'h10;
  localparam logic [5:0] PORT_COMMIT_STATUS = 6'h11;
  localparam logic [5:0] PORT_RANGING_COMMAND = 6'h12;
  localparam logic [5:0] PORT_IRQ_STATUS = 6'h14;
  localparam logic [5:0] PORT_IRQ_MASK = 6'h15;
  localparam logic [5:0] PORT_EVENT_COUNT = 6'h20;  // to 6'h2F

  // Writable bits of each shadow settings word
  localparam logic [31:0] SETTINGS_MASK[SETTINGS_WORDS] = '{
      32'h0000_0001,  // enable
      32'hFFFF_FFFF,  // cutoff, deadline
      32'h0001_FFFF,  // eqd_max
      32'hFFFF_FFFF,  // min_grant, report_words, mgmt_words
      32'h00FF_FFFF,  // poll_log2, assured_poll_log2, poll_slots, stale_frames
      32'h0000_FFFF,  // probe_words
      32'h0000_FFFF,  // discovery_period, ranging_timeout
      32'hFFFF_FFFF,  // serial_offset, serial_size
      32'hFFFF_FFFF,  // ranging_offset, ranging_size
      32'h00FF_FFFF,  // wake_threshold
      32'h0000_00FF  // burst_tolerance
  };

  // Stored bits of table words
  localparam logic [31:0] SLA_MASK[5] = '{
      32'hF07F_FFFF,
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'hFF0F_FFFF,
      32'h0000_FFFF
  };
  localparam logic [31:0] ONU_MASK = 32'h800F_FF03;
  localparam logic [31:0] PROFILE_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] WINDOW_MASK[2] = '{32'hFFFF_FFFF, 32'hC77F_FFFF};

  // ===========================================================================
  // Commit
  // ===========================================================================

  typedef enum logic [1:0] {
    COMMIT_IDLE     = 2'd0,
    COMMIT_BUSY     = 2'd1,
    COMMIT_DONE     = 2'd2,
    COMMIT_REJECTED = 2'd3
  } commit_state_e;

  typedef enum logic [1:0] {
    STEP_QUEUED    = 2'd0,
    STEP_WALK      = 2'd1,
    STEP_SWAP_WAIT = 2'd2,
    STEP_COPY      = 2'd3
  } commit_step_e;

  typedef enum logic [4:0] {
    ERROR_NONE            = 5'd0,
    ERROR_CUTOFF          = 5'd1,
    ERROR_DEADLINE        = 5'd2,
    ERROR_POLL            = 5'd3,
    ERROR_MIN_GRANT       = 5'd4,
    ERROR_DISCOVERY_SIZE  = 5'd5,
    ERROR_LIVE_DELAY      = 5'd6,
    ERROR_ONU_PROFILE     = 5'd7,
    ERROR_ONU_WAKE        = 5'd8,
    ERROR_ALLOC_ONU       = 5'd9,
    ERROR_ALLOC_TIER      = 5'd10,
    ERROR_WINDOW_ALLOC    = 5'd11,
    ERROR_WINDOW_ONU      = 5'd12,
    ERROR_WINDOW_SHARED   = 5'd13,
    ERROR_WINDOW_PHASE    = 5'd14,
    ERROR_WINDOW_ORDER    = 5'd15,
    ERROR_WINDOW_OVERLAP  = 5'd16,
    ERROR_WINDOW_FRAME    = 5'd17,
    ERROR_WINDOW_SIZE     = 5'd18,
    ERROR_DISCOVERY_PLACE = 5'd19,
    ERROR_GUARANTEE       = 5'd20,
    ERROR_SLOTS           = 5'd21,
    ERROR_ONU_UNREADABLE  = 5'd22,
    ERROR_SLA_UNREADABLE  = 5'd23,
    ERROR_WINDOW_UNREADABLE = 5'd24
  } commit_error_e;

  // ===========================================================================
  // Events
  // ===========================================================================

  localparam int unsigned EVENT_COMMIT_DONE = 0;
  localparam int unsigned EVENT_COMMIT_REJECTED = 1;
  localparam int unsigned EVENT_REFUSED_WRITE = 2;
  localparam int unsigned EVENT_HOST_READ_TIMEOUT = 3;

  // Causes of GLOBAL_IRQ
  localparam int unsigned GLOBAL_CAUSES = 3;
  localparam int unsigned GLOBAL_MALFORMED_HINT = 0;
  localparam int unsigned GLOBAL_CORRECTED = 1;
  localparam int unsigned GLOBAL_UNCORRECTABLE = 2;
  localparam logic [GLOBAL_CAUSES-1:0] GLOBAL_MASK_RESET = 3'b100;

  // ===========================================================================
  // Error correction
  // ===========================================================================

  localparam logic [31:0] SCRUB_INTERVAL_RESET = 32'd75_937;
  localparam int unsigned ECC_GROUPS = 7;
  localparam int unsigned ECC_COUNT_W = 16;
  localparam int unsigned ECC_LANES_W = 5;  // lanes or scrub writes of one unit in one cycle
  localparam int unsigned TABLE_LANES_W = 6;  // the same of one source of the table group
  localparam int unsigned RAM_INSTANCES = 96;
  localparam int unsigned INSTANCE_W = 7;
  localparam int unsigned ECC_WORD_W = 12;
  localparam int unsigned ECC_LANE_W = 2;
  localparam int unsigned ECC_BIT_W = 7;

  // Counting groups, index of ECC_COUNT
  localparam int unsigned ECC_GROUP_OCCUPANCY = 0;
  localparam int unsigned ECC_GROUP_CREDIT = 1;
  localparam int unsigned ECC_GROUP_ESTIMATE = 2;
  localparam int unsigned ECC_GROUP_WORK = 3;
  localparam int unsigned ECC_GROUP_TABLES = 4;
  localparam int unsigned ECC_GROUP_LISTS = 5;
  localparam int unsigned ECC_GROUP_SUPERVISOR = 6;

  // First RAM instance of each kind
  localparam int unsigned RAM_SLA = 0;
  localparam int unsigned RAM_ONU_COPY0 = 48;
  localparam int unsigned RAM_ONU_SHARED = 50;
  localparam int unsigned RAM_FALLBACK = 51;
  localparam int unsigned RAM_WINDOW_COPY0 = 55;
  localparam int unsigned RAM_WINDOW_COPY1 = 56;
  localparam int unsigned RAM_PHASE = 57;
  localparam int unsigned RAM_DEMAND = 58;
  localparam int unsigned RAM_FLIGHT = 62;
  localparam int unsigned RAM_LINK = 66;
  localparam int unsigned RAM_KEPT = 70;
  localparam int unsigned RAM_HINT = 74;
  localparam int unsigned RAM_CREDIT = 75;
  localparam int unsigned RAM_ESTIMATE = 79;
  localparam int unsigned RAM_WORK = 83;
  localparam int unsigned RAM_LIST = 84;
  localparam int unsigned RAM_COUNTERS = 92;

  // SLA column c of bank b of port p is instance 12p + 6b + c.
  localparam int unsigned SLA_PORT_INSTANCES = 12;
  localparam int unsigned SLA_BANK_INSTANCES = 6;
  localparam int unsigned SLA_SIZE_COLUMN = 5;

  // Instances of each counting group
  localparam int unsigned GROUP_FIRST_INSTANCE[ECC_GROUPS] = '{
      RAM_DEMAND,
      RAM_CREDIT,
      RAM_ESTIMATE,
      RAM_WORK,
      RAM_SLA,
      RAM_LIST,
      RAM_COUNTERS
  };
  localparam int unsigned GROUP_LAST_INSTANCE[ECC_GROUPS] = '{
      RAM_CREDIT - 1,
      RAM_ESTIMATE - 1,
      RAM_WORK - 1,
      RAM_LIST - 1,
      RAM_DEMAND - 1,
      RAM_COUNTERS - 1,
      RAM_INSTANCES - 1
  };

  // Data bits of one lane
  localparam int unsigned SLA_LANE_W = 32;
  localparam int unsigned SIZE_LANE_W = 16;
  localparam int unsigned ONU_LANE_W = 16;
  localparam int unsigned WINDOW_LANE_W = 32;
  localparam int unsigned PHASE_LANE_W = 24;
  localparam int unsigned DEMAND_LANE_W = 40;
  localparam int unsigned FLIGHT_LANE_W = 20;
  localparam int unsigned LINK_LANE_W = 9;
  localparam int unsigned KEPT_LANE_W = 17;
  localparam int unsigned HINT_LANE_W = 16;
  localparam int unsigned CREDIT_LANE_W = 57;
  localparam int unsigned ESTIMATE_LANE_W = 24;
  localparam int unsigned WORK_LANE_W = 48;
  localparam int unsigned LIST_FIRST_LANE_W = 49;
  localparam int unsigned LIST_SECOND_LANE_W = 48;
  localparam int unsigned COUNTERS_LANE_W = 48;

  // The RAM wrappers hold an array of this many data bits or fewer in flops.
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  typedef enum logic [4:0] {
    KIND_NONE     = 5'd0,
    KIND_SLA      = 5'd1,
    KIND_SIZE     = 5'd2,
    KIND_ONU      = 5'd3,
    KIND_FALLBACK = 5'd4,
    KIND_WINDOW   = 5'd5,
    KIND_PHASE    = 5'd6,
    KIND_DEMAND   = 5'd7,
    KIND_FLIGHT   = 5'd8,
    KIND_LINK     = 5'd9,
    KIND_KEPT     = 5'd10,
    KIND_HINT     = 5'd11,
    KIND_CREDIT   = 5'd12,
    KIND_ESTIMATE = 5'd13,
    KIND_WORK     = 5'd14,
    KIND_LIST     = 5'd15,
    KIND_COUNTERS = 5'd16
  } ram_kind_e;

endpackage
