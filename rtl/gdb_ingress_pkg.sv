// =============================================================================
// gdb_ingress_pkg.sv : report ingress internal types
// =============================================================================

package gdb_ingress_pkg;

  import gdb_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned INGRESS_FIFO_DEPTH = 16;
  localparam int unsigned DECISION_LATENCY = 5;

  // ===========================================================================
  // Ingress FIFO word
  // ===========================================================================

  typedef enum logic {
    WORD_REPORT     = 1'b0,
    WORD_ACTIVATION = 1'b1
  } word_kind_e;

  // stamp is the port's superframe count in the acceptance cycle
  typedef struct packed {
    logic             kind;
    logic [SFC_W-1:0] stamp;
    report_t          report;
  } ingress_word_t;

  // ===========================================================================
  // Occupancy RAM entries
  // ===========================================================================

  typedef struct packed {
    logic [OCC_W-1:0] demand;
    logic [SFC_W-1:0] stamp;
  } demand_entry_t;

  typedef struct packed {
    logic [WORD_W-1:0] words;
    logic [TAG_W-1:0]  tag;
  } flight_entry_t;

  // ===========================================================================
  // Walk
  // ===========================================================================

  // One walked allocation as the list sees it. next is the link read with
  // it, and is meaningless for the tail of an ONU.
  typedef struct packed {
    logic [ALLOC_W-1:0] alloc;
    logic [ONU_W-1:0]   onu;
    logic [ALLOC_W-1:0] next;
    logic               onu_first;
    logic               onu_last;
    logic               last;
    logic               cut;
  } walk_meta_t;

  // Kept allocation, recorded for the rotation
  typedef struct packed {
    logic               first;
    logic [ALLOC_W-1:0] previous;
    logic [ONU_W-1:0]   onu;
  } kept_entry_t;

  // ===========================================================================
  // Error correction
  // ===========================================================================

  localparam int unsigned RAM_INSTANCE_W = 7;
  localparam int unsigned ERROR_WORD_W = 12;
  localparam int unsigned ERROR_LANE_W = 2;
  localparam int unsigned CODE_BIT_W = 7;
  localparam int unsigned ERROR_COUNT_W = 5;

  // Arrays of this many data bits or fewer are flops, as the wrappers hold them
  localparam int unsigned RAM_FLOP_MAX_BITS = 4096;

  // Instance numbers of the first port's RAMs, the others follow in port order
  localparam int unsigned INSTANCE_DEMAND = 58;
  localparam int unsigned INSTANCE_FLIGHT = 62;
  localparam int unsigned INSTANCE_LINK = 66;
  localparam int unsigned INSTANCE_KEPT = 70;
  localparam int unsigned INSTANCE_HINT = 74;

  // Injection command of the register unit, held while valid. Every ingress
  // RAM has one lane, so the command's lane is not carried.
  typedef struct packed {
    logic                      valid;
    logic [RAM_INSTANCE_W-1:0] ram;
    logic [ERROR_WORD_W-1:0]   word;
    logic [CODE_BIT_W-1:0]     first;
    logic [CODE_BIT_W-1:0]     second;
    logic                      two;
  } inject_t;

  // Lanes one RAM counts in a cycle, with the scrub writes and injection
  // writes that reach its array
  typedef struct packed {
    logic                    corrected;
    logic                    uncorrectable;
    logic [ERROR_WORD_W-1:0] word;
    logic                    scrub_write;
    logic                    inject_done;
  } ram_report_t;

endpackage
