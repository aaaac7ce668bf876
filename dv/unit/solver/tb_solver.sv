// =============================================================================
// tb_solver.sv : solver unit test against a reference model
// =============================================================================

// =============================================================================
// Port setup
// =============================================================================

class port_setup;

  gdb_pkg::port_cfg_t            cfg;
  gdb_pkg::profile_entry_t       profiles       [gdb_pkg::PROFILES_PER_PORT];
  gdb_pkg::window_entry_t        windows        [ gdb_pkg::WINDOWS_PER_PORT];
  gdb_pkg::onu_entry_t           onu_table      [    gdb_pkg::ONUS_PER_PORT];
  gdb_pkg::onu_live_t            onu_live       [    gdb_pkg::ONUS_PER_PORT];
  gdb_pkg::sla_entry_t           sla            [  gdb_pkg::ALLOCS_PER_PORT];
  int unsigned                   assured_tokens [  gdb_pkg::ALLOCS_PER_PORT];
  int unsigned                   peak_tokens    [  gdb_pkg::ALLOCS_PER_PORT];
  int unsigned                   estimate       [  gdb_pkg::ALLOCS_PER_PORT];
  int unsigned                   assured_allocs;
  bit                      [1:0] discovery_open;
  int unsigned                   count;
  gdb_pkg::walk_entry_t          walk           [                         $];
  // The phase entry of the solved frame reads as uncorrectable
  bit                            phase_bad;

  function new();
    clear();
  endfunction

  function void clear();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.min_grant = 16'd4;
    cfg.report_words = 8'd2;
    cfg.probe_words = 16'd6;
    cfg.mgmt_words = 8'd3;
    cfg.poll_slots = 8'd4;
    foreach (profiles[i]) profiles[i] = '0;
    foreach (windows[i]) windows[i] = '0;
    foreach (onu_table[i]) begin
      onu_table[i] = '0;
      onu_table[i].enable = 1'b1;
      onu_live[i] = '0;
      onu_live[i].ranged = 1'b1;
      onu_live[i].power = gdb_pkg::POWER_ACTIVE;
    end
    foreach (sla[i]) begin
      sla[i] = '0;
      assured_tokens[i] = 0;
      peak_tokens[i] = 0;
      estimate[i] = 0;
    end
    assured_allocs = 0;
    discovery_open = 2'b00;
    count = 0;
    phase_bad = 0;
    walk.delete();
  endfunction

  // Appends one allocation to the walk. ONUs must be added in walk order.
  function void add(int onu, int alloc, int unsigned demand, int unsigned rate = 0,
                    int unsigned assured = 0, int unsigned peak = 0, int tier = 0, int weight = 1,
                    bit reporting = 1, bit poll = 0);
    gdb_pkg::walk_entry_t entry;
    entry = '0;
    entry.alloc = 9'(alloc);
    entry.onu = 7'(onu);
    entry.demand = 24'(demand);
    entry.poll = poll;
    entry.last = 1'b1;
    entry.onu_last = 1'b1;
    entry.onu_first = (walk.size() == 0) || (walk[walk.size()-1].onu != 7'(onu));
    if (walk.size() > 0) begin
      walk[walk.size()-1].last = 1'b0;
      if (!entry.onu_first) walk[walk.size()-1].onu_last = 1'b0;
    end
    walk.push_back(entry);
    sla[alloc].enable = 1'b1;
    sla[alloc].onu = 7'(onu);
    sla[alloc].reporting = reporting;
    sla[alloc].tier = 2'(tier);
    sla[alloc].weight = 8'(weight);
    sla[alloc].assured_rate = 16'(rate);
    assured_tokens[alloc] = assured;
    peak_tokens[alloc] = peak;
    if (!reporting) estimate[alloc] = demand * 16;
  endfunction

  // One reserved window at the frame start that leaves a free capacity of
  // exactly free words
  function void set_free(int unsigned free);
    int unsigned unit;
    unit = max_overhead() + cfg.mgmt_words + cfg.min_grant - 1;
    windows[0] = '0;
    windows[0].enable = 1'b1;
    windows[0].start = 16'd0;
    windows[0].size = 16'(gdb_pkg::FRAME_WORDS - free - unit);
  endfunction

  // Phase entry of frame n as a passed commit leaves it (section 6.10)
  function void phase_entry(int unsigned n, output longint free, output int unsigned slots);
    int unsigned unit, period, phase, windows, runs, previous_end;
    longint reserved;
    bit any_reserved;
    unit   = max_overhead() + cfg.mgmt_words + cfg.min_grant - 1;
    period = 0;
    foreach (this.windows[i]) begin
      if (this.windows[i].enable && this.windows[i].period_log2 > period)
        period = this.windows[i].period_log2;
    end
    phase = n % (1 << period);
    windows = 0;
    runs = 0;
    reserved = 0;
    any_reserved = 0;
    previous_end = 0;
    foreach (this.windows[i]) begin
      if (!this.windows[i].enable) continue;
      windows++;
      if ((phase % (1 << this.windows[i].period_log2)) != this.windows[i].phase) continue;
      reserved += this.windows[i].size;
      if (!any_reserved || (this.windows[i].start != previous_end)) runs++;
      previous_end = this.windows[i].start + this.windows[i].size;
      any_reserved = 1;
    end
    free  = longint'(gdb_pkg::FRAME_WORDS) - reserved - longint'(runs) * unit;
    slots = windows + runs;
  endfunction

  function int unsigned max_overhead();
    int unsigned best;
    best = 0;
    foreach (profiles[i]) begin
      if (gdb_pkg::profile_overhead(profiles[i]) > best)
        best = gdb_pkg::profile_overhead(profiles[i]);
    end
    return best;
  endfunction

endclass

// =============================================================================
// Expected outcome of one solve
// =============================================================================

class solve_result;
  gdb_pkg::walk_decision_t decisions  [$];
  gdb_pkg::grant_record_t  records    [$];
  gdb_pkg::writeback_t     writebacks [$];
  gdb_pkg::debit_t         debits     [$];
  bit                      rotated;
  bit                      left_out;
  int unsigned             left_onu;
  int unsigned             left_alloc;
  longint                  free_words;
  bit                      all_whole;
endclass

// =============================================================================
// Reference model of the solve
// =============================================================================

class solver_model;

  // Paths taken, counted over the run so the log shows what was exercised
  static int unsigned seen_catchup_partial;
  static int unsigned seen_na_level;
  static int unsigned seen_be_level;
  static int unsigned seen_left_out;
  static int unsigned seen_whole_left_out;
  static int unsigned seen_poll;
  static int unsigned seen_fill_charge;
  static int unsigned seen_fill_pass_over;
  static int unsigned seen_handback;
  static int unsigned seen_mismatch;
  static int unsigned seen_ineligible;

  typedef struct {
    int unsigned alloc;
    int unsigned onu;
    int unsigned charge;
    bit          mgmt;
    bit          reporting;
    bit          poll_mark;
    bit          poll_grant;
    int          tier;
    int unsigned weight;
    int unsigned base;
    int unsigned catchup;
    int unsigned extra;
    int unsigned share;
    int unsigned granted;
  } work_t;

  static function int unsigned umin(longint unsigned a, longint unsigned b);
    return (a < b) ? int'(a) : int'(b);
  endfunction

  static function int msb(int unsigned value);
    int position;
    position = 0;
    for (int i = 0; i < 32; i++) if (value[i]) position = i;
    return position;
  endfunction

  static function int bucket(int unsigned x, int unsigned w);
    int px, pw, ax, aw;
    px = msb(x);
    pw = msb(w);
    ax = (px > 0) ? int'(x[px-1]) : 0;
    aw = (pw > 0) ? int'(w[pw-1]) : 0;
    return 2 * (px - pw) + ax - aw + 15;
  endfunction

  static function longint unsigned bucket_value(int b);
    if (b == 0) return 0;
    if (b == 1) return 1;
    if (b == 3) return 2;
    if (b % 2 == 0) return longint'(1) << (b / 2);
    return longint'(5) << ((b - 5) / 2);
  endfunction

  static function bit eligible(port_setup s, int onu, int unsigned n);
    gdb_pkg::onu_entry_t e;
    gdb_pkg::onu_live_t l;
    bit wake;
    e = s.onu_table[onu];
    l = s.onu_live[onu];
    wake = ((n % (1 << e.wake_log2)) == e.wake_phase);
    return e.enable && l.ranged && (l.power != gdb_pkg::POWER_OFF)
        && ((l.power == gdb_pkg::POWER_ACTIVE) || l.awake || wake);
  endfunction

  static function solve_result compute(port_setup s);
    solve_result result;
    work_t work[$];
    int unsigned n, tag;
    longint free_words, reserved, pool, leftover, catchup_left;
    int unsigned windows, splits, opened, unit, extra_limit, previous_end;
    bit any_reserved;
    int unsigned polls, extra_count;
    longint guaranteed, charges;
    int current_onu;
    bit onu_work;
    int unsigned onu_charge;
    longint catchup_sum, na_demand, be_demand, na_weight, be_weight;
    bit catchup_whole;
    int na_mode, be_mode;  // 0 none, 1 whole, 2 level
    longint unsigned level;
    longint share_sum, handback;
    bit granted_onu[int];
    bit charged_onu[int];

    result = new();
    n = (s.count + 1) % 65536;
    tag = n % 16;

    // Free capacity and extra-only entries
    unit = s.max_overhead() + s.cfg.mgmt_words + s.cfg.min_grant - 1;
    reserved = 0;
    windows = 0;
    splits = 0;
    any_reserved = 0;
    previous_end = 0;
    foreach (s.windows[i]) begin
      if (!s.windows[i].enable) continue;
      windows++;
      if ((n % (1 << s.windows[i].period_log2)) != s.windows[i].phase) continue;
      reserved += s.windows[i].size;
      if (!any_reserved || (s.windows[i].start != previous_end)) splits++;
      previous_end = s.windows[i].start + s.windows[i].size;
      any_reserved = 1;
    end
    opened = s.discovery_open[0] + s.discovery_open[1];
    free_words = longint'(gdb_pkg::FRAME_WORDS) - reserved
        - (s.discovery_open[0] ? s.cfg.serial_size : 0)
        - (s.discovery_open[1] ? s.cfg.ranging_size : 0) - longint'(splits + opened) * unit;
    // An uncorrectable phase entry counts as F0 = 0 and WS = GRANTS_PER_LIST
    if (s.phase_bad) begin
      free_words = -(s.discovery_open[0] ? longint'(s.cfg.serial_size) : 0)
          - (s.discovery_open[1] ? longint'(s.cfg.ranging_size) : 0) - longint'(opened) * unit;
    end
    result.free_words = free_words;
    begin
      longint limit;
      // S counts each open discovery window as a split point, D once more
      limit = longint'(gdb_pkg::GRANTS_PER_LIST) - windows - (splits + opened) - opened
          - s.assured_allocs - s.cfg.poll_slots;
      if (s.phase_bad) limit = -longint'(opened) - s.assured_allocs - s.cfg.poll_slots;
      extra_limit = (limit < 0) ? 0 : int'(limit);
    end

    // Gather
    polls = 0;
    extra_count = 0;
    guaranteed = 0;
    charges = 0;
    catchup_sum = 0;
    na_demand = 0;
    be_demand = 0;
    na_weight = 0;
    be_weight = 0;
    onu_work = 0;
    result.left_out = 0;
    result.rotated = 1;
    foreach (s.walk[i]) begin
      gdb_pkg::walk_entry_t entry;
      gdb_pkg::sla_entry_t sla;
      gdb_pkg::walk_decision_t decision;
      int unsigned d, dm, ta, a, c, x, w, pg, demand_at;
      bit elig, mismatch, poll_served, needs, extra_only, admit;
      work_t item;

      entry = s.walk[i];
      sla = s.sla[entry.alloc];
      elig = eligible(s, entry.onu, n);
      onu_charge = gdb_pkg::profile_overhead(s.profiles[s.onu_table[entry.onu].profile]) +
          (s.onu_live[entry.onu].mgmt_req ? s.cfg.mgmt_words : 0);
      mismatch = !sla.enable || (sla.onu != entry.onu);
      d = sla.reporting ? umin(entry.demand, 65535) : umin(s.estimate[entry.alloc] / 16, 65535);
      dm = ((d > 0) && (d < s.cfg.min_grant)) ? s.cfg.min_grant : d;

      decision = '0;
      decision.alloc = entry.alloc;
      decision.unlink = mismatch || ((d == 0) && !entry.poll);
      decision.clear = mismatch;
      result.decisions.push_back(decision);

      a = 0;
      c = 0;
      x = 0;
      poll_served = 0;
      pg = sla.reporting ? s.cfg.report_words : s.cfg.probe_words;
      w = (sla.weight == 0) ? 1 : sla.weight;
      if (!mismatch && elig) begin
        ta = (sla.assured_rate > 0) ? s.assured_tokens[entry.alloc] : 0;
        demand_at = umin(dm, ta);
        a = umin(demand_at, sla.assured_rate);
        c = demand_at - a;
        if ((sla.tier == 1) || (sla.tier == 2)) begin
          x = (umin(dm, s.peak_tokens[entry.alloc]) > demand_at) ?
              umin(dm, s.peak_tokens[entry.alloc]) - demand_at : 0;
        end
        if (entry.poll && (dm == 0) && (pg != 0) && (polls < s.cfg.poll_slots)) begin
          poll_served = 1;
          polls++;
        end
      end

      needs = poll_served || (a + c + x > 0);
      extra_only = needs && !poll_served && (sla.assured_rate == 0);
      admit = needs && (!extra_only || (extra_count < extra_limit));
      if (mismatch) seen_mismatch++;
      if (!elig) seen_ineligible++;
      if (poll_served) seen_poll++;
      if (needs && !admit && !result.left_out) begin
        seen_left_out++;
        result.left_out   = 1;
        result.left_onu   = entry.onu;
        result.left_alloc = entry.alloc;
      end
      if (admit) begin
        if (extra_only) extra_count++;
        item.alloc = entry.alloc;
        item.onu = entry.onu;
        item.charge = onu_charge;
        item.mgmt = s.onu_live[entry.onu].mgmt_req;
        item.reporting = sla.reporting;
        item.poll_mark = entry.poll;
        item.poll_grant = poll_served;
        item.tier = sla.tier;
        item.weight = w;
        item.base = poll_served ? pg : a;
        item.catchup = c;
        item.extra = x;
        item.share = 0;
        item.granted = 0;
        work.push_back(item);
        guaranteed += item.base;
        catchup_sum += c;
        if (x > 0 && sla.tier == 1) begin
          na_demand += x;
          na_weight += w;
        end
        if (x > 0 && sla.tier == 2) begin
          be_demand += x;
          be_weight += w;
        end
        onu_work = 1;
      end
      if (entry.onu_last) begin
        if (onu_work) charges += onu_charge;
        onu_work = 0;
      end
    end

    // Level
    pool = free_words - guaranteed - charges;
    catchup_whole = (catchup_sum <= pool);
    if (!catchup_whole) seen_catchup_partial++;
    na_mode = 0;
    be_mode = 0;
    level = 0;
    result.all_whole = 0;
    if (catchup_whole) begin
      longint q1, q2, q;
      int tier;
      q1   = pool - catchup_sum;
      tier = 0;
      if (na_demand <= q1) begin
        na_mode = 1;
        q2 = q1 - na_demand;
        if (be_demand <= q2) begin
          be_mode = 1;
          result.all_whole = 1;
        end else begin
          be_mode = 2;
          seen_be_level++;
          tier = 2;
          q = q2;
        end
      end else begin
        na_mode = 2;
        seen_na_level++;
        tier = 1;
        q = q1;
      end
      if (tier != 0) begin
        longint unsigned dh[47], wh[47];
        longint unsigned below, wfrom, best_below, best_from, total_weight;
        foreach (dh[b]) begin
          dh[b] = 0;
          wh[b] = 0;
        end
        total_weight = 0;
        foreach (work[i]) begin
          if (work[i].tier == tier && work[i].extra > 0) begin
            dh[bucket(work[i].extra, work[i].weight)] += work[i].extra;
            wh[bucket(work[i].extra, work[i].weight)] += work[i].weight;
            total_weight += work[i].weight;
          end
        end
        below = 0;
        wfrom = total_weight;
        best_below = 0;
        best_from = total_weight;
        for (int b = 0; b < 47; b++) begin
          if (256 * below + bucket_value(b) * wfrom <= 256 * longint'(q)) begin
            best_below = below;
            best_from  = wfrom;
          end
          below += dh[b];
          wfrom -= wh[b];
        end
        level = (256 * (longint'(q) - best_below)) / best_from;
      end
    end

    // Count
    share_sum = 0;
    handback = 0;
    catchup_left = (pool > 0) ? pool : 0;
    foreach (work[i]) begin
      int unsigned catchup_part, tier_part, mode;
      if (catchup_whole) catchup_part = work[i].catchup;
      else begin
        catchup_part = umin(work[i].catchup, catchup_left);
        catchup_left -= catchup_part;
      end
      mode = (work[i].tier == 1) ? na_mode : (work[i].tier == 2) ? be_mode : 0;
      tier_part = (mode == 1) ?
          work[i].extra : (mode == 2) ? umin(work[i].extra, (work[i].weight * level) / 256) : 0;
      work[i].share = catchup_part + tier_part;
      share_sum += work[i].share;
      if (work[i].base + work[i].share > 0) granted_onu[work[i].onu] = 1;
    end
    foreach (work[i]) begin
      add_handback(work, i, granted_onu, handback);
    end
    leftover = pool - share_sum + handback;

    // Grant
    foreach (work[i]) begin
      int unsigned base_grant, room, fill, minimum;
      base_grant = work[i].base + work[i].share;
      room = work[i].poll_grant ? 0 : work[i].catchup + work[i].extra - work[i].share;
      minimum = (s.cfg.min_grant == 0) ? 1 : s.cfg.min_grant;
      fill = 0;
      if (leftover > 0 && room > 0) begin
        if (granted_onu.exists(work[i].onu) || charged_onu.exists(work[i].onu)) begin
          fill = umin(leftover, room);
          leftover -= fill;
        end else if (leftover - longint'(work[i].charge) >= longint'(minimum)) begin
          leftover -= work[i].charge;
          seen_fill_charge++;
          charged_onu[work[i].onu] = 1;
          fill = umin(leftover, room);
          leftover -= fill;
        end else begin
          seen_fill_pass_over++;
        end
      end
      work[i].granted = base_grant + fill;
    end

    // Records
    begin
      int last_record;
      last_record = -1;
      foreach (work[i]) begin
        gdb_pkg::grant_record_t record;
        if (work[i].granted == 0) continue;
        record = '0;
        record.alloc = 9'(work[i].alloc);
        record.onu = 7'(work[i].onu);
        record.words = 16'(work[i].granted);
        record.report = work[i].reporting;
        record.onu_first = (last_record < 0) || (work[last_record].onu != work[i].onu);
        record.mgmt = record.onu_first && work[i].mgmt;
        if (result.records.size() > 0) begin
          result.records[result.records.size()-1].onu_last = record.onu_first;
        end
        result.records.push_back(record);
        last_record = i;
      end
      if (result.records.size() == 0) begin
        gdb_pkg::grant_record_t record;
        record = '0;
        record.last = 1'b1;
        result.records.push_back(record);
      end else begin
        result.records[result.records.size()-1].onu_last = 1'b1;
        result.records[result.records.size()-1].last = 1'b1;
      end
    end

    // Write-back
    foreach (work[i]) begin
      gdb_pkg::writeback_t wb;
      gdb_pkg::debit_t debit;
      wb = '0;
      wb.alloc = 9'(work[i].alloc);
      wb.words = 16'(work[i].granted);
      wb.poll_done = work[i].poll_mark && (work[i].granted > 0);
      wb.tag = 4'(tag);
      result.writebacks.push_back(wb);
      debit = '0;
      debit.alloc = 9'(work[i].alloc);
      if (!work[i].poll_grant) begin
        debit.assured_words = 20'(umin(work[i].granted, work[i].base + work[i].catchup));
        debit.peak_words = 20'(work[i].granted);
      end
      result.debits.push_back(debit);
    end
    // Entries left out for the X limit before a Level that skips Count
    if (result.all_whole && result.left_out) seen_whole_left_out++;
    return result;
  endfunction

  // A sharing ONU without a grant hands its charge back, counted once at the
  // ONU's last work entry
  static function void add_handback(ref work_t work[$], input int i, ref bit granted_onu[int],
                                    ref longint handback);
    bit last_of_onu;
    last_of_onu = (i == work.size() - 1) || (work[i+1].onu != work[i].onu);
    if (last_of_onu && !granted_onu.exists(work[i].onu)) begin
      handback += work[i].charge;
      seen_handback++;
    end
  endfunction

endclass

// =============================================================================
// Testbench
// =============================================================================

module tb_solver;

  import gdb_pkg::*;

  localparam int unsigned P = NUM_PORTS;
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                enable_r;
  logic                                                active;
  frame_status_t  [      P-1:0]                        frame_status;
  port_cfg_t      [      P-1:0]                        port_cfg;
  profile_entry_t [      P-1:0][PROFILES_PER_PORT-1:0] profiles;
  logic           [      P-1:0][            ALLOC_W:0] assured_allocs;
  logic                                                phase_read_valid;
  logic           [ PORT_W-1:0]                        phase_read_port;
  logic           [PHASE_W-1:0]                        phase_read_frame;
  logic           [ WORD_W-1:0]                        phase_read_free;
  logic           [        7:0]                        phase_read_slots;
  logic           [      P-1:0]                        settled;
  logic           [      P-1:0]                        cut_applied;
  logic                                                onu_read_valid;
  logic           [ PORT_W-1:0]                        onu_read_port;
  logic           [  ONU_W-1:0]                        onu_read_index;
  onu_entry_t                                          onu_entry;
  onu_live_t                                           onu_live;
  logic           [      P-1:0][                  1:0] discovery_open;
  logic                                                walk_start;
  logic           [ PORT_W-1:0]                        walk_port;
  logic                                                walk_valid;
  walk_entry_t                                         walk_entry;
  logic                                                walk_empty;
  logic                                                decision_valid;
  walk_decision_t                                      decision;
  logic                                                writeback_valid;
  logic                                                writeback_ready;
  writeback_t                                          writeback;
  logic           [ PORT_W-1:0]                        writeback_port;
  logic                                                rotate_valid;
  logic                                                rotate_ready;
  logic           [ PORT_W-1:0]                        rotate_port;
  logic                                                rotate_left_out;
  logic           [  ONU_W-1:0]                        rotate_onu;
  logic           [ALLOC_W-1:0]                        rotate_alloc;
  logic                                                entitle_valid;
  logic           [ PORT_W-1:0]                        entitle_port;
  logic           [ALLOC_W-1:0]                        entitle_alloc;
  entitlement_t                                        entitlement;
  logic                                                debit_valid;
  logic                                                debit_ready;
  debit_t                                              debit;
  logic           [ PORT_W-1:0]                        debit_port;
  logic                                                estimate_valid;
  logic           [ PORT_W-1:0]                        estimate_port;
  logic           [ALLOC_W-1:0]                        estimate_alloc;
  logic           [  OCC_W-1:0]                        estimate;
  logic                                                record_valid;
  logic                                                record_ready;
  grant_record_t                                       record;
  logic           [ PORT_W-1:0]                        record_port;
  logic                                                list_done;
  logic           [ PORT_W-1:0]                        list_done_port;
  logic           [      P-1:0]                        abandon;
  logic           [      P-1:0]                        busy;
  logic           [      P-1:0]                        solve_busy;
  logic           [      P-1:0]                        gather_busy;
  logic           [      P-1:0]                        done;
  logic                                                phase_read_bad;
  logic                                                onu_read_bad;
  logic                                                entitle_bad;
  logic                                                scrub_slot;
  logic                                                scrub_start;
  logic                                                estimate_used;
  logic                                                inject_valid;
  logic           [        6:0]                        inject_instance;
  logic           [       11:0]                        inject_word;
  logic           [        1:0]                        inject_lane;
  logic           [        6:0]                        inject_first;
  logic           [        6:0]                        inject_second;
  logic                                                inject_two;
  logic                                                inject_done;
  logic           [        4:0]                        ecc_corrected;
  logic           [        4:0]                        ecc_uncorrectable;
  logic                                                ecc_first_valid;
  logic           [        6:0]                        ecc_first_instance;
  logic           [       11:0]                        ecc_first_word;
  logic           [        1:0]                        ecc_first_lane;
  logic           [        4:0]                        scrub_writes;

  // Slot starts as the power coordinator sends them, every fourth cycle
  // while slots follow each other
  logic           [        1:0]                        slot_cycle;

  always @(posedge clk) begin
    slot_cycle <= scrub_slot ? slot_cycle + 1'b1 : 2'd0;
  end

  assign scrub_start = scrub_slot && (slot_cycle == 2'd0);

  gdb_solver u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_enable            (enable_r || scrub_slot),
      .o_active            (active),
      .i_frame_status      (frame_status),
      .i_port_cfg          (port_cfg),
      .i_profiles          (profiles),
      .i_assured_allocs    (assured_allocs),
      .o_phase_read_valid  (phase_read_valid),
      .o_phase_read_port   (phase_read_port),
      .o_phase_read_frame  (phase_read_frame),
      .i_phase_read_free   (phase_read_free),
      .i_phase_read_slots  (phase_read_slots),
      .i_phase_read_bad    (phase_read_bad),
      .o_onu_read_valid    (onu_read_valid),
      .o_onu_read_port     (onu_read_port),
      .o_onu_read_index    (onu_read_index),
      .i_onu_entry         (onu_entry),
      .i_onu_read_bad      (onu_read_bad),
      .i_onu_live          (onu_live),
      .i_discovery_open    (discovery_open),
      .o_walk_start        (walk_start),
      .o_walk_start_port   (walk_port),
      .i_walk_valid        (walk_valid),
      .i_walk_entry        (walk_entry),
      .i_walk_empty        (walk_empty),
      .i_cut_applied       (cut_applied),
      .o_decision_valid    (decision_valid),
      .o_decision          (decision),
      .o_writeback_valid   (writeback_valid),
      .i_writeback_ready   (writeback_ready),
      .o_writeback         (writeback),
      .o_writeback_port    (writeback_port),
      .o_rotation_valid    (rotate_valid),
      .i_rotation_ready    (rotate_ready),
      .o_rotation_port     (rotate_port),
      .o_rotation_left_out (rotate_left_out),
      .o_rotation_onu      (rotate_onu),
      .o_rotation_alloc    (rotate_alloc),
      .o_entitle_valid     (entitle_valid),
      .o_entitle_port      (entitle_port),
      .o_entitle_alloc     (entitle_alloc),
      .i_entitlement       (entitlement),
      .i_entitle_bad       (entitle_bad),
      .o_debit_valid       (debit_valid),
      .i_debit_ready       (debit_ready),
      .o_debit             (debit),
      .o_debit_port        (debit_port),
      .o_estimate_valid    (estimate_valid),
      .o_estimate_port     (estimate_port),
      .o_estimate_alloc    (estimate_alloc),
      .i_estimate          (estimate),
      .o_estimate_used     (estimate_used),
      .i_settled           (settled),
      .o_record_valid      (record_valid),
      .i_record_ready      (record_ready),
      .o_record            (record),
      .o_record_port       (record_port),
      .i_list_done         (list_done),
      .i_list_done_port    (list_done_port),
      .i_abandon           (abandon),
      .o_busy              (busy),
      .o_solve_busy        (solve_busy),
      .o_gather_busy       (gather_busy),
      .o_done              (done),
      .i_scrub_slot        (scrub_slot),
      .i_scrub_start       (scrub_start),
      .i_inject_valid      (inject_valid),
      .i_inject_instance   (inject_instance),
      .i_inject_word       (inject_word),
      .i_inject_lane       (inject_lane),
      .i_inject_first      (inject_first),
      .i_inject_second     (inject_second),
      .i_inject_two        (inject_two),
      .o_inject_done       (inject_done),
      .o_ecc_corrected     (ecc_corrected),
      .o_ecc_uncorrectable (ecc_uncorrectable),
      .o_ecc_first_valid   (ecc_first_valid),
      .o_ecc_first_instance(ecc_first_instance),
      .o_ecc_first_word    (ecc_first_word),
      .o_ecc_first_lane    (ecc_first_lane),
      .o_scrub_writes      (scrub_writes)
  );

  // ===========================================================================
  // Peer models
  // ===========================================================================

  int unsigned            walk_log         [$];
  int unsigned            entry_cycles     [$];
  walk_decision_t         got_decisions    [P] [              $];
  grant_record_t          got_records      [P] [              $];
  writeback_t             got_writebacks   [P] [              $];
  debit_t                 got_debits       [P] [              $];
  int unsigned            got_rotations    [P];
  logic                   got_left_out     [P];
  int unsigned            got_left_onu     [P];
  int unsigned            got_left_alloc   [P];
  int unsigned            last_record_cycle[P];
  int unsigned            done_cycle       [P];
  int unsigned            timing_errors;
  int unsigned            walk_port_r;
  logic           [P-1:0] cutoff_now;
  logic           [P-1:0] in_sync;

  port_setup              setup            [P];
  bit                     bad_phase        [P];
  bit                     bad_onu          [P] [  ONUS_PER_PORT];
  bit                     bad_sla          [P] [ALLOCS_PER_PORT];
  int unsigned            cycle;
  int unsigned            ready_percent;
  int unsigned            list_delay_max;
  int unsigned            walk_gap_percent;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Power coordinator: enable follows activity by one cycle, and is high in
  // every cycle of a scrub slot
  logic enable_override;

  always_ff @(posedge clk) begin
    if (!rst_n) enable_r <= 1'b0;
    else enable_r <= active || enable_override;
  end

  int unsigned phase_errors;
  int unsigned settle_errors;

  initial begin
    phase_errors  = 0;
    settle_errors = 0;
  end

  // Tables with one cycle of read latency. A phase entry outside 16 bits
  // means the setup is one that no commit would pass.
  always @(posedge clk) begin
    if (phase_read_valid) begin
      longint      free;
      int unsigned slots;
      setup[phase_read_port].phase_entry(int'(phase_read_frame), free, slots);
      if ((free < 0) || (free > FRAME_WORDS)) begin
        $error("tb_solver: port %0d phase entry %0d outside the frame", phase_read_port, free);
        phase_errors++;
      end
      phase_read_free  <= WORD_W'(free);
      phase_read_slots <= 8'(slots);
      phase_read_bad   <= 1'b0;
      // A bad entry comes with stored bits that no reader may use
      if (bad_phase[phase_read_port]) begin
        phase_read_free  <= WORD_W'($urandom);
        phase_read_slots <= 8'($urandom);
        phase_read_bad   <= 1'b1;
      end
      if (phase_read_frame != PHASE_W'(setup[phase_read_port].count + 1)) phase_errors++;
    end else begin
      phase_read_free  <= 'x;
      phase_read_slots <= 'x;
      phase_read_bad   <= 1'b0;
    end
    if (onu_read_valid) begin
      onu_entry    <= setup[onu_read_port].onu_table[onu_read_index];
      onu_live     <= setup[onu_read_port].onu_live[onu_read_index];
      onu_read_bad <= bad_onu[onu_read_port][onu_read_index];
      if (bad_onu[onu_read_port][onu_read_index]) onu_entry <= onu_entry_t'($urandom);
    end else begin
      onu_entry    <= 'x;
      onu_live     <= 'x;
      onu_read_bad <= 1'b0;
    end
    if (estimate_valid) estimate <= 24'(setup[estimate_port].estimate[estimate_alloc]);
    else estimate <= 'x;
  end

  logic [P-1:0][SFC_W-1:0] frame_count;

  // Settings seen by the solver, copied from the setups before each cutoff
  function automatic void apply_setups();
    for (int p = 0; p < P; p++) begin
      port_cfg[p] = setup[p].cfg;
      for (int i = 0; i < PROFILES_PER_PORT; i++) profiles[p][i] = setup[p].profiles[i];
      assured_allocs[p] = 10'(setup[p].assured_allocs);
      discovery_open[p] = setup[p].discovery_open;
      frame_count[p] = 16'(setup[p].count);
    end
  endfunction

  // Traffic monitor, settled a random number of cycles after each cutoff
  // until the Gather phase has read its last estimate
  int unsigned settle_left[P];
  int unsigned settle_max;

  always_ff @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (!rst_n) settle_left[p] <= 0;
      else if (cutoff_now[p] && !busy[p]) settle_left[p] <= $urandom % (settle_max + 1);
      else if (settle_left[p] != 0) settle_left[p] <= settle_left[p] - 1;
    end
  end

  always_comb begin
    for (int p = 0; p < P; p++) begin
      settled[p] = gather_busy[p] && !(cutoff_now[p] && !busy[p]) && (settle_left[p] == 0);
    end
  end

  always @(posedge clk) begin
    if (rst_n && estimate_valid && !settled[estimate_port]) begin
      $error("tb_solver: estimate of port %0d read before the monitor settled", estimate_port);
      settle_errors++;
    end
  end

  // Report ingress, frozen from the cycle after each cutoff until busy
  // falls, with the words before the cutoff applied a random number of
  // cycles into the freeze. A directed test holds the level low.
  int unsigned         cut_left        [P];
  int unsigned         cut_max;
  logic        [P-1:0] cut_frozen_r;
  logic        [P-1:0] cut_hold;
  int unsigned         cut_errors;
  int unsigned         cut_wait_cycles;

  initial begin
    cut_errors      = 0;
    cut_wait_cycles = 0;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (!rst_n) begin
        cut_frozen_r[p] <= 1'b0;
        cut_left[p]     <= 0;
      end else if (u_dut.cutoff[p]) begin
        cut_frozen_r[p] <= 1'b1;
        cut_left[p]     <= $urandom % (cut_max + 1);
      end else begin
        if (!busy[p]) cut_frozen_r[p] <= 1'b0;
        if (cut_left[p] != 0) cut_left[p] <= cut_left[p] - 1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < P; p++) begin
      cut_applied[p] = cut_frozen_r[p] && (cut_left[p] == 0) && !cut_hold[p];
    end
  end

  // Every start needs the level, and cycles in which nothing else held the
  // head port back are counted
  always @(posedge clk) begin
    if (rst_n && walk_start && !cut_applied[walk_port]) begin
      $error("tb_solver: solve of port %0d started before its cut was applied", walk_port);
      cut_errors++;
    end
    if (rst_n && (u_dut.state_r == u_dut.SOLVE_IDLE) && u_dut.head_valid
        && u_dut.capacity_ready[u_dut.head_port] && settled[u_dut.head_port]
        && !u_dut.abandon_queued[u_dut.head_port] && !cut_applied[u_dut.head_port]) begin
      cut_wait_cycles++;
    end
  end

  // The solver takes a lookup's estimate for a readable, enabled SLA entry
  // that does not report and names the walked ONU, and tells the monitor
  // so 4 cycles after the lookup
  logic [3:0] estimate_use_delay;
  int unsigned estimate_use_errors;
  int unsigned estimate_unused;

  initial begin
    estimate_use_errors = 0;
    estimate_unused     = 0;
  end

  always @(posedge clk) begin
    sla_entry_t sla;
    if (!rst_n) begin
      estimate_use_delay <= '0;
    end else begin
      sla = setup[estimate_port].sla[estimate_alloc];
      estimate_use_delay <= {
        estimate_use_delay[2:0],
        estimate_valid && !bad_sla[estimate_port][estimate_alloc] && sla.enable && !sla.reporting
            && (sla.onu == u_dut.u_gather.s1_entry_r.onu)
      };
      if (estimate_used !== estimate_use_delay[3]) begin
        $error("tb_solver: estimate use %b, expected %b", estimate_used, estimate_use_delay[3]);
        estimate_use_errors++;
      end
      estimate_unused += estimate_valid && !(!bad_sla[estimate_port][estimate_alloc]
                                             && sla.enable && !sla.reporting);
    end
  end

  // Grant passes with and without their Count pass
  int unsigned grant_passes;
  int unsigned grant_alone;

  initial begin
    grant_passes = 0;
    grant_alone  = 0;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.grant_start) begin
      grant_passes <= grant_passes + 1;
      if (!u_dut.u_grant.o_busy) grant_alone <= grant_alone + 1;
    end
  end

  // Credit engine lookup, answer 3 cycles after the request
  logic               lookup_valid_r[3];
  logic [ PORT_W-1:0] lookup_port_r [2];
  logic [ALLOC_W-1:0] lookup_alloc_r[2];

  always_ff @(posedge clk) begin
    lookup_valid_r[0] <= entitle_valid;
    lookup_valid_r[1] <= lookup_valid_r[0];
    lookup_valid_r[2] <= lookup_valid_r[1];
    lookup_port_r[0]  <= entitle_port;
    lookup_alloc_r[0] <= entitle_alloc;
    lookup_port_r[1]  <= lookup_port_r[0];
    lookup_alloc_r[1] <= lookup_alloc_r[0];
    if (lookup_valid_r[1]) begin
      entitlement.sla <= setup[lookup_port_r[1]].sla[lookup_alloc_r[1]];
      entitlement.assured_tokens <= 20'(setup[lookup_port_r[1]].assured_tokens[lookup_alloc_r[1]]);
      entitlement.peak_tokens <= 20'(setup[lookup_port_r[1]].peak_tokens[lookup_alloc_r[1]]);
      entitle_bad <= bad_sla[lookup_port_r[1]][lookup_alloc_r[1]];
      if (bad_sla[lookup_port_r[1]][lookup_alloc_r[1]]) begin
        entitlement.sla <= {$urandom, $urandom, $urandom, $urandom, $urandom};
      end
    end else begin
      entitlement <= 'x;
      entitle_bad <= 1'b0;
    end
  end

  // Ingress walk, first entry 2 cycles after the start pulse
  int walk_phase;
  int walk_index;
  int walk_from;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_phase = 0;
      walk_index = 0;
      walk_valid <= 1'b0;
      walk_empty <= 1'b0;
    end else begin
      walk_valid <= 1'b0;
      walk_empty <= 1'b0;
      case (walk_phase)
        0: begin
          if (walk_start) begin
            walk_from = walk_port;
            walk_log.push_back(walk_from);
            walk_phase = 1;
          end
        end
        default: begin
          if (setup[walk_from].walk.size() == 0) begin
            walk_empty <= 1'b1;
            walk_phase = 0;
          end else if ((walk_phase == 1) || (($urandom % 100) >= walk_gap_percent)) begin
            walk_valid <= 1'b1;
            walk_entry <= setup[walk_from].walk[walk_index];
            walk_index = walk_index + 1;
            walk_phase = (walk_index == setup[walk_from].walk.size()) ? 0 : 2;
          end
          if (walk_phase == 0) walk_index = 0;
        end
      endcase
    end
  end

  // Stream sinks with random ready
  always_ff @(posedge clk) begin
    writeback_ready <= ($urandom % 100) < ready_percent;
    debit_ready     <= ($urandom % 100) < ready_percent;
    rotate_ready    <= ($urandom % 100) < ready_percent;
    record_ready    <= ($urandom % 100) < ready_percent;
  end

  // Placer: list complete some cycles after the last record, unless the
  // solve is abandoned first
  int list_countdown;
  int list_pending_port;

  initial begin
    list_countdown = -1;
    list_done = 1'b0;
    list_done_port = '0;
    walk_index = 0;
    walk_entry = '0;
    forever begin
      @(posedge clk);
      list_done <= 1'b0;
      if (!rst_n) begin
        list_countdown = -1;
      end else if (record_valid && record_ready && record.last) begin
        list_countdown = $urandom % (list_delay_max + 1);
        list_pending_port = record_port;
        // A placement abandoned in the cycle of its last record never completes
        if (abandon[record_port] || !in_sync[record_port]) begin
          $display("tb_solver: last record of port %0d taken in its abandon cycle", record_port);
          list_countdown = -1;
        end
      end else if ((list_countdown >= 0) &&
                   (abandon[list_pending_port] || !in_sync[list_pending_port])) begin
        list_countdown = -1;
      end else if (list_countdown > 0) begin
        list_countdown--;
      end
      if (list_countdown == 0) begin
        list_done <= 1'b1;
        list_done_port <= PORT_W'(list_pending_port);
        list_countdown = -1;
      end
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (walk_start) walk_port_r = walk_port;
      if (walk_valid) entry_cycles.push_back(cycle);
      if (decision_valid) begin
        if (entry_cycles.size() == 0 || (cycle - entry_cycles[0]) != 5) timing_errors++;
        if (entry_cycles.size() > 0) void'(entry_cycles.pop_front());
        got_decisions[walk_port_r].push_back(decision);
      end
      if (record_valid && record_ready) begin
        got_records[record_port].push_back(record);
        if (record.last) last_record_cycle[record_port] = cycle;
      end
      if (writeback_valid && writeback_ready) got_writebacks[writeback_port].push_back(writeback);
      if (debit_valid && debit_ready) got_debits[debit_port].push_back(debit);
      if (rotate_valid && rotate_ready) begin
        got_rotations[rotate_port]++;
        got_left_out[rotate_port]   = rotate_left_out;
        got_left_onu[rotate_port]   = rotate_onu;
        got_left_alloc[rotate_port] = rotate_alloc;
      end
      for (int p = 0; p < P; p++) if (done[p]) done_cycle[p] = cycle;
    end
  end

  // ===========================================================================
  // Checking
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  int unsigned abandon_states[16];

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("tb_solver: FAIL %s", what);
    end
  endfunction

  function automatic void clear_log();
    walk_log.delete();
    entry_cycles.delete();
    timing_errors = 0;
    for (int p = 0; p < P; p++) begin
      got_decisions[p].delete();
      got_records[p].delete();
      got_writebacks[p].delete();
      got_debits[p].delete();
      got_rotations[p] = 0;
      last_record_cycle[p] = 0;
      done_cycle[p] = 0;
    end
  endfunction

  // Compares one port's outputs with the model. An abandoned solve must show
  // its decisions and nothing else.
  function automatic void compare(int p, solve_result expected, bit abandoned, string name,
                                  bit walked = 1);
    bit same;
    string label;
    label = $sformatf("%s port %0d", name, p);
    if (!walked) begin
      check(got_decisions[p].size() == 0, {label, " no walk"});
    end else begin
      same = (got_decisions[p].size() == expected.decisions.size());
      if (same) begin
        foreach (expected.decisions[i]) same &= (got_decisions[p][i] == expected.decisions[i]);
      end
      check(same, {label, " decisions"});
    end
    if (abandoned) begin
      check(got_writebacks[p].size() == 0 && got_debits[p].size() == 0 && got_rotations[p] == 0, {
            label, " nothing written back"});
      return;
    end
    same = (got_records[p].size() == expected.records.size());
    if (same) foreach (expected.records[i]) same &= (got_records[p][i] == expected.records[i]);
    if (!same) begin
      $display("tb_solver: %s records got %0d expected %0d", label, got_records[p].size(),
               expected.records.size());
      foreach (expected.records[i]) begin
        $display("  expected %0d: alloc %0d onu %0d words %0d flags r%0d m%0d f%0d l%0d L%0d", i,
                 expected.records[i].alloc, expected.records[i].onu, expected.records[i].words,
                 expected.records[i].report, expected.records[i].mgmt,
                 expected.records[i].onu_first, expected.records[i].onu_last,
                 expected.records[i].last);
        if (i < got_records[p].size())
          $display(
              "  got      %0d: alloc %0d onu %0d words %0d flags r%0d m%0d f%0d l%0d L%0d",
              i,
              got_records[p][i].alloc,
              got_records[p][i].onu,
              got_records[p][i].words,
              got_records[p][i].report,
              got_records[p][i].mgmt,
              got_records[p][i].onu_first,
              got_records[p][i].onu_last,
              got_records[p][i].last
          );
      end
    end
    check(same, {label, " grant records"});
    same = (got_writebacks[p].size() == expected.writebacks.size());
    if (same)
      foreach (expected.writebacks[i]) same &= (got_writebacks[p][i] == expected.writebacks[i]);
    check(same, {label, " write-back words"});
    same = (got_debits[p].size() == expected.debits.size());
    if (same) foreach (expected.debits[i]) same &= (got_debits[p][i] == expected.debits[i]);
    check(same, {label, " debits"});
    same = (got_rotations[p] == 1) && (got_left_out[p] == expected.left_out);
    if (same && expected.left_out) begin
      same = (got_left_onu[p] == expected.left_onu) && (got_left_alloc[p] == expected.left_alloc);
    end
    check(same, {label, " rotation"});
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < P; p++) begin
      frame_status[p] = '0;
      frame_status[p].cutoff = cutoff_now[p];
      frame_status[p].in_sync = in_sync[p];
      frame_status[p].count = frame_count[p];
    end
  end

  task automatic wait_idle(string name);
    int unsigned waited;
    waited = 0;
    @(posedge clk);
    while ((busy != '0) && (waited < WATCHDOG)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= WATCHDOG) begin
      $display("tb_solver: watchdog in %s", name);
      $fatal(1, "tb_solver: watchdog");
    end
    repeat (4) @(posedge clk);
  endtask

  // Cutoffs of the ports in mask, port p delayed by offset[p] cycles
  task automatic cutoffs(logic [P-1:0] mask, int unsigned offset[P]);
    int unsigned latest;
    apply_setups();
    latest = 0;
    for (int p = 0; p < P; p++) if (mask[p] && offset[p] > latest) latest = offset[p];
    for (int t = 0; t <= latest; t++) begin
      for (int p = 0; p < P; p++) cutoff_now[p] <= mask[p] && (offset[p] == t);
      @(posedge clk);
    end
    cutoff_now <= '0;
  endtask

  task automatic run(logic [P-1:0] mask, string name, int unsigned spread = 0);
    solve_result expected[P];
    int unsigned offset  [P];
    for (int p = 0; p < P; p++) begin
      offset[p] = (spread == 0) ? 0 : $urandom % spread;
      if (mask[p]) expected[p] = solver_model::compute(setup[p]);
    end
    clear_log();
    cutoffs(mask, offset);
    wait_idle(name);
    check(timing_errors == 0, {name, " decision latency"});
    for (int p = 0; p < P; p++) if (mask[p]) compare(p, expected[p], 0, name);
    for (int p = 0; p < P; p++) if (mask[p]) setup[p].count = (setup[p].count + 1) % 65536;
  endtask

  // ===========================================================================
  // Random setups
  // ===========================================================================

  function automatic void random_setup(int p, int onus, int max_allocs, bit stress);
    int alloc;
    port_setup s;
    s = setup[p];
    s.clear();
    s.count = $urandom % 65536;
    s.cfg.min_grant = 16'(1 + $urandom % 8);
    s.cfg.report_words = 8'($urandom % 4);
    s.cfg.probe_words = 16'($urandom % 10);
    s.cfg.mgmt_words = 8'($urandom % 6);
    s.cfg.poll_slots = 8'($urandom % 6);
    s.cfg.serial_size = 16'(100 + $urandom % 400);
    s.cfg.ranging_size = 16'(100 + $urandom % 400);
    s.discovery_open = 2'($urandom % 4);
    foreach (s.profiles[i]) begin
      s.profiles[i].guard = 8'(1 + $urandom % 16);
      s.profiles[i].preamble = 8'($urandom % 16);
      s.profiles[i].delimiter = 8'($urandom % 4);
    end
    // Windows in ascending order, some back to back, some off phase
    begin
      int position;
      int count;
      position = $urandom % 200;
      count = $urandom % 12;
      for (int i = 0; i < count; i++) begin
        s.windows[i].enable = ($urandom % 8) != 0;
        s.windows[i].period_log2 = 3'($urandom % 3);
        s.windows[i].phase = 7'($urandom % (1 << s.windows[i].period_log2));
        s.windows[i].start = 16'(position);
        s.windows[i].size = 16'(40 + $urandom % (stress ? 3000 : 600));
        position += s.windows[i].size + ((($urandom % 3) == 0) ? 0 : $urandom % 500);
        if (position > 30000) break;
      end
    end
    foreach (s.onu_table[o]) begin
      s.onu_table[o].profile = 2'($urandom % 4);
      s.onu_table[o].wake_log2 = 4'($urandom % 3);
      s.onu_table[o].wake_phase = 8'($urandom % 4);
      s.onu_table[o].enable = ($urandom % 20) != 0;
      s.onu_live[o].ranged = ($urandom % 20) != 0;
      s.onu_live[o].power = 2'((($urandom % 4) == 0) ? ($urandom % 4) : 0);
      s.onu_live[o].awake = ($urandom % 4) == 0;
      s.onu_live[o].mgmt_req = ($urandom % 4) == 0;
    end
    alloc = $urandom % 16;
    for (int o = 0; o < onus; o++) begin
      int onu;
      int allocs;
      onu = (o * 7 + p) % ONUS_PER_PORT;
      allocs = 1 + $urandom % max_allocs;
      for (int k = 0; k < allocs && alloc < ALLOCS_PER_PORT; k++) begin
        int unsigned demand, rate, assured, peak, kind;
        kind = $urandom % 10;
        demand = (kind < 2) ? 0 : (kind < 4) ? $urandom % 10 : (kind < 8) ? $urandom % 3000
               : $urandom % 100000;
        rate = (($urandom % 3) == 0) ? $urandom % 800 : 0;
        assured = $urandom % 2000;
        peak = $urandom % (stress ? 8000 : 3000);
        s.add(onu, alloc, demand, rate, assured, peak, $urandom % 4, $urandom % 256,
              ($urandom % 5) != 0, ($urandom % 4) == 0);
        if (rate > 0) s.assured_allocs++;
        // Mismatched or disabled SLA entries
        if (($urandom % 40) == 0) s.sla[alloc].onu = 7'((onu + 1) % ONUS_PER_PORT);
        if (($urandom % 40) == 0) s.sla[alloc].enable = 1'b0;
        alloc += 1 + $urandom % 3;
      end
    end
    if (($urandom % 4) == 0) s.assured_allocs += $urandom % 250;
  endfunction

  // Full load: every allocation linked and reporting, extra-only
  function automatic void full_setup(int p);
    port_setup s;
    s = setup[p];
    s.clear();
    s.count = 100 + p;
    s.cfg.poll_slots = 0;
    foreach (s.profiles[i]) s.profiles[i].guard = 8'(8 + i);
    for (int a = 0; a < ALLOCS_PER_PORT; a++) begin
      s.add(a / 4, a, 200 + (a * 37) % 900, 0, 0, 1000, 1, 1 + (a * 13) % 200);
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_examples();
    solve_result expected;
    int unsigned grants[$];
    port_setup s;

    // Example 1 of the specification
    s = setup[0];
    s.clear();
    s.cfg.poll_slots = 1;
    s.profiles[0].guard = 8'd10;
    s.profiles[1].guard = 8'd20;
    s.onu_table[7].profile = 2'd1;
    s.onu_live[7].mgmt_req = 1'b1;
    s.add(3, 20, 500, 100, 150, 600, 1, 2);
    s.add(3, 21, 900, 0, 0, 2000, 2, 1);
    s.add(7, 40, 300, 0, 0, 2000, 1, 4);
    s.add(7, 41, 0, 0, 0, 2000, 2, 1, 1, 1);
    s.add(9, 60, 2, 0, 0, 2000, 2, 3);
    s.add(9, 61, 700, 0, 0, 2000, 2, 2);
    s.set_free(1201);
    expected = solver_model::compute(s);
    check(expected.free_words == 1201, "example 1 free capacity in the model");
    run(4'b0001, "example 1");
    grants = '{500, 118, 300, 2, 4, 234};
    check(got_records[0].size() == 6, "example 1 record count");
    foreach (grants[i]) begin
      if (i < got_records[0].size()) begin
        check(got_records[0][i].words == grants[i], $sformatf("example 1 grant %0d", i));
      end
    end
    if (got_records[0].size() == 6) begin
      check(got_records[0][2].mgmt && !got_records[0][3].mgmt && !got_records[0][0].mgmt,
            "example 1 management flag");
    end

    // Example 2 of the specification
    s.clear();
    s.cfg.poll_slots = 1;
    s.profiles[0].guard = 8'd10;
    s.onu_live[2].mgmt_req = 1'b1;
    s.add(1, 1, 400, 50, 200, 1000, 1, 1);
    s.add(2, 2, 100, 0, 0, 1000, 1, 1);
    s.add(3, 3, 80, 60, 60, 60, 1, 1);
    s.set_free(280);
    run(4'b0001, "example 2");
    grants = '{200, 60};
    check(got_records[0].size() == 2, "example 2 record count");
    foreach (grants[i]) begin
      if (i < got_records[0].size()) begin
        check(got_records[0][i].words == grants[i], $sformatf("example 2 grant %0d", i));
      end
    end
  endtask

  task automatic test_empty();
    for (int p = 0; p < P; p++) setup[p].clear();
    run(4'b1111, "empty walks");
    for (int p = 0; p < P; p++) begin
      check(got_records[p].size() == 1 && got_records[p][0].last && got_records[p][0].words == 0,
            $sformatf("empty list record port %0d", p));
    end
  endtask

  task automatic test_queue_order();
    int unsigned offset[P];
    offset = '{3, 0, 3, 1};
    for (int p = 0; p < P; p++) random_setup(p, 3, 2, 0);
    clear_log();
    cutoffs(4'b1111, offset);
    wait_idle("queue order");
    check(
        walk_log.size() == 4 && walk_log[0] == 1 && walk_log[1] == 3 && walk_log[2] == 0
          && walk_log[3] == 2,
        "queue serves cutoff order, then port order");
    for (int p = 0; p < P; p++) setup[p].count++;
  endtask

  // Port 0 is held for CUT_HOLD cycles after its cutoff and port 1 queues
  // behind it. Each starts in the cycle its level rises, and port 1 waits
  // for its own level after port 0's solve.
  localparam int unsigned CUT_HOLD = 60;

  task automatic test_cut_wait();
    solve_result expected[P];
    int unsigned offset  [P];
    int unsigned waited;
    offset = '{0, 0, 0, 0};
    for (int p = 0; p < 2; p++) begin
      random_setup(p, 6, 3, 0);
      expected[p] = solver_model::compute(setup[p]);
    end
    clear_log();
    cut_hold <= 4'b0011;
    cutoffs(4'b0011, offset);
    repeat (CUT_HOLD) @(posedge clk);
    check(walk_log.size() == 0 && busy[1:0] == 2'b11, "no solve starts while its cut is held");

    cut_hold[0] <= 1'b0;
    repeat (2) @(posedge clk);
    check(walk_log.size() == 1 && walk_log[0] == 0, "port 0 starts in the cycle of its release");

    waited = 0;
    while (busy[0] && (waited < WATCHDOG)) begin
      @(posedge clk);
      waited++;
    end
    repeat (CUT_HOLD) @(posedge clk);
    check(walk_log.size() == 1 && busy[1], "port 1 waits for its own cut after port 0's solve");

    cut_hold[1] <= 1'b0;
    repeat (2) @(posedge clk);
    check(walk_log.size() == 2 && walk_log[1] == 1, "port 1 starts in the cycle of its release");
    wait_idle("cut wait");
    for (int p = 0; p < 2; p++) compare(p, expected[p], 0, "cut wait");
    for (int p = 0; p < 2; p++) setup[p].count++;
  endtask

  task automatic test_random(int rounds, int onus, int max_allocs, bit stress);
    for (int r = 0; r < rounds; r++) begin
      logic [P-1:0] mask;
      mask = 4'($urandom % 15 + 1);
      for (int p = 0; p < P; p++) random_setup(p, 1 + $urandom % onus, max_allocs, stress);
      run(mask, $sformatf("random %0d", r), 40);
    end
  endtask

  // One tier at level over a wide spread of demand-to-weight ratios and
  // pools, so the chosen bucket lands anywhere in the histogram
  task automatic test_level_sweep(int rounds);
    for (int r = 0; r < rounds; r++) begin
      port_setup s;
      int entries;
      bit tiny_ratio;
      s = setup[0];
      s.clear();
      s.count = $urandom % 65536;
      s.cfg.min_grant = 16'd1;
      s.cfg.poll_slots = 0;
      s.profiles[0].guard = 8'(1 + $urandom % 4);
      entries = 2 + $urandom % 60;
      tiny_ratio = (r % 3) == 0;
      for (int i = 0; i < entries; i++) begin
        int unsigned demand;
        demand = tiny_ratio ? 1 + $urandom % 12
               : (1 << ($urandom % 16)) + $urandom % (1 << ($urandom % 16));
        s.add(i, i, demand, 0, 0, 70000, 1 + ($urandom % 2),
              tiny_ratio ? 64 + $urandom % 192 : 1 + $urandom % 255);
      end
      s.set_free(
          entries * 5 + (tiny_ratio ? $urandom % 200 : (1 << ($urandom % 15)) + $urandom % 64));
      run(4'b0001, $sformatf("level sweep %0d", r));
    end
  endtask

  // A second cutoff of a port whose solve runs is ignored
  task automatic test_cutoff_while_busy();
    solve_result expected;
    int unsigned offset[P];
    offset = '{0, 0, 0, 0};
    random_setup(0, 10, 4, 0);
    expected = solver_model::compute(setup[0]);
    clear_log();
    cutoffs(4'b0001, offset);
    while (walk_log.size() == 0) @(posedge clk);
    repeat (5) @(posedge clk);
    check(busy[0], "second cutoff lands in a running solve");
    cutoffs(4'b0001, offset);
    wait_idle("cutoff while busy");
    check(walk_log.size() == 1, "second cutoff while busy is ignored");
    compare(0, expected, 0, "cutoff while busy");
    setup[0].count++;
  endtask

  // Reset in mid-traffic, then a cutoff in the first cycle after reset
  task automatic test_reset(int unsigned delay, string name);
    solve_result expected[P];
    int unsigned offset[P];
    bit quiet;
    offset = '{0, 0, 0, 0};
    for (int p = 0; p < P; p++) random_setup(p, 20, 4, 0);
    clear_log();
    cutoffs(4'b1111, offset);
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    quiet = 1;
    repeat (3) begin
      @(posedge clk);
      quiet &= (busy == '0) && !record_valid && !writeback_valid && !debit_valid && !rotate_valid
            && !decision_valid && !walk_start && !active;
    end
    check(quiet, {name, " outputs idle in reset"});
    for (int p = 0; p < P; p++) begin
      random_setup(p, 20, 4, 0);
      expected[p] = solver_model::compute(setup[p]);
    end
    apply_setups();
    clear_log();
    rst_n <= 1'b1;
    wait_sweep();
    @(posedge clk);
    cutoff_now <= 4'b1111;
    @(posedge clk);
    cutoff_now <= '0;
    wait_idle(name);
    for (int p = 0; p < P; p++) compare(p, expected[p], 0, name);
    for (int p = 0; p < P; p++) setup[p].count++;
  endtask

  task automatic test_full_load();
    int unsigned start_cycle;
    int unsigned last_list;
    for (int p = 0; p < P; p++) full_setup(p);
    ready_percent = 100;
    list_delay_max = 0;
    walk_gap_percent = 0;
    start_cycle = cycle + 1;
    run(4'b1111, "full load");
    last_list = 0;
    for (int p = 0; p < P; p++) begin
      check(got_records[p].size() == 256, $sformatf("full load port %0d fills the list", p));
      if (last_record_cycle[p] > last_list) last_list = last_record_cycle[p];
    end
    $display("tb_solver: four full solves, last list complete %0d cycles after the cutoffs",
             last_list - start_cycle);
    check(last_list - start_cycle < 6000, "four full solves within the cycle budget");
    check(got_left_out[0] && got_left_onu[0] == 64 && got_left_alloc[0] == 256,
          "full load rotation names the first left-out allocation");
  endtask

  // An abandon pulse at a chosen cycle after the cutoff of port 0, with
  // ports 1 to 3 solved in the same run
  // state 0 abandons after delay cycles, any other state when the solver
  // reaches it for port 0
  task automatic test_abandon(int unsigned delay, bit sync_loss, string name, int state = 0);
    solve_result expected[P];
    int unsigned offset  [P];
    for (int p = 0; p < P; p++) begin
      random_setup(p, 12, 4, 0);
      expected[p] = solver_model::compute(setup[p]);
      offset[p]   = 0;
    end
    // The Count phase runs only when a stage is not served whole
    for (int tries = 0; (state == 4) && expected[0].all_whole && (tries < 200); tries++) begin
      random_setup(0, 12, 4, 1);
      expected[0] = solver_model::compute(setup[0]);
    end
    clear_log();
    fork
      cutoffs(4'b1111, offset);
      begin
        if (state == 0) repeat (delay) @(posedge clk);
        else begin
          int unsigned waited;
          waited = 0;
          while (!((int'(u_dut.state_r) == state) && (u_dut.port_r == 0)) && (waited < 5000)) begin
            @(posedge clk);
            waited++;
          end
          repeat (delay) @(posedge clk);
        end
        if (sync_loss) begin
          in_sync[0] <= 1'b0;
          @(posedge clk);
          in_sync[0] <= 1'b1;
        end else if (solve_busy[0]) begin
          abandon_states[int'(u_dut.state_r)]++;
          if (!busy[0] || (u_dut.port_r != 0) || (u_dut.state_r == 0)) abandon_states[15]++;
          abandon[0] <= 1'b1;
          @(posedge clk);
          abandon[0] <= 1'b0;
        end
      end
    join
    wait_idle(name);
    begin
      bit dropped;
      bit walked;
      dropped = (got_rotations[0] == 0);
      walked  = 0;
      foreach (walk_log[i]) if (walk_log[i] == 0) walked = 1;
      if (dropped) compare(0, expected[0], 1, name, walked);
      else compare(0, expected[0], 0, name);
      check(
          !dropped || got_records[0].size() == 0 || !got_records[0][got_records[0].size()-1].last
            || got_writebacks[0].size() == 0,
          {name, " abandoned list not completed"});
    end
    for (int p = 1; p < P; p++) compare(p, expected[p], 0, name);
    for (int p = 0; p < P; p++) setup[p].count++;
  endtask

  // ===========================================================================
  // Uncorrectable reads
  // ===========================================================================

  int unsigned ecc_corrected_total;
  int unsigned ecc_uncorrectable_total;
  int unsigned ecc_first_total;
  int unsigned scrub_write_total;
  int unsigned inject_done_total;
  int unsigned last_first_instance;
  int unsigned last_first_word;
  int unsigned last_first_lane;

  always @(posedge clk) begin
    if (rst_n) begin
      ecc_corrected_total     <= ecc_corrected_total + ecc_corrected;
      ecc_uncorrectable_total <= ecc_uncorrectable_total + ecc_uncorrectable;
      scrub_write_total       <= scrub_write_total + scrub_writes;
      inject_done_total       <= inject_done_total + inject_done;
      if (ecc_first_valid) begin
        ecc_first_total     <= ecc_first_total + 1;
        last_first_instance <= ecc_first_instance;
        last_first_word     <= ecc_first_word;
        last_first_lane     <= ecc_first_lane;
      end
    end
  end

  // Error outputs are known in every cycle after reset
  int unsigned ecc_unknown_cycles;

  always @(posedge clk) begin
    if (rst_n && $isunknown(
            {ecc_corrected, ecc_uncorrectable, ecc_first_valid, scrub_writes, inject_done}
        )) begin
      ecc_unknown_cycles <= ecc_unknown_cycles + 1;
    end
  end

  function automatic void clear_ecc_totals();
    ecc_corrected_total     = 0;
    ecc_uncorrectable_total = 0;
    ecc_first_total         = 0;
    scrub_write_total       = 0;
    inject_done_total       = 0;
  endfunction

  // Solves port 0 against the model of an equivalent setup, the one the
  // specification gives for the bad read
  task automatic run_against(port_setup equivalent, string name);
    solve_result expected;
    int unsigned offset[P];
    offset   = '{0, 0, 0, 0};
    expected = solver_model::compute(equivalent);
    clear_log();
    cutoffs(4'b0001, offset);
    wait_idle(name);
    check(timing_errors == 0, {name, " decision latency"});
    compare(0, expected, 0, name);
    setup[0].count = (setup[0].count + 1) % 65536;
  endtask

  function automatic void example_setup(port_setup s);
    s.clear();
    s.cfg.poll_slots = 1;
    s.profiles[0].guard = 8'd10;
    s.profiles[1].guard = 8'd20;
    s.onu_table[7].profile = 2'd1;
    s.onu_live[7].mgmt_req = 1'b1;
    s.add(3, 20, 500, 100, 150, 600, 1, 2);
    s.add(3, 21, 900, 0, 0, 2000, 2, 1);
    s.add(7, 40, 300, 0, 0, 2000, 1, 4);
    s.add(7, 41, 0, 0, 0, 2000, 2, 1, 1, 1);
    s.add(9, 60, 2, 0, 0, 2000, 2, 3);
    s.add(9, 61, 700, 0, 0, 2000, 2, 2);
    s.set_free(1201);
  endfunction

  task automatic test_bad_reads();
    port_setup   s;
    port_setup   equivalent;
    solve_result expected;
    bit          shares;

    // Bad phase entry: assured and poll grants only
    s = setup[0];
    example_setup(s);
    s.assured_allocs = 1;
    equivalent = new s;
    equivalent.phase_bad = 1;
    expected = solver_model::compute(equivalent);
    shares = 0;
    foreach (expected.records[i]) shares |= (expected.records[i].words != 0);
    check(shares, "bad phase entry leaves assured or poll grants in the model");
    bad_phase[0] = 1;
    run_against(equivalent, "bad phase entry");
    bad_phase[0] = 0;

    // Bad ONU entry: the ONU is ineligible
    example_setup(s);
    equivalent = new s;
    equivalent.onu_table[7].enable = 1'b0;
    bad_onu[0][7] = 1;
    run_against(equivalent, "bad ONU entry");
    bad_onu[0][7] = 0;

    // Bad entitlement: the entry is taken as disabled
    example_setup(s);
    equivalent = new s;
    equivalent.sla[20].enable = 1'b0;
    equivalent.sla[61].enable = 1'b0;
    bad_sla[0][20] = 1;
    bad_sla[0][61] = 1;
    run_against(equivalent, "bad entitlement");
    bad_sla[0][20] = 0;
    bad_sla[0][61] = 0;
  endtask

  // Compares which allocations got a record, a write-back word and a debit,
  // and the decisions, without the grant sizes
  function automatic void compare_allocs(solve_result expected, string name);
    bit same;
    same = (got_decisions[0].size() == expected.decisions.size());
    if (same)
      foreach (expected.decisions[i]) same &= (got_decisions[0][i] == expected.decisions[i]);
    check(same, {name, " decisions"});
    same = (got_records[0].size() == expected.records.size());
    if (same) begin
      foreach (expected.records[i]) begin
        same &= (got_records[0][i].alloc == expected.records[i].alloc)
            && (got_records[0][i].onu_first == expected.records[i].onu_first)
            && (got_records[0][i].onu_last == expected.records[i].onu_last)
            && (got_records[0][i].last == expected.records[i].last);
      end
    end
    check(same, {name, " records of the kept entries"});
    same = (got_writebacks[0].size() == expected.writebacks.size());
    if (same)
      foreach (expected.writebacks[i])
      same &= (got_writebacks[0][i].alloc == expected.writebacks[i].alloc);
    check(same, {name, " write-back words of the kept entries"});
    same = (got_debits[0].size() == expected.debits.size());
    if (same)
      foreach (expected.debits[i]) same &= (got_debits[0][i].alloc == expected.debits[i].alloc);
    check(same, {name, " debits of the kept entries"});
  endfunction

  // Two flips in work entry 1 after the Gather wrote it. The entry leaves
  // every later pass, and every pass that reads it counts its lane.
  task automatic test_bad_work_entry(bit shared);
    port_setup     s;
    solve_result   expected;
    int unsigned   offset         [P];
    int unsigned   waited;
    grant_record_t kept           [$];
    writeback_t    kept_writebacks[$];
    debit_t        kept_debits    [$];
    string         name;

    name = shared ? "bad work entry at level" : "bad work entry";
    s = setup[0];
    s.clear();
    s.cfg.poll_slots = 1;
    s.add(1, 10, shared ? 1000 : 100, 0, 0, 2000, 1, 1);
    s.add(1, 11, shared ? 1200 : 120, 0, 0, 2000, 1, 2);
    s.add(1, 12, shared ? 900 : 90, 0, 0, 2000, 1, 3);
    // Disabled entries give no work entry, so the work RAM's write port is
    // free while they are walked
    for (int i = 0; i < 60; i++) begin
      s.add(2 + i / 8, 100 + i, 50);
      s.sla[100+i].enable = 1'b0;
    end
    s.set_free(shared ? 1500 : 5000);
    expected = solver_model::compute(s);
    check(expected.all_whole == !shared, {name, " Count pass as planned"});
    foreach (expected.records[i])
      if (expected.records[i].alloc != 9'd11) kept.push_back(expected.records[i]);
    foreach (kept[i]) begin
      kept[i].onu_first = (i == 0) || (kept[i-1].onu != kept[i].onu);
      kept[i].onu_last = (i == kept.size() - 1) || (kept[i+1].onu != kept[i].onu);
      kept[i].last = (i == kept.size() - 1);
      kept[i].mgmt = kept[i].onu_first && s.onu_live[kept[i].onu].mgmt_req;
    end
    foreach (expected.writebacks[i]) begin
      if (expected.writebacks[i].alloc != 9'd11) kept_writebacks.push_back(expected.writebacks[i]);
    end
    foreach (expected.debits[i]) begin
      if (expected.debits[i].alloc != 9'd11) kept_debits.push_back(expected.debits[i]);
    end
    check(kept.size() + 1 == expected.records.size(), {name, " model grants the entry"});
    expected.records    = kept;
    expected.writebacks = kept_writebacks;
    expected.debits     = kept_debits;

    clear_log();
    clear_ecc_totals();
    offset = '{0, 0, 0, 0};
    cutoffs(4'b0001, offset);
    waited = 0;
    while (!(u_dut.gather_work_write && (u_dut.gather_work_addr == 1)) && (waited < 1000)) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 1000, {name, " Gather writes work entry 1"});
    // Inputs change at the falling edge. The command stays valid through
    // the cycle of its done pulse and is withdrawn after it.
    @(negedge clk);
    inject_instance = 7'd83;
    inject_word     = 12'd1;
    inject_lane     = 2'd0;
    inject_first    = 7'd3;
    inject_second   = 7'd40;
    inject_two      = 1'b1;
    inject_valid    = 1'b1;
    waited          = 0;
    begin
      bit done_seen;
      done_seen = 0;
      while (!done_seen && (waited < 10)) begin
        scrub_slot = 1'b1;
        for (int t = 0; t < 4; t++) begin
          if (inject_done) done_seen = 1;
          @(negedge clk);
          if (done_seen) inject_valid = 1'b0;
        end
        scrub_slot = 1'b0;
        waited++;
      end
    end
    inject_valid = 1'b0;
    check(inject_done_total == 1, {name, " injection made once"});
    check(u_dut.state_r == 1, {name, " injection made during the Gather phase"});
    wait_idle(name);
    if (shared) begin
      compare_allocs(expected, name);
    end else begin
      compare(0, expected, 0, name);
    end
    check(ecc_uncorrectable_total == (expected.all_whole ? 2 : 3) && ecc_corrected_total == 0,
          $sformatf(
          "%s counts %0d uncorrectable and %0d corrected lanes",
          name,
          ecc_uncorrectable_total,
          ecc_corrected_total
          ));
    check(
        ecc_first_total == ecc_uncorrectable_total && last_first_instance == 83
          && last_first_word == 1 && last_first_lane == 0,
        {name, " first error fields"});
    check(scrub_write_total == 0, {name, " no scrub write"});
    $display("tb_solver: %s: %0d records, %0d uncorrectable lanes counted, Count pass %0s", name,
             got_records[0].size(), ecc_uncorrectable_total,
             expected.all_whole ? "skipped" : "run");
    setup[0].count = (setup[0].count + 1) % 65536;
  endtask

  // The initialization sweep of section 17.2 writes every work entry. The
  // ports are disabled during it, so no cutoff comes until it ends.
  task automatic wait_sweep();
    @(negedge clk);
    enable_override = 1'b1;
    repeat (gdb_pkg::GRANTS_PER_LIST + 2) @(negedge clk);
    enable_override = 1'b0;
  endtask

  // One scrub pass over the work RAM right after the sweep finds every word
  // a valid codeword. The pass has as many slots as words, so the scrub
  // address is 0 again when it ends.
  task automatic test_sweep_scrub();
    string name;
    name = "scrub after the sweep";
    clear_ecc_totals();
    ecc_unknown_cycles = 0;
    @(negedge clk);
    enable_override = 1'b1;
    scrub_slot      = 1'b1;
    repeat (4 * gdb_pkg::GRANTS_PER_LIST) @(negedge clk);
    scrub_slot = 1'b0;
    repeat (4) @(negedge clk);
    enable_override = 1'b0;
    check(ecc_unknown_cycles == 0, $sformatf(
          "%s: error outputs unknown in %0d cycles", name, ecc_unknown_cycles));
    check(ecc_corrected_total == 0 && ecc_uncorrectable_total == 0 && scrub_write_total == 0,
          $sformatf(
          "%s: %0d corrected, %0d uncorrectable lanes and %0d scrub writes",
          name,
          ecc_corrected_total,
          ecc_uncorrectable_total,
          scrub_write_total
          ));
  endtask

  // Reports of each cycle while a check records them
  bit          ecc_recording;
  int unsigned ecc_cycle;
  int unsigned log_corrected    [int];
  int unsigned log_uncorrectable[int];
  int unsigned log_scrub_writes [int];
  int unsigned log_inject_done  [int];

  always @(posedge clk) begin
    if (ecc_recording) begin
      log_corrected[ecc_cycle]     = ecc_corrected;
      log_uncorrectable[ecc_cycle] = ecc_uncorrectable;
      log_scrub_writes[ecc_cycle]  = scrub_writes;
      log_inject_done[ecc_cycle]   = inject_done;
      ecc_cycle++;
    end
  end

  // The work RAM reads in cycle s of a slot and decodes in a register
  // stage, so its lanes are counted in s + 2 and its word is written back
  // in s + 3. Its scrub address is still 0, because injections keep it.
  // Work entry 1 is still uncorrectable in lane 0 from the test before.
  // One flip goes into lane 1 of entries 2 and 1, with a slot between the
  // two commands that scrubs entry 0, so entry 1's scrub write keeps lane 0
  // as stored, and the next pass finds lane 0 alone.
  task automatic test_work_scrub();
    localparam int unsigned SLOTS = 260;
    string name;
    int unsigned expected_corrected[int];
    int unsigned expected_uncorrectable[int];
    int unsigned expected_writes[int];
    int unsigned expected_done[int];
    int unsigned mismatches;
    name = "work RAM scrub";
    log_corrected.delete();
    log_uncorrectable.delete();
    log_scrub_writes.delete();
    log_inject_done.delete();
    @(negedge clk);
    enable_override = 1'b1;
    ecc_cycle       = 0;
    ecc_recording   = 1'b1;
    inject_valid    = 1'b1;
    inject_instance = 7'd83;
    inject_word     = 12'd2;
    inject_lane     = 2'd1;
    inject_first    = 7'd50;
    inject_two      = 1'b0;
    scrub_slot      = 1'b1;
    for (int t = 0; t < 4 * SLOTS; t++) begin
      @(negedge clk);
      if (t == 3) inject_valid = 1'b0;
      if (t == 4) begin
        inject_valid = 1'b1;
        inject_word  = 12'd1;
        inject_first = 7'd20;
      end
      if (t == 11) inject_valid = 1'b0;
    end
    scrub_slot = 1'b0;
    repeat (4) @(negedge clk);
    ecc_recording                = 1'b0;
    enable_override              = 1'b0;
    expected_done[3]             = 1;
    expected_done[11]            = 1;
    expected_corrected[14]       = 1;
    expected_uncorrectable[14]   = 1;
    expected_writes[15]          = 1;
    expected_corrected[18]       = 1;
    expected_writes[19]          = 1;
    expected_uncorrectable[1038] = 1;
    mismatches                   = 0;
    for (int unsigned c = 0; c < ecc_cycle; c++) begin
      if ((log_corrected[c] != (expected_corrected.exists(
              c
          ) ? expected_corrected[c] : 0)) ||
              (log_uncorrectable[c] != (expected_uncorrectable.exists(
              c
          ) ? expected_uncorrectable[c] : 0)) || (log_scrub_writes[c] != (expected_writes.exists(
              c
          ) ? expected_writes[c] : 0)) || (log_inject_done[c] != (expected_done.exists(
              c
          ) ? expected_done[c] : 0))) begin
        mismatches++;
        $display("tb_solver: %s cycle %0d: %0d corrected, %0d uncorrectable, %0d writes, done %0d",
                 name, c, log_corrected[c], log_uncorrectable[c], log_scrub_writes[c],
                 log_inject_done[c]);
      end
    end
    check(mismatches == 0, $sformatf(
          "%s: %0d of %0d cycles differ from the expected report", name, mismatches, ecc_cycle));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    ready_percent = 70;
    ecc_recording = 1'b0;
    enable_override = 1'b0;
    scrub_slot = 1'b0;
    inject_valid = 1'b0;
    inject_instance = '0;
    inject_word = '0;
    inject_lane = '0;
    inject_first = '0;
    inject_second = '0;
    inject_two = 1'b0;
    clear_ecc_totals();
    foreach (bad_phase[p]) begin
      bad_phase[p] = 0;
      foreach (bad_onu[p][o]) bad_onu[p][o] = 0;
      foreach (bad_sla[p][a]) bad_sla[p][a] = 0;
    end
    list_delay_max = 30;
    walk_gap_percent = 0;
    settle_max = 35;
    cut_max = 20;
    cut_hold = '0;
    cutoff_now = '0;
    in_sync = '1;
    abandon = '0;
    for (int p = 0; p < P; p++) setup[p] = new();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_sweep();
    test_sweep_scrub();
    repeat (5) @(posedge clk);

    test_examples();
    test_empty();
    test_queue_order();
    test_cut_wait();
    test_random(40, 10, 4, 0);
    walk_gap_percent = 20;
    ready_percent = 40;
    test_random(20, 20, 6, 1);
    walk_gap_percent = 0;
    ready_percent = 70;
    test_random(20, 60, 8, 1);
    for (int i = 0; i < 12; i++) begin
      test_abandon(2 + i * 60 + $urandom % 50, 0, $sformatf("abandon %0d", i));
    end
    test_abandon(100, 1, "sync loss");
    // Sync lost while the phase reads of the four cutoffs go out
    for (int i = 0; i < 4; i++) test_abandon(i, 1, $sformatf("sync loss %0d after the cutoff", i));
    for (int i = 0; i < 30; i++) begin
      test_abandon($urandom % 3, 0, $sformatf("abandon in state %0d", 1 + i % 6), 1 + i % 6);
    end
    test_level_sweep(150);
    test_cutoff_while_busy();
    for (int i = 0; i < 6; i++) test_reset(20 + $urandom % 1200, $sformatf("reset %0d", i));
    test_full_load();
    clear_ecc_totals();
    test_bad_reads();
    check(ecc_corrected_total == 0 && ecc_uncorrectable_total == 0,
          "no work RAM error counted before any injection");
    test_bad_work_entry(0);
    test_bad_work_entry(1);
    test_work_scrub();
    check(ecc_unknown_cycles == 0, $sformatf(
          "error outputs unknown in %0d cycles", ecc_unknown_cycles));
    check(grant_alone > 0 && grant_alone < grant_passes, $sformatf(
          "Grant passes without Count %0d of %0d", grant_alone, grant_passes));
    $display("tb_solver: Grant passes without Count %0d of %0d, with left-out entries %0d",
             grant_alone, grant_passes, solver_model::seen_whole_left_out);
    check(phase_errors == 0, $sformatf(
          "%0d phase reads of the wrong frame or outside the frame", phase_errors));
    check(settle_errors == 0, $sformatf(
          "%0d estimate reads before the monitor settled", settle_errors));
    check(cut_errors == 0, $sformatf("%0d solves started before their cut", cut_errors));
    check(cut_wait_cycles > 0, "no solve waited for its cut alone");
    $display("tb_solver: %0d cycles of a ready head port waiting for its cut", cut_wait_cycles);
    check(estimate_use_errors == 0, $sformatf(
          "%0d estimate use flags differ from the walked entries", estimate_use_errors));
    check(estimate_unused > 0, "lookups whose estimate is not taken were made");

    $display(
        "tb_solver: model paths: catch-up in walk order %0d, non-assured level %0d, best-effort level %0d, left out %0d, polls %0d",
        solver_model::seen_catchup_partial, solver_model::seen_na_level,
        solver_model::seen_be_level, solver_model::seen_left_out, solver_model::seen_poll);
    $display(
        "tb_solver: model paths: fill charge %0d, fill pass-over %0d, hand-back %0d, mismatch %0d, ineligible %0d",
        solver_model::seen_fill_charge, solver_model::seen_fill_pass_over,
        solver_model::seen_handback, solver_model::seen_mismatch, solver_model::seen_ineligible);
    $display(
        "tb_solver: abandons by solver state: queued or idle %0d, gather %0d, level %0d, count %0d, grant %0d, list wait %0d",
        abandon_states[15], abandon_states[1], abandon_states[2] + abandon_states[3],
        abandon_states[4], abandon_states[5], abandon_states[6]);
    $display("tb_solver: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_solver: failures");
    $finish;
  end

  initial begin
    #(64'd100_000_000);
    $display("tb_solver: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_solver: watchdog time-out");
  end

endmodule
