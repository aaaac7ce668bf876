// =============================================================================
// gdb_rand_config.svh : constrained-random port configuration and traffic
// =============================================================================

// Only scalars are random, because the simulators differ on array
// constraints. post_randomize builds the tables from them, repairs the
// guarantee and the slot count, and can then plant one fault.

typedef enum int {
  ROLE_BEST_EFFORT,
  ROLE_NON_ASSURED,
  ROLE_ASSURED,
  ROLE_SHARED_ASSURED,
  ROLE_FIXED,
  ROLE_CIRCUIT,
  ROLE_LC
} alloc_role_e;

typedef enum int {
  BAND_CUTOFF,
  BAND_SOLVE_ROOM,
  BAND_EQD_MAX,
  BAND_MIN_GRANT,
  BAND_MGMT_WORDS,
  BAND_WAKE_THRESHOLD,
  BAND_POLL_SLOTS,
  BAND_DISCOVERY,
  BAND_ONUS,
  BAND_ALLOCS,
  BAND_FIXED,
  BAND_CIRCUIT,
  BAND_LC,
  BAND_REPORTING,
  BAND_SILENT,
  BAND_ROGUE,
  BAND_DOZE,
  BAND_SLEEP,
  BAND_OFF,
  BAND_UNRANGED,
  BAND_LOAD,
  BAND_FAULT,
  BANDS
} band_e;

