// =============================================================================
// gdb_ref_list.sv : expected grant list and its frame context
// =============================================================================

class gdb_ref_view;

  int unsigned   port;
  int unsigned   frame_count;
  gdb_ref_tables tables;
  longint        eqd_max;
  onu_live_t     live        [];
  bit            onu_eligible[];
  bit            backlogged  [];
  int unsigned   assured_due [];
  int unsigned   lc_words    [];
  bit            serial_open;
  int            ranging_onu;

  function new(int unsigned allocs = ALLOCS_PER_PORT, int unsigned onus = ONUS_PER_PORT);
    live         = new[onus];
    onu_eligible = new[onus];
    backlogged   = new[allocs];
    assured_due  = new[allocs];
    lc_words     = new[allocs];
    ranging_onu  = -1;
  endfunction

  // Receive position of a grant's first payload word
  function longint rx_position(grant_t grant);
    if (grant.kind == GRANT_SERIAL || grant.kind == GRANT_RANGING) begin
      return longint'(grant.start) - eqd_max;
    end
    return longint'(grant.start) - eqd_max + longint'(live[grant.onu].eqd);
  endfunction

  // Header words of a burst opened by this grant
  function longint header_words(grant_t grant);
    if (grant.kind == GRANT_SERIAL || grant.kind == GRANT_RANGING) return 0;
    return longint'(tables.overhead(
        grant.onu
    )) + (grant.mgmt ? longint'(tables.cfg.mgmt_words) : 0);
  endfunction

endclass

class gdb_ref_list;

  int unsigned port;
  int unsigned frame_count;
  bit          fallback;
  grant_t      grants      [$];
  gdb_ref_view view;

  // Active bank at the deadline that published the list, whose profiles,
  // management words and burst tolerance the supervisor checks it with
  gdb_ref_tables settings;

  function string describe();
    string text;
    text = $sformatf(
        "port %0d frame %0d%s, %0d grants",
        port,
        frame_count,
        fallback ? " fallback" : "",
        grants.size()
    );
    foreach (grants[i]) begin
      text = {text, "\n  ", format_grant(grants[i])};
    end
    return text;
  endfunction

endclass
