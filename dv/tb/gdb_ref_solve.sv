// =============================================================================
// gdb_ref_solve.sv : reference solve of one port and frame
// =============================================================================

class gdb_ref_solve;

  localparam int unsigned BUCKETS = 47;
  localparam int unsigned DEMAND_MAX = 65535;

  typedef enum int {
    STAGE_NONE,
    STAGE_WHOLE,
    STAGE_LEVEL
  } stage_e;

  // Settings of the solve
  port_cfg_t     cfg;
  longint        free_capacity;
  int unsigned   extra_slots;
  int unsigned   frame_tag;
  gdb_ref_walk_t walk                  [      $];

  // Per walk entry
  gdb_ref_work_t entry                 [      $];

  // Sums
  longint        guaranteed;
  longint        onu_charges;
  longint        pool;
  longint        catch_up;
  longint        demand_na;
  longint        weight_na;
  longint        demand_be;
  longint        weight_be;

  // Level
  bit            catch_up_whole;
  stage_e        tier_stage            [      3];
  longint        level_pool;
  int            level_bucket;
  longint        level;
  longint        bucket_demand         [BUCKETS];
  longint        bucket_weight         [BUCKETS];

  // Count and Grant
  longint        leftover;
  bit            onu_granted[int];
  bit            onu_fill_charged[int];
  bit            left_out;
  int unsigned   left_out_onu;
  int unsigned   left_out_alloc;
  grant_record_t records               [      $];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  static function int leading_one(longint unsigned value);
    int position;
    position = 0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) position = i;
    end
    return position;
  endfunction

  static function int bucket(longint unsigned demand, longint unsigned weight);
    int px;
    int pw;
    int ax;
    int aw;
    px = leading_one(demand);
    pw = leading_one(weight);
    ax = (px == 0) ? 0 : int'(demand[px-1]);
    aw = (pw == 0) ? 0 : int'(weight[pw-1]);
    return 2 * (px - pw) + ax - aw + 15;
  endfunction

  // 256 times the least demand per weight in a bucket
  static function longint bucket_value(int index);
    if (index == 0) return 0;
    if (index == 1) return 1;
    if (index == 3) return 2;
    if (index % 2 == 0) return longint'(1) << (index / 2);
    return longint'(5) << ((index - 5) / 2);
  endfunction

  static function longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  static function longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Solve
  // ===========================================================================

  function void run();
    gather();
    level_phase();
    count_phase();
    grant_phase();
  endfunction

  function void gather();
    int unsigned polls;
    int unsigned extra_taken;
    int unsigned work_taken;
    bit          onu_work    [int];
    longint      onu_charge  [int];

    entry.delete();
    records.delete();
    onu_granted.delete();
    onu_fill_charged.delete();
    polls = 0;
    extra_taken = 0;
    work_taken = 0;
    left_out = 0;
    left_out_onu = 0;
    left_out_alloc = 0;
    guaranteed = 0;
    onu_charges = 0;
    catch_up = 0;
    demand_na = 0;
    weight_na = 0;
    demand_be = 0;
    weight_be = 0;

    foreach (walk[i]) begin
      gdb_ref_walk_t item;
      gdb_ref_work_t work;
      longint        tokens_in_use;
      longint        capped;
      item = walk[i];
      work = '{default: 0};
      work.alloc = item.alloc;
      work.onu = item.onu;
      work.poll_mark = item.poll;
      work.stale = item.stale;
      work.tier = item.sla.tier;
      work.report = item.sla.reporting;
      work.charge = item.charge;

      // Disabled or walked under the wrong ONU
      if (!item.sla.enable || item.sla.onu != item.onu) begin
        work.skip   = 1;
        work.unlink = 1;
        work.clear  = 1;
        entry.push_back(work);
        continue;
      end

      // Allocation values
      work.d  = min2(item.demand, DEMAND_MAX);
      work.dm = work.d;
      if (work.d > 0 && work.d < longint'(cfg.min_grant)) work.dm = cfg.min_grant;
      if (item.eligible) begin
        tokens_in_use = (item.sla.assured_rate > 0) ? item.assured_tokens : 0;
        capped = min2(work.dm, tokens_in_use);
        work.a = min2(capped, item.sla.assured_rate);
        work.c = capped - work.a;
        if (item.sla.tier == TIER_NON_ASSURED || item.sla.tier == TIER_BEST_EFFORT) begin
          work.x = max2(0, min2(work.dm, item.peak_tokens) - capped);
        end
        work.w = max2(item.sla.weight, 1);
        if (item.poll && work.dm == 0 && polls < cfg.poll_slots) begin
          work.pg = item.sla.reporting ? cfg.report_words : cfg.probe_words;
          if (work.pg != 0) begin
            work.poll_served = 1;
            polls++;
          end
        end
      end

      // Decision
      work.unlink = (work.d == 0 && !item.poll);

      // Work entry and slot
      if (work.poll_served || work.a + work.c + work.x > 0) begin
        work.extra_only = (item.sla.assured_rate == 0) && !work.poll_served;
        if (work_taken < GRANTS_PER_LIST && (!work.extra_only || extra_taken < extra_slots)) begin
          work.work = 1;
          work_taken++;
          if (work.extra_only) extra_taken++;
        end else begin
          work.left_out = 1;
          if (!left_out) begin
            left_out = 1;
            left_out_onu = item.onu;
            left_out_alloc = item.alloc;
          end
        end
      end

      // Sums
      if (work.work) begin
        onu_work[item.onu]   = 1;
        onu_charge[item.onu] = item.charge;
        guaranteed += work.a + work.pg;
        catch_up += work.c;
        if (work.x > 0 && work.tier == TIER_NON_ASSURED) begin
          demand_na += work.x;
          weight_na += work.w;
        end
        if (work.x > 0 && work.tier == TIER_BEST_EFFORT) begin
          demand_be += work.x;
          weight_be += work.w;
        end
      end
      entry.push_back(work);
    end

    // ONU charges
    foreach (onu_work[o]) onu_charges += onu_charge[o];
    pool = free_capacity - guaranteed - onu_charges;
  endfunction

  // ===========================================================================
  // Level
  // ===========================================================================

  function void level_phase();
    longint first_pool;
    longint second_pool;
    int     tier;

    tier_stage[0] = STAGE_NONE;
    tier_stage[TIER_NON_ASSURED] = STAGE_NONE;
    tier_stage[TIER_BEST_EFFORT] = STAGE_NONE;
    level_pool = 0;
    level_bucket = -1;
    level = 0;
    tier = 0;

    // Sharing stages
    catch_up_whole = (catch_up <= pool);
    if (catch_up_whole) begin
      first_pool = pool - catch_up;
      if (demand_na <= first_pool) begin
        tier_stage[TIER_NON_ASSURED] = STAGE_WHOLE;
        second_pool = first_pool - demand_na;
        if (demand_be <= second_pool) begin
          tier_stage[TIER_BEST_EFFORT] = STAGE_WHOLE;
        end else begin
          tier_stage[TIER_BEST_EFFORT] = STAGE_LEVEL;
          level_pool = second_pool;
          tier = TIER_BEST_EFFORT;
        end
      end else begin
        tier_stage[TIER_NON_ASSURED] = STAGE_LEVEL;
        level_pool = first_pool;
        tier = TIER_NON_ASSURED;
      end
    end
    if (tier == 0) return;

    // Histogram of the tier at level
    for (int b = 0; b < BUCKETS; b++) begin
      bucket_demand[b] = 0;
      bucket_weight[b] = 0;
    end
    foreach (entry[i]) begin
      if (entry[i].work && entry[i].x > 0 && entry[i].tier == tier) begin
        int b;
        b = bucket(entry[i].x, entry[i].w);
        entry[i].bucket = b;
        bucket_demand[b] += entry[i].x;
        bucket_weight[b] += entry[i].w;
      end
    end

    // Highest bucket that fits
    level_bucket = 0;
    for (int b = 0; b < BUCKETS; b++) begin
      longint below;
      longint from;
      below = 0;
      from  = 0;
      for (int j = 0; j < BUCKETS; j++) begin
        if (j < b) below += bucket_demand[j];
        else from += bucket_weight[j];
      end
      if (256 * below + bucket_value(b) * from <= 256 * level_pool) level_bucket = b;
    end
    begin
      longint below;
      longint from;
      below = 0;
      from  = 0;
      for (int j = 0; j < BUCKETS; j++) begin
        if (j < level_bucket) below += bucket_demand[j];
        else from += bucket_weight[j];
      end
      level = (256 * (level_pool - below)) / from;
    end

    foreach (entry[i]) begin
      if (entry[i].work && entry[i].x > 0 && entry[i].tier == tier) begin
        entry[i].t = min2(entry[i].x, (entry[i].w * level) / 256);
      end
    end
  endfunction

  // ===========================================================================
  // Count
  // ===========================================================================

  function void count_phase();
    longint remaining;
    longint share_sum;
    bit     onu_work  [int];

    remaining = max2(pool, 0);
    share_sum = 0;
    foreach (entry[i]) begin
      longint catch_part;
      longint tier_part;
      if (!entry[i].work) continue;
      if (catch_up_whole) begin
        catch_part = entry[i].c;
      end else begin
        catch_part = min2(entry[i].c, remaining);
        remaining -= catch_part;
      end
      tier_part = 0;
      if (entry[i].tier == TIER_NON_ASSURED || entry[i].tier == TIER_BEST_EFFORT) begin
        case (tier_stage[entry[i].tier])
          STAGE_WHOLE: tier_part = entry[i].x;
          STAGE_LEVEL: tier_part = entry[i].t;
          default:     tier_part = 0;
        endcase
      end
      entry[i].s  = catch_part + tier_part;
      entry[i].gb = entry[i].a + entry[i].pg + entry[i].s;
      share_sum += entry[i].s;
      if (entry[i].gb > 0) onu_granted[entry[i].onu] = 1;
      onu_work[entry[i].onu] = 1;
    end

    // Charges of sharing ONUs left without a grant come back
    leftover = pool - share_sum;
    foreach (onu_work[o]) begin
      if (!onu_granted.exists(o)) begin
        foreach (entry[i]) begin
          if (entry[i].work && entry[i].onu == o) begin
            leftover += entry[i].charge;
            break;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Grant
  // ===========================================================================

  function void grant_phase();
    longint remaining;
    int     last_index;
    int     onu_last_index[int];
    bit     onu_seen      [int];

    remaining = leftover;
    foreach (entry[i]) begin
      longint room;
      if (!entry[i].work) continue;
      room = entry[i].poll_served ? 0 : entry[i].c + entry[i].x - entry[i].s;
      entry[i].f = 0;
      if (remaining > 0 && room > 0) begin
        if (onu_granted.exists(entry[i].onu) || onu_fill_charged.exists(entry[i].onu)) begin
          entry[i].f = min2(remaining, room);
          remaining -= entry[i].f;
        end else if (remaining - entry[i].charge >= max2(cfg.min_grant, 1)) begin
          remaining -= entry[i].charge;
          onu_fill_charged[entry[i].onu] = 1;
          entry[i].f = min2(remaining, room);
          remaining -= entry[i].f;
        end
      end
      entry[i].gf = entry[i].gb + entry[i].f;
    end

    // Grant records
    last_index = -1;
    foreach (entry[i]) begin
      if (entry[i].work && entry[i].gf > 0) begin
        last_index = i;
        onu_last_index[entry[i].onu] = i;
      end
    end
    foreach (entry[i]) begin
      grant_record_t record;
      if (!entry[i].work || entry[i].gf == 0) continue;
      record = '0;
      record.alloc = ALLOC_W'(entry[i].alloc);
      record.onu = ONU_W'(entry[i].onu);
      record.words = WORD_W'(entry[i].gf);
      record.report = entry[i].report;
      record.onu_first = !onu_seen.exists(entry[i].onu);
      record.mgmt = record.onu_first && walk[i].mgmt_req;
      record.onu_last = (onu_last_index[entry[i].onu] == i);
      record.last = (i == last_index);
      onu_seen[entry[i].onu] = 1;
      records.push_back(record);
    end
    if (records.size() == 0) begin
      grant_record_t record;
      record = '0;
      record.last = 1;
      records.push_back(record);
    end
  endfunction

  // ===========================================================================
  // Write-back words
  // ===========================================================================

  function void writeback(output writeback_t words[$], output debit_t debits[$]);
    words.delete();
    debits.delete();
    foreach (entry[i]) begin
      writeback_t word;
      debit_t     debit;
      if (!entry[i].work) continue;
      word = '0;
      word.alloc = ALLOC_W'(entry[i].alloc);
      word.words = WORD_W'(entry[i].gf);
      word.poll_done = entry[i].poll_mark && entry[i].gf > 0;
      word.tag = TAG_W'(frame_tag);
      debit = '0;
      debit.alloc = ALLOC_W'(entry[i].alloc);
      debit.assured_words = entry[i].poll_served ? '0 :
          DEPTH_W'(min2(entry[i].gf, entry[i].a + entry[i].c));
      debit.peak_words = entry[i].poll_served ? '0 : DEPTH_W'(entry[i].gf);
      words.push_back(word);
      debits.push_back(debit);
    end
  endfunction

endclass
