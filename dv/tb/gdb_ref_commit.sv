// =============================================================================
// gdb_ref_commit.sv : commit checks and error codes of a shadow bank
// =============================================================================

class gdb_ref_commit;

  localparam int unsigned CUTOFF_MIN    = 4000;
  localparam int unsigned CUTOFF_GAP    = 6000;
  localparam int unsigned DEADLINE_LAST = FRAME_WORDS - GRANTS_PER_LIST;
  localparam int unsigned WAKE_LOG2_MAX = 8;

  // Error codes of the checks, in walk order
  localparam int unsigned CODE_CUTOFF            = 1;
  localparam int unsigned CODE_DEADLINE          = 2;
  localparam int unsigned CODE_POLL_PERIODS      = 3;
  localparam int unsigned CODE_MIN_GRANT         = 4;
  localparam int unsigned CODE_DISCOVERY_SIZES   = 5;
  localparam int unsigned CODE_LIVE_DELAY        = 6;
  localparam int unsigned CODE_ONU_PROFILE       = 7;
  localparam int unsigned CODE_ONU_WAKE          = 8;
  localparam int unsigned CODE_ALLOC_ONU         = 9;
  localparam int unsigned CODE_ALLOC_TIER        = 10;
  localparam int unsigned CODE_WINDOW_ALLOC      = 11;
  localparam int unsigned CODE_WINDOW_ONU        = 12;
  localparam int unsigned CODE_WINDOW_SHARED     = 13;
  localparam int unsigned CODE_WINDOW_PHASE      = 14;
  localparam int unsigned CODE_WINDOW_ORDER      = 15;
  localparam int unsigned CODE_WINDOW_OVERLAP    = 16;
  localparam int unsigned CODE_WINDOW_FRAME      = 17;
  localparam int unsigned CODE_WINDOW_SIZE       = 18;
  localparam int unsigned CODE_DISCOVERY_PLACE   = 19;
  localparam int unsigned CODE_GUARANTEE         = 20;
  localparam int unsigned CODE_SLOTS             = 21;
  localparam int unsigned CODES                  = 22;

  // Figures of the last check, for coverage and messages
  longint      guaranteed;
  longint      least_free;
  int unsigned most_entries;
  int unsigned assured_allocs;
  int unsigned phases;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Payload a fixed window of E1 circuits must hold, which can pass 16 bits
  static function longint circuit_words(sla_entry_t sla, int unsigned period_log2);
    return longint'(sla.ce_circuits) * (8 * (longint'(1) << period_log2) +
                                        (longint'(sla.ce_overhead) + 3) / 4);
  endfunction

  // Payload that check 18 compares with a window
  static function longint window_payload(sla_entry_t sla, window_entry_t window);
    if (window.kind == WINDOW_FIXED && sla.ce_circuits != 0) begin
      return circuit_words(sla, window.period_log2);
    end
    return longint'(sla.fixed_words);
  endfunction

  static function longint largest_overhead(gdb_ref_tables tables);
    longint most;
    most = 0;
    foreach (tables.profile[k]) begin
      if (profile_overhead(tables.profile[k]) > most) most = profile_overhead(tables.profile[k]);
    end
    return most;
  endfunction

  static function bit reserved(window_entry_t window, int unsigned phase);
    return (phase & ((1 << window.period_log2) - 1)) == window.phase;
  endfunction

  // Reserved words and split points of frame phase n, discovery windows open
  static function void reservations(gdb_ref_tables tables, int unsigned phase,
                                    output longint words, output int unsigned splits);
    longint run_end;
    bit     in_run;
    words   = 0;
    splits  = 0;
    in_run  = 0;
    run_end = -1;
    foreach (tables.window[w]) begin
      if (!tables.window[w].enable || !reserved(tables.window[w], phase)) continue;
      words += tables.window[w].size;
      if (!in_run || longint'(tables.window[w].start) != run_end) splits++;
      in_run  = 1;
      run_end = longint'(tables.window[w].start) + longint'(tables.window[w].size);
    end
    if (tables.cfg.discovery_period != 0) begin
      words += longint'(tables.cfg.serial_size) + longint'(tables.cfg.ranging_size);
      splits += 2;
    end
  endfunction

  // ===========================================================================
  // Check walk
  // ===========================================================================

  // Code and entry of the first failing check, code 0 when all pass. The
  // live state is that of every ONU of the port at the time of the walk.
  function int unsigned check(gdb_ref_tables tables, onu_live_t live[], output int unsigned entry);
    port_cfg_t   cfg;
    int          previous;
    bit          named   [];
    int unsigned window_count;
    int unsigned largest_log2;
    longint      taken_start[$];
    longint      taken_size [$];
    longint      serial;
    longint      ranging;
    longint      overhead_most;
    bit          assured_onu[];

    cfg = tables.cfg;
    entry = 0;
    guaranteed = 0;
    least_free = FRAME_WORDS;
    most_entries = 0;
    assured_allocs = 0;
    phases = 0;
    if (!cfg.enable) return 0;

    // Settings
    if (cfg.cutoff < CUTOFF_MIN || longint'(cfg.deadline) < longint'(cfg.cutoff) + CUTOFF_GAP) begin
      return CODE_CUTOFF;
    end
    if (cfg.deadline > DEADLINE_LAST) return CODE_DEADLINE;
    if (cfg.assured_poll_log2 > cfg.poll_log2) return CODE_POLL_PERIODS;
    if (cfg.min_grant == 0) return CODE_MIN_GRANT;
    if (cfg.discovery_period != 0 && (cfg.serial_size == 0 || cfg.ranging_size == 0)) begin
      return CODE_DISCOVERY_SIZES;
    end

    // ONUs, the live delay of every ranged ONU, enabled or not
    foreach (tables.onu[o]) begin
      onu_entry_t onu;
      onu   = tables.onu[o];
      entry = o;
      if (o < live.size() && live[o].ranged && live[o].eqd > cfg.eqd_max) return CODE_LIVE_DELAY;
      if (!onu.enable) continue;
      if (onu.profile >= PROFILES_PER_PORT || profile_overhead(tables.profile[onu.profile]) == 0) begin
        return CODE_ONU_PROFILE;
      end
      if (onu.wake_log2 > WAKE_LOG2_MAX || longint'(onu.wake_phase) >= (longint'(1) << onu.wake_log2)) begin
        return CODE_ONU_WAKE;
      end
    end

    // Allocations
    assured_onu = new[tables.onu.size()];
    foreach (tables.sla[a]) begin
      sla_entry_t sla;
      sla   = tables.sla[a];
      entry = a;
      if (!sla.enable) continue;
      if (sla.onu >= tables.onu.size() || !tables.onu[sla.onu].enable) return CODE_ALLOC_ONU;
      if (sla.tier == 3 || (sla.tier != TIER_NONE && sla.weight == 0)) return CODE_ALLOC_TIER;
      guaranteed += sla.assured_rate;
      if (sla.assured_rate != 0) begin
        assured_allocs++;
        assured_onu[sla.onu] = 1;
      end
    end

    // Windows
    named = new[tables.sla.size()];
    previous = -1;
    window_count = 0;
    largest_log2 = 0;
    foreach (tables.window[w]) begin
      window_entry_t window;
      sla_entry_t    sla;
      window = tables.window[w];
      entry  = w;
      if (!window.enable) continue;
      if (window.alloc >= tables.sla.size() || !tables.sla[window.alloc].enable) begin
        return CODE_WINDOW_ALLOC;
      end
      sla = tables.sla[window.alloc];
      if (window.onu != sla.onu) return CODE_WINDOW_ONU;
      if (named[window.alloc]) return CODE_WINDOW_SHARED;
      named[window.alloc] = 1;
      if (longint'(window.phase) >= (longint'(1) << window.period_log2)) return CODE_WINDOW_PHASE;
      if (previous >= 0) begin
        if (window.start < tables.window[previous].start) return CODE_WINDOW_ORDER;
        if (longint'(window.start) <
            longint'(tables.window[previous].start) + longint'(tables.window[previous].size)) begin
          return CODE_WINDOW_OVERLAP;
        end
      end
      if (longint'(window.start) + longint'(window.size) > FRAME_WORDS) return CODE_WINDOW_FRAME;
      if (longint'(window.size) < longint'(tables.overhead(window.onu)) + window_payload(sla, window)) begin
        return CODE_WINDOW_SIZE;
      end
      previous = w;
      window_count++;
      if (window.period_log2 > largest_log2) largest_log2 = window.period_log2;
      taken_start.push_back(window.start);
      taken_size.push_back(window.size);
    end

    // Discovery placement
    if (cfg.discovery_period != 0) begin
      serial = tables.first_gap(cfg.serial_offset, cfg.serial_size, taken_start, taken_size);
      entry  = 0;
      if (serial + longint'(cfg.serial_size) > FRAME_WORDS) return CODE_DISCOVERY_PLACE;
      taken_start.push_back(serial);
      taken_size.push_back(cfg.serial_size);
      ranging = tables.first_gap(cfg.ranging_offset, cfg.ranging_size, taken_start, taken_size);
      entry   = 1;
      if (ranging + longint'(cfg.ranging_size) > FRAME_WORDS) return CODE_DISCOVERY_PLACE;
    end

    // Guaranteed load against the free capacity and entries of every phase
    overhead_most = largest_overhead(tables);
    foreach (assured_onu[o]) begin
      if (assured_onu[o]) guaranteed += longint'(tables.overhead(o)) + longint'(cfg.mgmt_words);
    end
    guaranteed += longint'(cfg.poll_slots) *
        ((cfg.report_words > cfg.probe_words ? longint'(cfg.report_words) :
                                               longint'(cfg.probe_words)) +
         overhead_most + longint'(cfg.mgmt_words));
    phases = 1 << largest_log2;
    for (int unsigned n = 0; n < phases; n++) begin
      longint      words;
      int unsigned splits;
      longint      free;
      int unsigned entries;
      entry = n;
      reservations(tables, n, words, splits);
      free = longint'(FRAME_WORDS) - words -
          longint'(splits) * (overhead_most + longint'(cfg.mgmt_words) + longint'(cfg.min_grant) - 1);
      entries = window_count + splits + (cfg.discovery_period != 0 ? 2 : 0) + assured_allocs +
          cfg.poll_slots;
      if (free < least_free) least_free = free;
      if (entries > most_entries) most_entries = entries;
      if (guaranteed > free) return CODE_GUARANTEE;
      if (entries > GRANTS_PER_LIST) return CODE_SLOTS;
    end
    entry = 0;
    return 0;
  endfunction

endclass