class gdb_rand_port_config;

  // ===========================================================================
  // Random settings
  // ===========================================================================

  rand int unsigned cutoff;
  rand int unsigned deadline;
  rand int unsigned solve_room;
  rand int unsigned eqd_max;
  rand int unsigned min_grant;
  rand int unsigned report_words;
  rand int unsigned mgmt_words;
  rand int unsigned poll_log2;
  rand int unsigned assured_poll_log2;
  rand int unsigned probe_words;
  rand int unsigned poll_slots;
  rand int unsigned stale_frames;
  rand int unsigned discovery_period;
  rand int unsigned serial_offset;
  rand int unsigned serial_size;
  rand int unsigned ranging_offset;
  rand int unsigned ranging_size;
  rand int unsigned wake_threshold;
  rand int unsigned burst_tolerance;
  rand int unsigned ranging_timeout;

  // Population and mix, in percent where named so
  rand int unsigned onus;
  rand int unsigned allocs;
  rand int unsigned fixed_windows;
  rand int unsigned circuit_windows;
  rand int unsigned lc_windows;
  rand int unsigned assured_pct;
  rand int unsigned non_assured_pct;
  rand int unsigned reporting_pct;
  rand int unsigned silent_pct;
  rand int unsigned rogue_pct;
  rand int unsigned doze_pct;
  rand int unsigned sleep_pct;
  rand int unsigned off_pct;
  rand int unsigned unranged_pct;
  rand int unsigned adjacent_pct;
  rand int unsigned load_most;

  // Planted fault, 0 for none, else the check the fault aims at
  rand int unsigned fault;

  // Bounds of the weighted bands
  int unsigned      low           [BANDS];
  int unsigned      high          [BANDS];

  // Knobs
  int unsigned      faulty_pct           = 0;
  int               keep_eqd_max         = -1;  // eqd_max of the active bank to keep
  int unsigned      allocs_most          = ALLOCS_PER_PORT;
  int unsigned      onus_most            = ONUS_PER_PORT;
  int unsigned      discovery_least      = 0;
  int unsigned      discovery_most       = 16;
  int unsigned      ranging_timeout_most = 16;

  // Least window counts and ONU shares in percent, 0 for the plain bands
  int unsigned      fixed_least          = 0;
  int unsigned      circuit_least        = 0;
  int unsigned      lc_least             = 0;
  int unsigned      silent_least         = 0;
  int unsigned      rogue_least          = 0;
  int unsigned      doze_least           = 0;
  int unsigned      sleep_least          = 0;

  // Results
  int unsigned      port;
  gdb_ref_tables    tables;
  onu_live_t        live          [];
  onu_behaviour_e   behaviour     [];
  int unsigned      load          [];
  alloc_role_e      role          [];
  int unsigned      expected_code;
  int unsigned      expected_entry;
  string            fault_text;
  gdb_ref_commit    rules;

  // ===========================================================================
  // Constraints
  // ===========================================================================

  // Weighted bands are drawn in pre_randomize and bound the fields here,
  // because dist over several ranges is not solved alike by the simulators
  constraint c_bands {
    cutoff inside {[low[BAND_CUTOFF] : high[BAND_CUTOFF]]};
    solve_room inside {[low[BAND_SOLVE_ROOM] : high[BAND_SOLVE_ROOM]]};
    min_grant inside {[low[BAND_MIN_GRANT] : high[BAND_MIN_GRANT]]};
    mgmt_words inside {[low[BAND_MGMT_WORDS] : high[BAND_MGMT_WORDS]]};
    wake_threshold inside {[low[BAND_WAKE_THRESHOLD] : high[BAND_WAKE_THRESHOLD]]};
    poll_slots inside {[low[BAND_POLL_SLOTS] : high[BAND_POLL_SLOTS]]};
    discovery_period inside {[low[BAND_DISCOVERY] : high[BAND_DISCOVERY]]};
    onus inside {[low[BAND_ONUS] : high[BAND_ONUS]]};
    allocs inside {[low[BAND_ALLOCS] : high[BAND_ALLOCS]]};
    fixed_windows inside {[low[BAND_FIXED] : high[BAND_FIXED]]};
    circuit_windows inside {[low[BAND_CIRCUIT] : high[BAND_CIRCUIT]]};
    lc_windows inside {[low[BAND_LC] : high[BAND_LC]]};
    reporting_pct inside {[low[BAND_REPORTING] : high[BAND_REPORTING]]};
    silent_pct inside {[low[BAND_SILENT] : high[BAND_SILENT]]};
    rogue_pct inside {[low[BAND_ROGUE] : high[BAND_ROGUE]]};
    doze_pct inside {[low[BAND_DOZE] : high[BAND_DOZE]]};
    sleep_pct inside {[low[BAND_SLEEP] : high[BAND_SLEEP]]};
    off_pct inside {[low[BAND_OFF] : high[BAND_OFF]]};
    unranged_pct inside {[low[BAND_UNRANGED] : high[BAND_UNRANGED]]};
    load_most inside {[low[BAND_LOAD] : high[BAND_LOAD]]};
    fault inside {[low[BAND_FAULT] : high[BAND_FAULT]]};
  }

  constraint c_timing {
    deadline == cutoff + solve_room;
    deadline <= FRAME_WORDS - GRANTS_PER_LIST;
  }

  constraint c_sizes {
    eqd_max inside {[low[BAND_EQD_MAX] : high[BAND_EQD_MAX]]};
    report_words inside {[1 : 8]};
    probe_words inside {[1 : 64]};
    burst_tolerance inside {[0 : 32]};
    ranging_timeout inside {[0 : 16]};
    ranging_timeout <= ranging_timeout_most;
  }

  constraint c_polls {
    poll_log2 inside {[0 : 8]};
    assured_poll_log2 <= poll_log2;
    stale_frames inside {[1 : 32]};
  }

  constraint c_discovery {
    serial_size inside {[16 : 900]};
    ranging_size inside {[16 : 900]};
    serial_offset inside {[0 : FRAME_WORDS - 2000]};
    ranging_offset inside {[0 : FRAME_WORDS - 2000]};
  }

  constraint c_population {
    allocs >= fixed_windows + circuit_windows + lc_windows + 1;
    assured_pct inside {[0 : 60]};
    non_assured_pct inside {[0 : 100]};
    assured_pct + non_assured_pct <= 100;
    adjacent_pct inside {[0 : 50]};
  }


  function new(int unsigned port_index = 0);
    port  = port_index;
    rules = new();
  endfunction

  // ===========================================================================
  // Bands
  // ===========================================================================

  // One of the ranges, picked with the given weights
  function void band(band_e field, int unsigned ranges[$], int unsigned weights[$]);
    int unsigned total;
    int unsigned roll;
    total = 0;
    foreach (weights[i]) total += weights[i];
    roll = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (roll < weights[i]) begin
        low[field]  = ranges[2*i];
        high[field] = ranges[2*i+1];
        return;
      end
      roll -= weights[i];
    end
  endfunction

  function void pre_randomize();
    band(BAND_CUTOFF, '{4000, 12000, 12001, 28000, 28001, 32624}, '{2, 2, 1});
    band(BAND_SOLVE_ROOM, '{6000, 6000, 6001, 9000, 9001, 35624}, '{1, 2, 2});
    band(BAND_EQD_MAX, '{0, 0, 1, 255, 256, 4095, 4096, 20000, 20001, 70000}, '{1, 3, 4, 2, 1});
    if (keep_eqd_max >= 0) band(BAND_EQD_MAX, '{keep_eqd_max, keep_eqd_max}, '{1});
    band(BAND_MIN_GRANT, '{1, 1, 2, 16, 17, 64}, '{1, 3, 1});
    band(BAND_MGMT_WORDS, '{0, 0, 1, 16}, '{1, 3});
    band(BAND_WAKE_THRESHOLD, '{0, 0, 1, 4096, 4097, 200000}, '{1, 2, 1});
    band(BAND_POLL_SLOTS, '{0, 0, 1, 8, 9, 48}, '{1, 2, 2});
    band(BAND_DISCOVERY, '{0, 0, 1, 4, 5, 16}, '{2, 1, 1});
    band(BAND_ONUS, '{1, 8, 9, 64, 65, ONUS_PER_PORT}, '{2, 3, 1});
    band(BAND_ALLOCS, '{1, 32, 33, 160, 161, ALLOCS_PER_PORT}, '{2, 3, 1});
    band(BAND_FIXED, '{0, 0, 1, 8, 9, 24}, '{2, 3, 1});
    band(BAND_CIRCUIT, '{0, 0, 1, 4}, '{3, 1});
    band(BAND_LC, '{0, 0, 1, 6, 7, 16}, '{2, 3, 1});
    band(BAND_REPORTING, '{100, 100, 50, 99, 0, 49}, '{2, 2, 1});
    band(BAND_SILENT, '{0, 0, 1, 30}, '{2, 1});
    band(BAND_ROGUE, '{0, 0, 1, 10}, '{3, 1});
    band(BAND_DOZE, '{0, 0, 1, 20}, '{2, 1});
    band(BAND_SLEEP, '{0, 0, 1, 20}, '{2, 1});
    band(BAND_OFF, '{0, 0, 1, 10}, '{3, 1});
    band(BAND_UNRANGED, '{0, 0, 1, 10}, '{3, 1});
    band(BAND_LOAD, '{0, 0, 1, 200, 201, 3000}, '{1, 3, 2});
    band(BAND_FAULT, '{0, 0, 1, gdb_ref_commit::CODE_SLOTS}, '{100 - faulty_pct, faulty_pct});
    if (high[BAND_ONUS] > onus_most) high[BAND_ONUS] = onus_most;
    if (low[BAND_ONUS] > high[BAND_ONUS]) low[BAND_ONUS] = high[BAND_ONUS];
    if (high[BAND_DISCOVERY] > discovery_most) high[BAND_DISCOVERY] = discovery_most;
    if (low[BAND_DISCOVERY] > high[BAND_DISCOVERY]) low[BAND_DISCOVERY] = high[BAND_DISCOVERY];
    if (low[BAND_DISCOVERY] < discovery_least) low[BAND_DISCOVERY] = discovery_least;
    if (high[BAND_DISCOVERY] < low[BAND_DISCOVERY]) high[BAND_DISCOVERY] = low[BAND_DISCOVERY];
    if (high[BAND_ALLOCS] > allocs_most) high[BAND_ALLOCS] = allocs_most;
    if (low[BAND_ALLOCS] > high[BAND_ALLOCS]) low[BAND_ALLOCS] = high[BAND_ALLOCS];
    raise_band(BAND_FIXED, fixed_least);
    raise_band(BAND_CIRCUIT, circuit_least);
    raise_band(BAND_LC, lc_least);
    raise_band(BAND_SILENT, silent_least);
    raise_band(BAND_ROGUE, rogue_least);
    raise_band(BAND_DOZE, doze_least);
    raise_band(BAND_SLEEP, sleep_least);
  endfunction

  // Lifts a drawn band to a least value, with no draw of its own, so runs
  // without the knobs keep their random sequence
  function void raise_band(band_e field, int unsigned least);
    if (low[field] < least) low[field] = least;
    if (high[field] < low[field]) high[field] = low[field];
  endfunction

  // ===========================================================================
  // Building the tables
  // ===========================================================================

  function void post_randomize();
    tables    = new();
    live      = new[ONUS_PER_PORT];
    behaviour = new[ONUS_PER_PORT];
    load      = new[ALLOCS_PER_PORT];
    role      = new[ALLOCS_PER_PORT];
    foreach (live[o]) live[o] = '0;
    foreach (behaviour[o]) behaviour[o] = ONU_REPORTING;
    fault_text = "none";

    build_settings();
    build_profiles();
    build_onus();
    build_allocs();
    build_windows();
    repair();
    if (fault != 0) plant_fault();
    expected_code = rules.check(tables, live, expected_entry);
    if (expected_code == 0) void'(tables.place_discovery());
  endfunction

  function void build_settings();
    port_cfg_t cfg;
    cfg                   = '0;
    cfg.enable            = 1'b1;
    cfg.cutoff            = WORD_W'(cutoff);
    cfg.deadline          = WORD_W'(deadline);
    cfg.eqd_max           = EQD_W'(eqd_max);
    cfg.min_grant         = WORD_W'(min_grant);
    cfg.report_words      = 8'(report_words);
    cfg.mgmt_words        = 8'(mgmt_words);
    cfg.poll_log2         = 4'(poll_log2);
    cfg.assured_poll_log2 = 4'(assured_poll_log2);
    cfg.probe_words       = WORD_W'(probe_words);
    cfg.poll_slots        = 8'(poll_slots);
    cfg.stale_frames      = 8'(stale_frames);
    cfg.discovery_period  = 8'(discovery_period);
    cfg.serial_offset     = WORD_W'(serial_offset);
    cfg.serial_size       = WORD_W'(serial_size);
    cfg.ranging_offset    = WORD_W'(ranging_offset);
    cfg.ranging_size      = WORD_W'(ranging_size);
    cfg.wake_threshold    = OCC_W'(wake_threshold);
    cfg.burst_tolerance   = 8'(burst_tolerance);
    cfg.ranging_timeout   = 8'(ranging_timeout);
    tables.cfg            = cfg;
  endfunction

  // Every profile has an overhead, so no ONU can name a missing one
  function void build_profiles();
    foreach (tables.profile[k]) begin
      tables.profile[k]           = '0;
      tables.profile[k].guard     = 8'($urandom_range(32, 1));
      tables.profile[k].preamble  = 8'($urandom_range(48));
      tables.profile[k].delimiter = 8'($urandom_range(16));
    end
  endfunction

  function void build_onus();
    for (int unsigned o = 0; o < onus; o++) begin
      int unsigned roll;
      int unsigned wake_log2;
      onu_entry_t  entry;
      wake_log2        = $urandom_range(8);
      entry            = '0;
      entry.enable     = 1'b1;
      entry.profile    = PROFILE_W'($urandom_range(PROFILES_PER_PORT - 1));
      entry.wake_log2  = 4'(wake_log2);
      entry.wake_phase = 8'($urandom_range((1 << wake_log2) - 1));
      tables.onu[o]    = entry;

      live[o].eqd    = EQD_W'($urandom_range(eqd_max));
      live[o].ranged = $urandom_range(99) >= unranged_pct;
      roll = $urandom_range(99);
      if (roll < doze_pct) live[o].power = POWER_DOZE;
      else if (roll < doze_pct + sleep_pct) live[o].power = POWER_SLEEP;
      else if (roll < doze_pct + sleep_pct + off_pct) live[o].power = POWER_OFF;
      else live[o].power = POWER_ACTIVE;
      live[o].mgmt_req = $urandom_range(9) == 0;

      roll = $urandom_range(99);
      if (roll < silent_pct) behaviour[o] = ONU_SILENT;
      else if (roll < silent_pct + rogue_pct) behaviour[o] = ONU_ROGUE;
    end
  endfunction

  // Window allocations take the first indices of a shuffled order, so every
  // role lands anywhere in the table.
  function void build_allocs();
    int unsigned order[$];
    int unsigned windows;
    for (int unsigned a = 0; a < allocs; a++) order.push_back(a);
    order.shuffle();
    windows = fixed_windows + circuit_windows + lc_windows;

    foreach (order[i]) begin
      int unsigned a;
      int unsigned roll;
      sla_entry_t  sla;
      a              = order[i];
      sla            = '0;
      sla.enable     = 1'b1;
      sla.onu        = ONU_W'($urandom_range(onus - 1));
      sla.reporting  = behaviour[sla.onu] != ONU_SILENT && $urandom_range(99) < reporting_pct;
      sla.weight     = WEIGHT_W'($urandom_range(255, 1));
      sla.peak_rate  = RATE_W'($urandom_range(2000));
      sla.peak_depth = DEPTH_W'(sla.peak_rate * $urandom_range(16, 1));
      if (i < fixed_windows) role[a] = ROLE_FIXED;
      else if (i < fixed_windows + circuit_windows) role[a] = ROLE_CIRCUIT;
      else if (i < windows) role[a] = ROLE_LC;
      else begin
        roll = $urandom_range(99);
        if (roll < assured_pct) role[a] = $urandom_range(1) ? ROLE_ASSURED : ROLE_SHARED_ASSURED;
        else if (roll < assured_pct + non_assured_pct) role[a] = ROLE_NON_ASSURED;
        else role[a] = ROLE_BEST_EFFORT;
      end

      case (role[a])
        ROLE_FIXED, ROLE_CIRCUIT, ROLE_LC: begin
          sla.tier        = TIER_NONE;
          sla.weight      = 0;
          sla.peak_rate   = 0;
          sla.peak_depth  = 0;
          sla.fixed_words = WORD_W'($urandom_range(400, 1));
          // Circuits on an LC window are ignored, and their size reads 0
          if (role[a] == ROLE_CIRCUIT || (role[a] == ROLE_LC && $urandom_range(9) == 0)) begin
            sla.ce_circuits = 8'($urandom_range(8, 1));
            sla.ce_overhead = 8'($urandom_range(255));
          end
        end
        ROLE_ASSURED: begin
          sla.tier          = TIER_NONE;
          sla.weight        = $urandom_range(1) ? 0 : sla.weight;
          sla.assured_rate  = RATE_W'($urandom_range(400, 1));
          sla.assured_depth = DEPTH_W'(sla.assured_rate * $urandom_range(8, 1));
        end
        ROLE_SHARED_ASSURED: begin
          sla.tier          = TIER_NON_ASSURED;
          sla.assured_rate  = RATE_W'($urandom_range(400, 1));
          sla.assured_depth = DEPTH_W'(sla.assured_rate * $urandom_range(8, 1));
        end
        ROLE_NON_ASSURED: sla.tier = TIER_NON_ASSURED;
        default: sla.tier = TIER_BEST_EFFORT;
      endcase
      tables.sla[a] = sla;
      load[a] = role[a] inside {ROLE_FIXED, ROLE_CIRCUIT} ? 0 : $urandom_range(load_most);
    end
  endfunction

  // Windows in start order with random gaps, some of them adjacent
  function void build_windows();
    int unsigned count;
    int unsigned size      [$];
    int unsigned gap       [$];
    longint      total;
    longint      room;
    longint      start;
    int unsigned owner     [$];

    foreach (role[a]) begin
      if (a < allocs && role[a] inside {ROLE_FIXED, ROLE_CIRCUIT, ROLE_LC}) owner.push_back(a);
    end
    owner.shuffle();
    count = owner.size();
    if (count == 0) return;

    total = 0;
    foreach (owner[w]) begin
      sla_entry_t    sla;
      window_entry_t window;
      int unsigned   period_log2;
      longint        payload;
      sla            = tables.sla[owner[w]];
      window         = '0;
      window.enable  = 1'b1;
      window.kind    = role[owner[w]] == ROLE_LC ? WINDOW_LC : WINDOW_FIXED;
      window.alloc   = ALLOC_W'(owner[w]);
      window.onu     = sla.onu;
      period_log2    = role[owner[w]] == ROLE_LC ? ($urandom_range(3) == 0 ? $urandom_range(3) : 0) :
          role[owner[w]] == ROLE_CIRCUIT ? $urandom_range(4) : $urandom_range(7);
      window.period_log2 = PERIOD_W'(period_log2);
      window.phase   = PHASE_W'($urandom_range((1 << period_log2) - 1));
      payload        = gdb_ref_commit::window_payload(sla, window);
      if (role[owner[w]] == ROLE_CIRCUIT) begin
        tables.sla[owner[w]].ce_words = 16'(payload);
      end
      size.push_back(int'(tables.overhead(sla.onu) + payload + $urandom_range(3) * $urandom_range(8)));
      total += size[w];
      tables.window[w] = window;
    end

    // Gaps share what is left of a frame with room for the discovery windows
    room = longint'(FRAME_WORDS) - total - 4000;
    if (room < 0) room = 0;
    start = $urandom_range(int'(room / (count + 1)));
    foreach (owner[w]) begin
      tables.window[w].start = WORD_W'(start);
      tables.window[w].size  = WORD_W'(size[w]);
      start += size[w];
      if ($urandom_range(99) >= adjacent_pct) start += $urandom_range(int'(room / (count + 1)));
    end
  endfunction

  // ===========================================================================
  // Repair and faults
  // ===========================================================================

  // Assured rates, then polls, then assured allocations give way until the
  // guarantee and the slot count pass. Discovery is dropped when it finds no
  // gap.
  function void repair();
    int unsigned code;
    int unsigned entry;
    for (int unsigned round = 0; round < 40; round++) begin
      code = rules.check(tables, live, entry);
      if (code == 0) return;
      case (code)
        gdb_ref_commit::CODE_DISCOVERY_PLACE: tables.cfg.discovery_period = 0;
        gdb_ref_commit::CODE_GUARANTEE: begin
          if (round < 20) begin
            foreach (tables.sla[a]) tables.sla[a].assured_rate /= 2;
          end else if (tables.cfg.poll_slots != 0) begin
            tables.cfg.poll_slots /= 2;
          end else begin
            drop_windows();
          end
          foreach (tables.sla[a]) begin
            if (tables.sla[a].assured_rate == 0 && role[a] inside {ROLE_ASSURED, ROLE_SHARED_ASSURED})
              role[a] = role[a] == ROLE_ASSURED ? ROLE_BEST_EFFORT : ROLE_NON_ASSURED;
            if (role[a] == ROLE_BEST_EFFORT && tables.sla[a].tier == TIER_NONE) begin
              tables.sla[a].tier   = TIER_BEST_EFFORT;
              tables.sla[a].weight = WEIGHT_W'($urandom_range(255, 1));
            end
          end
        end
        gdb_ref_commit::CODE_SLOTS: begin
          if (tables.cfg.poll_slots != 0) tables.cfg.poll_slots /= 2;
          else drop_windows();
        end
        default: begin
          $display("gdb_rand_port_config: port %0d draws no legal bank, check %0d entry %0d",
                   port, code, entry);
          return;
        end
      endcase
    end
  endfunction

  function void drop_windows();
    foreach (tables.window[w]) begin
      if (tables.window[w].enable && $urandom_range(1)) tables.window[w].enable = 1'b0;
    end
  endfunction

  function int last_window();
    last_window = -1;
    foreach (tables.window[w]) if (tables.window[w].enable) last_window = w;
  endfunction

  function int window_at(int unsigned rank);
    int unsigned seen;
    seen = 0;
    foreach (tables.window[w]) begin
      if (!tables.window[w].enable) continue;
      if (seen == rank) return w;
      seen++;
    end
    return -1;
  endfunction

  function int unsigned window_count();
    window_count = 0;
    foreach (tables.window[w]) if (tables.window[w].enable) window_count++;
  endfunction

  // One fault aimed at a check. The expected code is still computed from the
  // whole bank afterwards, so a fault that an earlier check catches, or one
  // that cannot be planted in this bank, is judged correctly.
  function void plant_fault();
    port_cfg_t cfg;
    int        w;
    int        v;
    int unsigned o;
    int unsigned a;
    cfg = tables.cfg;
    o = $urandom_range(onus - 1);
    a = $urandom_range(allocs - 1);
    w = window_at($urandom_range(window_count() == 0 ? 0 : window_count() - 1));
    v = window_count() >= 2 ? window_at($urandom_range(window_count() - 1, 1)) : -1;
    case (fault)
      1: begin
        if ($urandom_range(1)) cfg.cutoff = WORD_W'($urandom_range(gdb_ref_commit::CUTOFF_MIN - 1));
        else cfg.deadline = WORD_W'(cfg.cutoff + $urandom_range(gdb_ref_commit::CUTOFF_GAP - 1));
      end
      2: begin
        cfg.deadline = WORD_W'($urandom_range(65535, FRAME_WORDS - GRANTS_PER_LIST + 1));
        if (cfg.cutoff + 6000 > cfg.deadline) cfg.cutoff = WORD_W'(cfg.deadline - 6000);
      end
      3: begin
        if (cfg.poll_log2 == 15) cfg.poll_log2 = 14;
        cfg.assured_poll_log2 = 4'($urandom_range(15, cfg.poll_log2 + 1));
      end
      4: cfg.min_grant = 0;
      5: begin
        if (cfg.discovery_period == 0) cfg.discovery_period = 8'($urandom_range(16, 1));
        if ($urandom_range(1)) cfg.serial_size = 0;
        else cfg.ranging_size = 0;
      end
      6: begin
        longint most;
        most = -1;
        foreach (live[i]) if (live[i].ranged && live[i].eqd > most) most = live[i].eqd;
        if (most > 0) cfg.eqd_max = EQD_W'($urandom_range(int'(most - 1)));
      end
      7: begin
        int unsigned k;
        k = tables.onu[o].profile;
        tables.profile[k] = '0;
      end
      8: begin
        if ($urandom_range(1)) tables.onu[o].wake_log2 = 4'($urandom_range(15, 9));
        else begin
          tables.onu[o].wake_log2  = 4'($urandom_range(7));
          tables.onu[o].wake_phase = 8'($urandom_range(255, 1 << tables.onu[o].wake_log2));
        end
      end
      9: begin
        if (onus < ONUS_PER_PORT) tables.sla[a].onu = ONU_W'($urandom_range(ONUS_PER_PORT - 1, onus));
        else tables.onu[tables.sla[a].onu].enable = 1'b0;
      end
      10: begin
        if ($urandom_range(1)) tables.sla[a].tier = 2'd3;
        else begin
          tables.sla[a].tier   = $urandom_range(1) ? TIER_NON_ASSURED : TIER_BEST_EFFORT;
          tables.sla[a].weight = 0;
        end
      end
      11: if (w >= 0) begin
        if (allocs < ALLOCS_PER_PORT) tables.window[w].alloc = ALLOC_W'($urandom_range(ALLOCS_PER_PORT - 1, allocs));
        else tables.sla[tables.window[w].alloc].enable = 1'b0;
      end
      12: if (w >= 0) tables.window[w].onu = tables.window[w].onu + ONU_W'($urandom_range(127, 1));
      13: if (v >= 0) tables.window[v].alloc = tables.window[window_at(0)].alloc;
      14: if (w >= 0) begin
        tables.window[w].period_log2 = PERIOD_W'($urandom_range(6));
        tables.window[w].phase = PHASE_W'($urandom_range(127, 1 << tables.window[w].period_log2));
      end
      15: if (v >= 0) begin
        int p;
        p = window_at(0);
        for (int i = 0; i < v; i++) if (tables.window[i].enable) p = i;
        tables.window[v].start = WORD_W'($urandom_range(tables.window[p].start - 1 < 0 ? 0 :
                                                        tables.window[p].start - 1));
        if (tables.window[p].start == 0) tables.window[p].start = 1;
      end
      16: if (v >= 0) begin
        int p;
        p = window_at(0);
        for (int i = 0; i < v; i++) if (tables.window[i].enable) p = i;
        tables.window[v].start = WORD_W'(tables.window[p].start +
                                         $urandom_range(tables.window[p].size - 1));
      end
      17: begin
        w = last_window();
        if (w >= 0) begin
          tables.window[w].start = WORD_W'(FRAME_WORDS - tables.window[w].size + $urandom_range(
                                           200, 1));
        end
      end
      18: if (w >= 0) begin
        sla_entry_t sla;
        sla = tables.sla[tables.window[w].alloc];
        if ($urandom_range(3) == 0 && tables.window[w].kind == WINDOW_FIXED) begin
          tables.sla[tables.window[w].alloc].ce_circuits = 8'($urandom_range(255, 200));
          tables.sla[tables.window[w].alloc].ce_overhead = 8'($urandom_range(255));
          tables.window[w].period_log2 = 3'd7;
          tables.window[w].phase = 0;
        end else begin
          tables.window[w].size = WORD_W'(tables.overhead(sla.onu) +
                                          gdb_ref_commit::window_payload(sla, tables.window[w]) - 1);
        end
      end
      19: begin
        if (cfg.discovery_period == 0) cfg.discovery_period = 8'($urandom_range(16, 1));
        if (cfg.serial_size == 0) cfg.serial_size = 64;
        if (cfg.ranging_size == 0) cfg.ranging_size = 64;
        if ($urandom_range(1)) begin
          cfg.serial_offset = WORD_W'(FRAME_WORDS - $urandom_range(cfg.serial_size - 1));
        end else begin
          cfg.ranging_offset = WORD_W'(FRAME_WORDS - $urandom_range(cfg.ranging_size - 1));
        end
      end
      20: tables.sla[a].assured_rate = RATE_W'($urandom_range(65535, 39000));
      21: begin
        cfg.poll_slots = 8'($urandom_range(255, 200));
        cfg.report_words = 1;
        cfg.probe_words = 1;
      end
      default: ;
    endcase
    tables.cfg = cfg;
    fault_text = $sformatf("aimed at check %0d", fault);
  endfunction

  // ===========================================================================
  // Handing over to the environment
  // ===========================================================================

  // Entries past the new counts are written disabled, so a smaller bank
  // clears what an earlier one left in the shadow. The live state is left
  // alone, because the walk checks the state written before the commit.
  function void apply(gdb_port_setup setup, gdb_onu_population population);
    int unsigned onus_written;
    int unsigned allocs_written;
    onus_written   = setup.onus_used > onus ? setup.onus_used : onus;
    allocs_written = setup.allocs_used > allocs ? setup.allocs_used : allocs;
    setup.shadow   = tables.copy();
    setup.shadow.cfg.serial_start  = '0;
    setup.shadow.cfg.ranging_start = '0;
    setup.onus_used   = onus_written;
    setup.allocs_used = allocs_written;
    foreach (population.behaviour[o]) begin
      population.behaviour[o] = o < onus ? behaviour[o] : ONU_REPORTING;
    end
    foreach (population.active[a]) population.set_load(a, a < allocs ? load[a] : 0);
  endfunction

  function string describe();
    return $sformatf(
        {"port %0d: %0d ONUs, %0d allocations, %0d fixed, %0d circuit and %0d LC windows, ",
         "cutoff %0d deadline %0d eqd_max %0d, discovery %0d, poll slots %0d, fault %s, ",
         "expected code %0d entry %0d"},
        port, onus, allocs, fixed_windows, circuit_windows, lc_windows, tables.cfg.cutoff,
        tables.cfg.deadline, tables.cfg.eqd_max, tables.cfg.discovery_period,
        tables.cfg.poll_slots, fault_text, expected_code, expected_entry);
  endfunction

