// =============================================================================
// gdb_port_setup.svh : host-side image of one port's tables and live state
// =============================================================================

class gdb_port_setup;

  int unsigned   port;
  gdb_ref_tables shadow;  // what the host has written
  gdb_ref_tables active;  // the last commit that passed
  onu_live_t     live                                   [];  // as last written by the host
  int unsigned   onus_used;
  int unsigned   allocs_used;

  function new(int unsigned port_index);
    port = port_index;
    live = new[ONUS_PER_PORT];
    clear();
  endfunction

  // Reset and the sweep leave both banks and the live state at 0
  function void clear();
    shadow      = new();
    active      = new();
    onus_used   = 0;
    allocs_used = 0;
    foreach (live[i]) live[i] = '0;
  endfunction

  // ===========================================================================
  // Table entry builders
  // ===========================================================================

  function void set_profile(int unsigned index, int unsigned guard, int unsigned preamble,
                            int unsigned delimiter);
    profile_entry_t entry;
    entry                 = '0;
    entry.guard           = 8'(guard);
    entry.preamble        = 8'(preamble);
    entry.delimiter       = 8'(delimiter);
    shadow.profile[index] = entry;
  endfunction

  function void set_onu(int unsigned onu, int unsigned profile, int unsigned eqd, bit ranged = 1,
                        power_state_e power = POWER_ACTIVE, int unsigned wake_log2 = 0,
                        int unsigned wake_phase = 0);
    onu_entry_t entry;
    entry            = '0;
    entry.enable     = 1'b1;
    entry.profile    = PROFILE_W'(profile);
    entry.wake_log2  = 4'(wake_log2);
    entry.wake_phase = 8'(wake_phase);
    shadow.onu[onu]  = entry;
    live[onu]        = '0;
    live[onu].eqd    = EQD_W'(eqd);
    live[onu].ranged = ranged;
    live[onu].power  = power;
    if (onu + 1 > onus_used) onus_used = onu + 1;
  endfunction

  function void set_alloc(int unsigned alloc, int unsigned onu, bit reporting, tier_e tier,
                          int unsigned weight = 1, int unsigned assured_rate = 0,
                          int unsigned assured_depth = 0, int unsigned peak_rate = 0,
                          int unsigned peak_depth = 0, int unsigned fixed_words = 0);
    sla_entry_t entry;
    entry               = '0;
    entry.enable        = 1'b1;
    entry.reporting     = reporting;
    entry.tier          = tier;
    entry.onu           = ONU_W'(onu);
    entry.weight        = WEIGHT_W'(weight);
    entry.assured_rate  = RATE_W'(assured_rate);
    entry.assured_depth = DEPTH_W'(assured_depth);
    entry.peak_rate     = RATE_W'(peak_rate);
    entry.peak_depth    = DEPTH_W'(peak_depth);
    entry.fixed_words   = WORD_W'(fixed_words);
    shadow.sla[alloc]   = entry;
    if (alloc + 1 > allocs_used) allocs_used = alloc + 1;
  endfunction

  // The window's ONU is that of its allocation, so set the allocation first
  function void set_window(int unsigned index, window_kind_e kind, int unsigned alloc,
                           int unsigned start, int unsigned size, int unsigned period_log2 = 0,
                           int unsigned phase = 0);
    window_entry_t entry;
    entry                = '0;
    entry.enable         = 1'b1;
    entry.kind           = kind;
    entry.alloc          = ALLOC_W'(alloc);
    entry.onu            = shadow.sla[alloc].onu;
    entry.start          = WORD_W'(start);
    entry.size           = WORD_W'(size);
    entry.period_log2    = PERIOD_W'(period_log2);
    entry.phase          = PHASE_W'(phase);
    shadow.window[index] = entry;
  endfunction

  // ===========================================================================
  // Queries
  // ===========================================================================

  function int unsigned overhead(int unsigned onu);
    return profile_overhead(active.profile[active.onu[onu].profile]);
  endfunction

  // Receive position of a grant's first payload word
  function longint rx_position(grant_t grant);
    return longint'(grant.start) - longint'(active.cfg.eqd_max) + longint'(live[grant.onu].eqd);
  endfunction

  function bit reporting(int unsigned alloc);
    return active.sla[alloc].reporting;
  endfunction

  function int unsigned lc_windows(output int unsigned allocs[$], output int unsigned sizes[$]);
    allocs.delete();
    sizes.delete();
    foreach (active.window[w]) begin
      if (active.window[w].enable && active.window[w].kind == WINDOW_LC) begin
        allocs.push_back(active.window[w].alloc);
        sizes.push_back(active.window[w].size);
      end
    end
    return allocs.size();
  endfunction

endclass
