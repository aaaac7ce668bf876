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

  // Knobs
  int unsigned      faulty_pct    = 0;
  int               keep_eqd_max  = -1;  // eqd_max of the active bank to keep
  int unsigned      allocs_most   = ALLOCS_PER_PORT;
  int unsigned      onus_most     = ONUS_PER_PORT;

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

  constraint c_timing {
    cutoff inside {[3000 : FRAME_WORDS - GRANTS_PER_LIST - 6000]};
    solve_room inside {[6000 : FRAME_WORDS - GRANTS_PER_LIST - 3000]};
    deadline == cutoff + solve_room;
    deadline <= FRAME_WORDS - GRANTS_PER_LIST;
    cutoff dist {[3000 : 12000] :/ 2, [12001 : 28000] :/ 2, [28001 : 32624] :/ 1};
    solve_room dist {6000 :/ 1, [6001 : 9000] :/ 2, [9001 : 35624] :/ 2};
  }

  constraint c_sizes {
    eqd_max dist {0 :/ 1, [1 : 255] :/ 3, [256 : 4095] :/ 4, [4096 : 20000] :/ 2,
                  [20001 : 70000] :/ 1};
    min_grant dist {1 :/ 1, [2 : 16] :/ 3, [17 : 64] :/ 1};
    report_words inside {[1 : 8]};
    mgmt_words dist {0 :/ 1, [1 : 16] :/ 3};
    probe_words inside {[1 : 64]};
    wake_threshold dist {0 :/ 1, [1 : 4096] :/ 2, [4097 : 200000] :/ 1};
    burst_tolerance inside {[0 : 32]};
    ranging_timeout inside {[0 : 16]};
  }

  constraint c_polls {
    poll_log2 inside {[0 : 8]};
    assured_poll_log2 <= poll_log2;
    poll_slots dist {0 :/ 1, [1 : 8] :/ 2, [9 : 48] :/ 2};
    stale_frames inside {[1 : 32]};
  }

  constraint c_discovery {
    discovery_period dist {0 :/ 2, [1 : 4] :/ 1, [5 : 16] :/ 1};
    serial_size inside {[16 : 900]};
    ranging_size inside {[16 : 900]};
    serial_offset inside {[0 : FRAME_WORDS - 2000]};
    ranging_offset inside {[0 : FRAME_WORDS - 2000]};
  }

  constraint c_population {
    onus inside {[1 : onus_most]};
    onus dist {[1 : 8] :/ 2, [9 : 64] :/ 3, [65 : 128] :/ 1};
    allocs inside {[1 : allocs_most]};
    allocs >= fixed_windows + circuit_windows + lc_windows + 1;
    allocs dist {[1 : 32] :/ 2, [33 : 160] :/ 3, [161 : 512] :/ 1};
    fixed_windows dist {0 :/ 2, [1 : 8] :/ 3, [9 : 24] :/ 1};
    circuit_windows dist {0 :/ 3, [1 : 4] :/ 1};
    lc_windows dist {0 :/ 2, [1 : 6] :/ 3, [7 : 16] :/ 1};
    assured_pct inside {[0 : 60]};
    non_assured_pct inside {[0 : 100]};
    assured_pct + non_assured_pct <= 100;
    reporting_pct dist {100 :/ 2, [50 : 99] :/ 2, [0 : 49] :/ 1};
    silent_pct dist {0 :/ 2, [1 : 30] :/ 1};
    rogue_pct dist {0 :/ 3, [1 : 10] :/ 1};
    doze_pct dist {0 :/ 2, [1 : 20] :/ 1};
    sleep_pct dist {0 :/ 2, [1 : 20] :/ 1};
    off_pct dist {0 :/ 3, [1 : 10] :/ 1};
    unranged_pct dist {0 :/ 3, [1 : 10] :/ 1};
    adjacent_pct inside {[0 : 50]};
    load_most dist {0 :/ 1, [1 : 200] :/ 3, [201 : 3000] :/ 2};
  }

  constraint c_fault {
    fault inside {[0 : gdb_ref_commit::CODE_SLOTS]};
    (faulty_pct == 0) -> fault == 0;
    (faulty_pct == 100) -> fault != 0;
    (faulty_pct != 0 && faulty_pct != 100) -> fault dist {0 :/ (100 - faulty_pct),
                                                          [1 : 21] :/ faulty_pct};
  }

  constraint c_keep_eqd {(keep_eqd_max >= 0) -> eqd_max == keep_eqd_max;}

  function new(int unsigned port_index = 0);
    port    = port_index;
    rules = new();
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
        if ($urandom_range(1)) cfg.cutoff = 0;
        else cfg.deadline = WORD_W'(cfg.cutoff + $urandom_range(5999));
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
  // clears what an earlier one left in the shadow.
  function void apply(gdb_port_setup setup, gdb_onu_population population);
    int unsigned onus_written;
    int unsigned allocs_written;
    onus_written   = setup.onus_used > onus ? setup.onus_used : onus;
    allocs_written = setup.allocs_used > allocs ? setup.allocs_used : allocs;
    setup.shadow   = tables.copy();
    setup.shadow.cfg.serial_start  = '0;
    setup.shadow.cfg.ranging_start = '0;
    for (int unsigned o = 0; o < onus; o++) setup.live[o] = live[o];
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

  constraint c_traffic {
    change_pct dist {0 :/ 2, [1 : 20] :/ 3, [21 : 100] :/ 1};
    load_most dist {[0 : 100] :/ 2, [101 : 1500] :/ 2, [1501 : 6000] :/ 1};
    idle_pct inside {[0 : 100]};
    hint_pct inside {[0 : 100]};
    backpressure_pct dist {0 :/ 3, [1 : 40] :/ 1};
    stall_cycles dist {0 :/ 3, [1 : 200] :/ 1};
    report_gap_pct dist {0 :/ 3, [1 : 50] :/ 1};
    event_gap_pct dist {0 :/ 3, [1 : 50] :/ 1};
    loss_pct dist {0 :/ 4, [1 : 10] :/ 1};
    late_pct dist {0 :/ 4, [1 : 20] :/ 1};
    usage_pct dist {100 :/ 2, [0 : 99] :/ 1};
  }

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
    env.hints.hint_pct                   = hint_pct;
  endfunction

endclass