endclass

// =============================================================================
// Traffic of one frame
// =============================================================================

typedef enum int {
  TRAFFIC_CHANGE,
  TRAFFIC_LOAD,
  TRAFFIC_BACKPRESSURE,
  TRAFFIC_STALL,
  TRAFFIC_REPORT_GAP,
  TRAFFIC_EVENT_GAP,
  TRAFFIC_LOSS,
  TRAFFIC_LATE,
  TRAFFIC_USAGE,
  TRAFFIC_BANDS
} traffic_band_e;

class gdb_rand_traffic;

  rand int unsigned change_pct;  // allocations whose load is drawn again
  rand int unsigned load_most;
  rand int unsigned idle_pct;  // of those, the share left without traffic
  rand int unsigned hint_pct;
  rand int unsigned backpressure_pct;
  rand int unsigned stall_cycles;
  rand int unsigned report_gap_pct;
  rand int unsigned event_gap_pct;
  rand int unsigned loss_pct;
  rand int unsigned late_pct;
  rand int unsigned usage_pct;
  rand int unsigned late_words;

  int unsigned low [TRAFFIC_BANDS];
  int unsigned high[TRAFFIC_BANDS];

  constraint c_traffic {
    change_pct inside {[low[TRAFFIC_CHANGE] : high[TRAFFIC_CHANGE]]};
    load_most inside {[low[TRAFFIC_LOAD] : high[TRAFFIC_LOAD]]};
    idle_pct inside {[0 : 100]};
    hint_pct inside {[0 : 100]};
    backpressure_pct inside {[low[TRAFFIC_BACKPRESSURE] : high[TRAFFIC_BACKPRESSURE]]};
    stall_cycles inside {[low[TRAFFIC_STALL] : high[TRAFFIC_STALL]]};
    report_gap_pct inside {[low[TRAFFIC_REPORT_GAP] : high[TRAFFIC_REPORT_GAP]]};
    event_gap_pct inside {[low[TRAFFIC_EVENT_GAP] : high[TRAFFIC_EVENT_GAP]]};
    loss_pct inside {[low[TRAFFIC_LOSS] : high[TRAFFIC_LOSS]]};
    late_pct inside {[low[TRAFFIC_LATE] : high[TRAFFIC_LATE]]};
    late_words inside {[1 : 64]};
    usage_pct inside {[low[TRAFFIC_USAGE] : high[TRAFFIC_USAGE]]};
  }

  function void band(traffic_band_e field, int unsigned ranges[$], int unsigned weights[$]);
    int unsigned total;
    int unsigned roll;
    total = 0;
    foreach (weights[i]) total += weights[i];
    roll = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (roll < weights[i]) begin
        low[field]  = ranges[2*i];
        high[field] = ranges[2*i+1];
        return;
      end
      roll -= weights[i];
    end
  endfunction

  function void pre_randomize();
    band(TRAFFIC_CHANGE, '{0, 0, 1, 20, 21, 100}, '{2, 3, 1});
    band(TRAFFIC_LOAD, '{0, 100, 101, 1500, 1501, 6000}, '{2, 2, 1});
    band(TRAFFIC_BACKPRESSURE, '{0, 0, 1, 40}, '{3, 1});
    band(TRAFFIC_STALL, '{0, 0, 1, 200}, '{3, 1});
    band(TRAFFIC_REPORT_GAP, '{0, 0, 1, 50}, '{3, 1});
    band(TRAFFIC_EVENT_GAP, '{0, 0, 1, 50}, '{3, 1});
    band(TRAFFIC_LOSS, '{0, 0, 1, 10}, '{4, 1});
    band(TRAFFIC_LATE, '{0, 0, 1, 20}, '{4, 1});
    band(TRAFFIC_USAGE, '{100, 100, 0, 99}, '{2, 1});
  endfunction

  // New loads and stream behaviour of one port for the coming frame
  function void apply(gdb_env env, int unsigned port, gdb_rand_port_config bank);
    gdb_onu_population population;
    population = env.populations[port];
    for (int unsigned a = 0; a < bank.allocs; a++) begin
      if (bank.role[a] inside {ROLE_FIXED, ROLE_CIRCUIT}) continue;
      if ($urandom_range(99) >= change_pct) continue;
      population.set_load(a, $urandom_range(99) < idle_pct ? 0 : $urandom_range(load_most));
    end
    population.usage_pct                 = usage_pct;
    env.framers[port].backpressure_pct   = backpressure_pct;
    env.framers[port].stall_cycles       = stall_cycles;
    env.framers[port].report_gap_pct     = report_gap_pct;
    env.receivers[port].event_gap_pct    = event_gap_pct;
    env.receivers[port].loss_pct         = loss_pct;
    env.receivers[port].late_pct         = late_pct;
    env.receivers[port].late_words       = late_words;
    env.hints.hint_pct                   = hint_pct;
  endfunction

endclass
