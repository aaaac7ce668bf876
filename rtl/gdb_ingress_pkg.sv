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
  } walk_meta_t;

  // Kept allocation, recorded for the rotation
  typedef struct packed {
    logic               first;
    logic [ALLOC_W-1:0] previous;
    logic [ONU_W-1:0]   onu;
  } kept_entry_t;

endpackage
