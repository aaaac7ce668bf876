// =============================================================================
// gdb_placement_pkg.sv : placer and grant output types and rules
// =============================================================================

package gdb_placement_pkg;

  import gdb_pkg::*;

  // ===========================================================================
  // Window walk items
  // ===========================================================================

  typedef enum logic [1:0] {
    ITEM_WINDOW  = 2'd0,
    ITEM_SERIAL  = 2'd1,
    ITEM_RANGING = 2'd2
  } item_kind_e;

  // A published list as the grant output keeps it for one frame. bank is the
  // parity of the frame, which selects the fallback view of the supervisor.
  typedef struct packed {
    logic             valid;
    logic             buffer;
    logic             fallback;
    logic             bank;
    logic [ENTRY_W:0] count;
  } list_view_t;

  // ===========================================================================
  // Rules
  // ===========================================================================

  // A window with period 2^period_log2 is reserved when the low bits of the
  // superframe count equal its phase. A phase past the period never matches.
  function automatic logic window_reserved(
      logic [PHASE_W-1:0] count_low, logic [PERIOD_W-1:0] period_log2, logic [PHASE_W-1:0] phase);
    logic [PHASE_W-1:0] mask;
    mask = ~({PHASE_W{1'b1}} << period_log2);
    return (count_low & mask) == phase;
  endfunction

  // Transmit start from a receive position and the offset eqd_max - eqd
  function automatic logic [START_W-1:0] transmit_start(logic [WORD_W-1:0] rx_position,
                                                        logic [EQD_W-1:0] offset);
    return START_W'(rx_position) + START_W'(offset);
  endfunction

endpackage
