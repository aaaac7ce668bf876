// =============================================================================
// tb_ref_model.sv : directed self-test of the reference model
// =============================================================================

module tb_ref_model;

  import gdb_pkg::*;
  import gdb_ref_pkg::*;

  // Expected values are written as plain integers and widen on purpose
  /* verilator lint_off WIDTHEXPAND */

  // Short frame, so the end-to-end cases run in few cycles. Sync pulses come at
  // cycle 10 + k * FRAME, so frame c starts at 11 + (c - 1) * FRAME, its
  // cutoff (position 50) schedules frame c + 1 and its deadline is at 1000.
  localparam int unsigned FRAME = 2000;
  localparam int unsigned CUTOFF = 50;
  localparam int unsigned DEADLINE = 1000;
  localparam int unsigned EQD_MAX = 100;

  int unsigned passed;
  int unsigned failed;

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(bit condition, string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  function automatic void check_value(longint actual, longint expected, string name);
    if (actual != expected) begin
      $display("FAIL %s: got %0d, expected %0d", name, actual, expected);
      failed++;
    end else begin
      passed++;
    end
  endfunction

  function automatic grant_t dynamic_grant(int alloc, int onu, int start, int size, bit report,
                                           bit mgmt, bit first, bit last, int frame_count);
    grant_t grant;
    grant = '0;
    grant.alloc = ALLOC_W'(alloc);
    grant.onu = ONU_W'(onu);
    grant.start = START_W'(start);
    grant.size = WORD_W'(size);
    grant.report = report;
    grant.mgmt = mgmt;
    grant.first_of_burst = first;
    grant.last_of_burst = last;
    grant.kind = GRANT_DYNAMIC;
    grant.frame_tag = TAG_W'(frame_count);
    return grant;
  endfunction

  function automatic grant_t window_grant(int alloc, int onu, int start, int size, int frame_count,
                                          bit fallback);
    grant_t grant;
    grant = '0;
    grant.alloc = ALLOC_W'(alloc);
    grant.onu = ONU_W'(onu);
    grant.start = START_W'(start);
    grant.size = WORD_W'(size);
    grant.first_of_burst = 1;
    grant.last_of_burst = 1;
    grant.fallback = fallback;
    grant.kind = GRANT_WINDOW;
    grant.frame_tag = TAG_W'(frame_count);
    return grant;
  endfunction

  // Compares the next expected list of port 0 with the grants written down
  function automatic void expect_list(gdb_ref_model model, grant_t expected[$], bit fallback,
                                      int frame_count, string name);
    gdb_ref_list list;
    if (!model.next_list(0, list)) begin
      check(0, {name, ": no list"});
      return;
    end
    check_value(list.frame_count, frame_count, {name, ": frame"});
    check_value(list.fallback, fallback, {name, ": fallback"});
    check_value(list.grants.size(), expected.size(), {name, ": entries"});
    foreach (expected[i]) begin
      if (i >= list.grants.size()) break;
      if (list.grants[i] != expected[i]) begin
        $display("FAIL %s entry %0d\n  got      %s\n  expected %s", name, i, format_grant(
                 list.grants[i]), format_grant(expected[i]));
        failed++;
      end else begin
        passed++;
      end
    end
  endfunction

  function automatic void expect_no_list(gdb_ref_model model, string name);
    check_value(model.lists_pending(0), 0, {name, ": no list expected"});
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  function automatic sla_entry_t make_sla(int onu, int tier, int weight, bit reporting,
                                          int assured_rate, int assured_depth, int peak_rate,
                                          int peak_depth);
    sla_entry_t sla;
    sla = '0;
    sla.enable = 1;
    sla.onu = ONU_W'(onu);
    sla.tier = 2'(tier);
    sla.weight = WEIGHT_W'(weight);
    sla.reporting = reporting;
    sla.assured_rate = RATE_W'(assured_rate);
    sla.assured_depth = DEPTH_W'(assured_depth);
    sla.peak_rate = RATE_W'(peak_rate);
    sla.peak_depth = DEPTH_W'(peak_depth);
    return sla;
  endfunction

  // Profile 0 has an overhead of 10. ONUs 1 to 4 use it, with eqd 30, 0, 20, 50.
  function automatic gdb_ref_tables base_tables();
    gdb_ref_tables tables;
    tables = new();
    tables.cfg.enable = 1;
    tables.cfg.cutoff = WORD_W'(CUTOFF);
    tables.cfg.deadline = WORD_W'(DEADLINE);
    tables.cfg.eqd_max = EQD_W'(EQD_MAX);
    tables.cfg.min_grant = 4;
    tables.cfg.report_words = 2;
    tables.cfg.mgmt_words = 3;
    tables.cfg.poll_log2 = 9;
    tables.cfg.assured_poll_log2 = 9;
    tables.cfg.probe_words = 6;
    tables.cfg.poll_slots = 1;
    tables.cfg.stale_frames = 2;
    tables.cfg.wake_threshold = '1;
    tables.profile[0].guard = 4;
    tables.profile[0].preamble = 4;
    tables.profile[0].delimiter = 2;
    for (int o = 1; o <= 4; o++) begin
      tables.onu[o].enable  = 1;
      tables.onu[o].profile = 0;
    end
    return tables;
  endfunction

  function automatic gdb_ref_model new_model(gdb_ref_tables tables);
    gdb_ref_model model;
    onu_live_t    live;
    int           eqd   [5];
    model = new(1, FRAME);
    model.commit_walk_cycles = 0;
    model.set_tables(0, tables);
    eqd = '{0, 30, 0, 20, 50};
    for (int o = 1; o <= 4; o++) begin
      live = '0;
      live.ranged = 1;
      live.power = POWER_ACTIVE;
      live.eqd = EQD_W'(eqd[o]);
      model.port[0].live[o] = live;
    end
    return model;
  endfunction

  function automatic longint unsigned frame_cycle(int count, int position);
    return longint'(11) + longint'(count - 1) * FRAME + position;
  endfunction

  // Runs the framer's pulses and the model up to a cycle
  function automatic void run_to(gdb_ref_model model, longint unsigned cycle);
    for (longint t = model.now + 1; t <= longint'(cycle); t++) begin
      if (t >= 10 && (t - 10) % FRAME == 0) model.frame_sync(0, t);
      model.advance(t);
    end
  endfunction

  function automatic report_t make_report(int alloc, int occupancy, int tag);
    report_t word;
    word = '0;
    word.alloc = ALLOC_W'(alloc);
    word.occupancy = OCC_W'(occupancy);
    word.rx_tag = TAG_W'(tag);
    return word;
  endfunction

  function automatic burst_event_t make_event(int kind, int onu, int tag, int value_a,
                                              int alloc = 0, int value_b = 0);
    burst_event_t word;
    word = '0;
    word.kind = 4'(kind);
    word.onu = ONU_W'(onu);
    word.alloc = ALLOC_W'(alloc);
    word.rx_tag = TAG_W'(tag);
    word.value_a = WORD_W'(value_a);
    word.value_b = 24'(value_b);
    return word;
  endfunction

  // ===========================================================================
  // Bucket function and worked examples of the solve
  // ===========================================================================

  function automatic void test_buckets();
    // b = 2 * (px - pw) + ax - aw + 15
    check_value(gdb_ref_solve::bucket(900, 1), 34, "bucket(900, 1)");
    check_value(gdb_ref_solve::bucket(4, 3), 16, "bucket(4, 3)");
    check_value(gdb_ref_solve::bucket(700, 2), 31, "bucket(700, 2)");
    check_value(gdb_ref_solve::bucket(1, 255), 0, "bucket(1, 255)");
    check_value(gdb_ref_solve::bucket(65535, 1), 46, "bucket(65535, 1)");
    check_value(gdb_ref_solve::bucket_value(0), 0, "Bfx(0)");
    check_value(gdb_ref_solve::bucket_value(1), 1, "Bfx(1)");
    check_value(gdb_ref_solve::bucket_value(3), 2, "Bfx(3)");
    check_value(gdb_ref_solve::bucket_value(2), 2, "Bfx(2)");
    check_value(gdb_ref_solve::bucket_value(32), 65536, "Bfx(32)");
    check_value(gdb_ref_solve::bucket_value(5), 5, "Bfx(5)");
    check_value(gdb_ref_solve::bucket_value(29), 20480, "Bfx(29)");
    check_value(gdb_ref_solve::bucket_value(30), 32768, "Bfx(30)");
  endfunction

  function automatic gdb_ref_walk_t walk_item(int alloc, int onu, int demand, bit poll,
                                              sla_entry_t sla, int assured_tokens, int peak_tokens,
                                              int charge, bit mgmt_req);
    gdb_ref_walk_t item;
    item.alloc = alloc;
    item.onu = onu;
    item.demand = demand;
    item.poll = poll;
    item.stale = 0;
    item.sla = sla;
    item.assured_tokens = assured_tokens;
    item.peak_tokens = peak_tokens;
    item.eligible = 1;
    item.charge = charge;
    item.mgmt_req = mgmt_req;
    return item;
  endfunction

  function automatic gdb_ref_solve example_solve(longint free_capacity);
    gdb_ref_solve solver;
    solver = new();
    solver.cfg = '0;
    solver.cfg.min_grant = 4;
    solver.cfg.mgmt_words = 3;
    solver.cfg.report_words = 2;
    solver.cfg.probe_words = 6;
    solver.cfg.poll_slots = 1;
    solver.free_capacity = free_capacity;
    solver.extra_slots = 200;
    solver.frame_tag = 5;
    return solver;
  endfunction

  function automatic void test_example_1();
    gdb_ref_solve solver;
    longint       grants [6];
    solver = example_solve(1201);
    // ONU 3 (h 10), ONU 7 (overhead 20 + mgmt 3), ONU 9 (h 10)
    solver.walk.push_back(walk_item(
                          20, 3, 500, 0, make_sla(3, 1, 2, 1, 100, 1000, 0, 0), 150, 600, 10, 0));
    solver.walk.push_back(walk_item(21, 3, 900, 0, make_sla(3, 2, 1, 1, 0, 0, 0, 0), 0, 2000, 10, 0
                          ));
    solver.walk.push_back(walk_item(40, 7, 300, 0, make_sla(7, 1, 4, 1, 0, 0, 0, 0), 0, 2000, 23, 1
                          ));
    solver.walk.push_back(walk_item(41, 7, 0, 1, make_sla(7, 2, 1, 1, 0, 0, 0, 0), 0, 2000, 23, 1));
    solver.walk.push_back(walk_item(60, 9, 2, 0, make_sla(9, 2, 3, 1, 0, 0, 0, 0), 0, 2000, 10, 0));
    solver.walk.push_back(walk_item(61, 9, 700, 0, make_sla(9, 2, 2, 1, 0, 0, 0, 0), 0, 2000, 10, 0
                          ));
    solver.run();

    // a 100, c 50, x 350 for entry 20; pg 2 for entry 41; dm 4 for entry 60
    check_value(solver.entry[0].a, 100, "example 1: a of 20");
    check_value(solver.entry[0].c, 50, "example 1: c of 20");
    check_value(solver.entry[0].x, 350, "example 1: x of 20");
    check_value(solver.entry[3].pg, 2, "example 1: poll grant of 41");
    check_value(solver.entry[4].x, 4, "example 1: x of 60");
    // G = 100 + 2 = 102, C = 10 + 23 + 10 = 43, P = 1201 - 145 = 1056
    check_value(solver.guaranteed, 102, "example 1: G");
    check_value(solver.onu_charges, 43, "example 1: C");
    check_value(solver.pool, 1056, "example 1: P");
    check_value(solver.demand_na, 650, "example 1: Dn");
    check_value(solver.demand_be, 1604, "example 1: Db");
    // Q = 1056 - 50 - 650 = 356, b* = 29, L = floor(256 * 352 / 3) = 30037
    check_value(solver.level_pool, 356, "example 1: Q");
    check_value(solver.level_bucket, 29, "example 1: b*");
    check_value(solver.level, 30037, "example 1: L");
    check_value(solver.entry[1].t, 117, "example 1: t of 21");
    check_value(solver.entry[5].t, 234, "example 1: t of 61");
    check_value(solver.leftover, 1, "example 1: R0");
    grants = '{500, 118, 300, 2, 4, 234};
    foreach (grants[i]) begin
      check_value(solver.entry[i].gf, grants[i], $sformatf("example 1: grant %0d", i));
    end
    check_value(solver.records.size(), 6, "example 1: records");
    check_value(solver.records[2].mgmt, 1, "example 1: mgmt on entry 40");
    check_value(solver.records[0].mgmt | solver.records[3].mgmt | solver.records[4].mgmt, 0,
                "example 1: no other mgmt");
    check(solver.records[2].onu_first && !solver.records[2].onu_last && solver.records[3].onu_last,
          "example 1: ONU 7 group marks");
    check(solver.records[5].last, "example 1: last record");
    check(!solver.entry[3].unlink, "example 1: marked entry 41 stays linked");
  endfunction

  function automatic void test_example_2();
    gdb_ref_solve solver;
    solver = example_solve(280);
    // Entry 1: rate 50, tokens 200, demand 400 gives a 50, c 150, x 200
    solver.walk.push_back(walk_item(
                          1, 1, 400, 0, make_sla(1, 1, 1, 1, 50, 1000, 0, 0), 200, 400, 10, 0));
    solver.walk.push_back(walk_item(2, 2, 100, 0, make_sla(2, 1, 1, 1, 0, 0, 0, 0), 0, 1000, 13, 1
                          ));
    solver.walk.push_back(walk_item(3, 3, 60, 0, make_sla(3, 0, 1, 1, 60, 1000, 0, 0), 60, 0, 10, 0
                          ));
    solver.run();
    // G = 50 + 60 = 110, C = 10 + 13 + 10 = 33, P = 137 < K = 150
    check_value(solver.guaranteed, 110, "example 2: G");
    check_value(solver.onu_charges, 33, "example 2: C");
    check_value(solver.pool, 137, "example 2: P");
    check(!solver.catch_up_whole, "example 2: catch-up in walk order");
    check_value(solver.entry[0].s, 137, "example 2: catch-up part");
    // ONU 2 hands back 13, filled into entry 1 (room 213)
    check_value(solver.leftover, 13, "example 2: R0");
    check_value(solver.entry[0].gf, 200, "example 2: grant 1");
    check_value(solver.entry[1].gf, 0, "example 2: grant 2");
    check_value(solver.entry[2].gf, 60, "example 2: grant 3");
    check_value(solver.records.size(), 2, "example 2: records");
  endfunction

  // Fill of section 8.7 on hand-made Count results
  function automatic void fill_case(longint leftover, longint expect_50, longint expect_60,
                                    longint expect_80, string name);
    gdb_ref_solve  solver;
    gdb_ref_work_t work;
    int            onus   [3];
    longint        rooms  [3];
    int            charges[3];
    solver = example_solve(0);
    onus = '{5, 6, 8};
    rooms = '{8, 30, 50};
    charges = '{10, 13, 6};
    foreach (onus[i]) begin
      work = '{default: 0};
      work.alloc = (i == 0) ? 50 : (i == 1) ? 60 : 80;
      work.onu = onus[i];
      work.work = 1;
      work.x = rooms[i];
      work.charge = charges[i];
      work.tier = TIER_BEST_EFFORT;
      solver.entry.push_back(work);
      solver.walk.push_back(
          walk_item(
          work.alloc, onus[i], 0, 0, make_sla(onus[i], 2, 1, 1, 0, 0, 0, 0), 0, 0, charges[i], 0));
    end
    // Entry 50 belongs to a granted ONU
    solver.entry[0].gb = 5;
    solver.entry[0].a = 5;
    solver.onu_granted[5] = 1;
    solver.leftover = leftover;
    solver.grant_phase();
    check_value(solver.entry[0].f, expect_50, {name, ": fill of 50"});
    check_value(solver.entry[1].f, expect_60, {name, ": fill of 60"});
    check_value(solver.entry[2].f, expect_80, {name, ": fill of 80"});
  endfunction

  function automatic void test_example_3();
    // R0 25: 8 to entry 50 (R 17), ONU 6 charged 13 (R 4), 4 to entry 60
    fill_case(25, 8, 4, 0, "example 3, R0 25");
    // R0 20: 8 to entry 50 (R 12), ONU 6 passed over (12 - 13 < 4), ONU 8 charged 6, 6 words
    fill_case(20, 8, 0, 6, "example 3, R0 20");
  endfunction

  // ===========================================================================
  // Second-review cases, end to end
  // ===========================================================================

  // Receive offset: start = r + eqd_max - eqd[o]
  function automatic void test_receive_offset();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    tables = base_tables();
    tables.sla[100] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[101] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);

    // Reports in frame 1, before its cutoff
    model.report(0, make_report(100, 40, 0), frame_cycle(1, 5));
    model.report(0, make_report(101, 30, 0), frame_cycle(1, 6));
    run_to(model, frame_cycle(1, DEADLINE));

    // ONU 1 burst: header 10, r = 10, start 10 + 100 - 30 = 80
    // ONU 3 burst: header 10 after 50, r = 60, start 60 + 100 - 20 = 140
    expected.push_back(dynamic_grant(100, 1, 80, 40, 1, 0, 1, 1, 2));
    expected.push_back(dynamic_grant(101, 3, 140, 30, 1, 0, 1, 1, 2));
    expect_list(model, expected, 0, 2, "receive offset");

    // Both drained, so the next walk unlinks them and the list is empty
    run_to(model, frame_cycle(2, DEADLINE));
    expect_no_list(model, "receive offset, drained");
    check_value(model.port[0].onu_ring.size(), 0, "receive offset: ring empty");
  endfunction

  // Leftover fill: a sharing ONU is charged its overhead from the leftover
  function automatic gdb_ref_tables fill_tables();
    gdb_ref_tables tables;
    tables = base_tables();
    // Fixed window of allocation 200 (ONU 4) over [500, 2000) in every frame
    tables.sla[200] = make_sla(4, 0, 1, 1, 0, 0, 0, 0);
    tables.sla[200].fixed_words = 1490;
    tables.window[0].enable = 1;
    tables.window[0].kind = WINDOW_FIXED;
    tables.window[0].alloc = 200;
    tables.window[0].onu = 4;
    tables.window[0].start = 500;
    tables.window[0].size = 1500;
    // 130 assured (ONU 1), 140 and 150 best effort (ONUs 2 and 3)
    tables.sla[130] = make_sla(1, 0, 1, 1, 100, 700, 0, 0);
    tables.sla[140] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[150] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    return tables;
  endfunction

  function automatic void test_leftover_fill(ref gdb_ref_model kept);
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    tables = fill_tables();
    model  = new_model(tables);
    kept   = model;

    // Walk order ONU 2, ONU 3, ONU 1
    model.report(0, make_report(140, 50, 0), frame_cycle(1, 5));
    model.report(0, make_report(150, 50, 0), frame_cycle(1, 6));
    model.report(0, make_report(130, 700, 0), frame_cycle(1, 7));
    run_to(model, frame_cycle(1, DEADLINE));

    // F = 2000 - 1500 - 1 * (10 + 3 + 4 - 1) = 484. G = 100 + 10, C = 20, P = 354.
    // K = 600 > P: catch-up 354 to entry 130, both tiers nothing.
    // R0 = 354 - 354 + 20 = 20. Fill: ONU 2 charged (20 - 10 >= 4), f = 10.
    // ONU 3 gets nothing (R = 0). Entry 130: 100 + 354 = 454.
    // ONU 2: r = 10, start 10 + 100 - 0 = 110. ONU 1: r = 20 + 10 = 30, start 100.
    // Window: r = 510, start 510 + 100 - 50 = 560, size 1490.
    check_value(model.build[0].solver.free_capacity, 484, "leftover fill: F");
    check_value(model.build[0].solver.leftover, 20, "leftover fill: R0");
    expected.push_back(dynamic_grant(140, 2, 110, 10, 1, 0, 1, 1, 2));
    expected.push_back(dynamic_grant(130, 1, 100, 454, 1, 0, 1, 1, 2));
    expected.push_back(window_grant(200, 4, 560, 1490, 2, 0));
    expect_list(model, expected, 0, 2, "leftover fill");
  endfunction

  // ONU mismatch: an allocation walked under another ONU is unlinked and cleared
  function automatic void test_onu_mismatch();
    gdb_ref_tables tables;
    gdb_ref_tables moved;
    gdb_ref_model  model;
    grant_t        expected[$];
    tables = base_tables();
    // Peak bucket of 100, refilled by 50 a frame
    tables.sla[160] = make_sla(1, 2, 1, 1, 0, 0, 50, 100);
    model = new_model(tables);

    model.report(0, make_report(160, 1000, 0), frame_cycle(1, 5));
    run_to(model, frame_cycle(1, DEADLINE));
    // x = min(1000, 100) = 100, start 10 + 100 - 30 = 80
    expected.push_back(dynamic_grant(160, 1, 80, 100, 1, 0, 1, 1, 2));
    expect_list(model, expected, 0, 2, "mismatch, before");
    check_value(model.demand(0, 160), 900, "mismatch: demand after write-back");

    // The commit moves 160 to ONU 2 at the start of frame 2
    moved = tables.copy();
    moved.sla[160].onu = 2;
    model.commit(0, moved, frame_cycle(1, DEADLINE + 10));
    run_to(model, frame_cycle(2, DEADLINE));
    expect_no_list(model, "mismatch, walked under ONU 1");
    check_value(model.demand(0, 160), 0, "mismatch: demand cleared");
    check_value(model.port[0].inflight[160], 0, "mismatch: in-flight cleared");
    check(!model.port[0].linked[160], "mismatch: unlinked");

    // A report relinks it under ONU 2: tokens 100 - 100 + 50 + 50 = 100 at frame 4
    model.report(0, make_report(160, 30, 2), frame_cycle(3, 5));
    run_to(model, frame_cycle(3, DEADLINE));
    expected.delete();
    // ONU 2, eqd 0: r = 10, start 110
    expected.push_back(dynamic_grant(160, 2, 110, 30, 1, 0, 1, 1, 4));
    expect_list(model, expected, 0, 4, "mismatch, relinked");
  endfunction

  // Polls of a sleeping ONU wait for its wake window, one poll slot a frame
  function automatic void test_sleep_polls();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    onu_live_t     live;
    tables = base_tables();
    tables.cfg.poll_log2 = 2;
    tables.cfg.assured_poll_log2 = 2;
    // ONU 3 sleeps, wake windows where n mod 4 = 1
    tables.onu[3].wake_log2 = 2;
    tables.onu[3].wake_phase = 1;
    tables.sla[170] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[171] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    live = model.port[0].live[3];
    live.power = POWER_SLEEP;
    model.set_onu_live(0, 3, live, 1);

    // Count 2 links 170 (170 mod 4 = 2) with a mark. n = 3: ONU 3 not eligible.
    run_to(model, frame_cycle(2, DEADLINE));
    expect_no_list(model, "sleep polls, frame 3");
    check(model.port[0].linked[170] && model.port[0].poll_mark[170],
          "sleep polls: mark kept while asleep");

    // Count 3 links 171. n = 4: 170 still asleep, 171 polled with report_words 2.
    // ONU 1: r = 10, start 10 + 100 - 30 = 80
    run_to(model, frame_cycle(3, DEADLINE));
    expected.push_back(dynamic_grant(171, 1, 80, 2, 1, 0, 1, 1, 4));
    expect_list(model, expected, 0, 4, "sleep polls, frame 4");

    // n = 5 is a wake window: 170 polled. ONU 3: r = 10, start 10 + 100 - 20 = 90
    run_to(model, frame_cycle(4, DEADLINE));
    expected.delete();
    expected.push_back(dynamic_grant(170, 3, 90, 2, 1, 0, 1, 1, 5));
    expect_list(model, expected, 0, 5, "sleep polls, frame 5");
    check(!model.port[0].poll_mark[170], "sleep polls: mark cleared by the write-back");

    // n = 6: nothing left to grant
    run_to(model, frame_cycle(5, DEADLINE));
    expect_no_list(model, "sleep polls, frame 6");
  endfunction

  // Rotation to the first allocation left out for want of a list entry
  function automatic void test_rotation();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    tables = base_tables();
    tables.cfg.poll_slots = 0;
    // 254 assured allocations that never report leave X = 256 - 254 = 2
    for (int a = 256; a < 510; a++) tables.sla[a] = make_sla(4, 0, 1, 1, 1, 10, 0, 0);
    tables.sla[101] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[102] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[103] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[104] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);

    model.report(0, make_report(101, 20, 0), frame_cycle(1, 5));
    model.report(0, make_report(102, 20, 0), frame_cycle(1, 6));
    model.report(0, make_report(103, 20, 0), frame_cycle(1, 7));
    model.report(0, make_report(104, 20, 0), frame_cycle(1, 8));
    run_to(model, frame_cycle(1, DEADLINE));
    // 101 and 102 take the two entries, 103 is the first left out
    check_value(model.build[0].solver.extra_slots, 2, "rotation: X");
    check(model.build[0].solver.left_out && model.build[0].solver.left_out_alloc == 103,
          "rotation: 103 left out first");
    // ONU 1: 101 at r = 10 (start 80), 102 at r = 30 (start 100)
    expected.push_back(dynamic_grant(101, 1, 80, 20, 1, 0, 1, 0, 2));
    expected.push_back(dynamic_grant(102, 1, 100, 20, 1, 0, 0, 1, 2));
    expect_list(model, expected, 0, 2, "rotation, frame 2");

    // Next walk starts at 103 in ONU 1: 103, 101 and 102 (unlinked), then 104
    // ONU 1: 103 at r = 10 (start 80). ONU 2: r = 30 + 10 = 40, start 140.
    run_to(model, frame_cycle(2, DEADLINE));
    expected.delete();
    expected.push_back(dynamic_grant(103, 1, 80, 20, 1, 0, 1, 1, 3));
    expected.push_back(dynamic_grant(104, 2, 140, 20, 1, 0, 1, 1, 3));
    expect_list(model, expected, 0, 3, "rotation, frame 3");
  endfunction

  // Without a left-out entry the head moves to the first walked ONU after the
  // old head that is still in the ring
  function automatic void test_rotation_unlink();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    tables = base_tables();
    tables.sla[10] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[20] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[30] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);

    // Ring 1, 2, 3. Allocation 10 is linked, then reports an empty buffer.
    model.report(0, make_report(10, 20, 0), frame_cycle(1, 5));
    model.report(0, make_report(10, 0, 0), frame_cycle(1, 6));
    model.report(0, make_report(20, 20, 0), frame_cycle(1, 7));
    model.report(0, make_report(30, 20, 0), frame_cycle(1, 8));
    run_to(model, frame_cycle(1, DEADLINE));
    // The walk unlinks 10 (d = 0, no mark), so ONU 1 leaves the ring.
    // ONU 2 at r = 10, start 10 + 100 - 0 = 110. ONU 3 at r = 30 + 10 = 40,
    // start 40 + 100 - 20 = 120.
    expected.push_back(dynamic_grant(20, 2, 110, 20, 1, 0, 1, 1, 2));
    expected.push_back(dynamic_grant(30, 3, 120, 20, 1, 0, 1, 1, 2));
    expect_list(model, expected, 0, 2, "rotation after unlink, frame 2");
    // Old head ONU 1, next in walk order still linked: ONU 2 (not ONU 3)
    check_value(model.port[0].onu_ring.size(), 2, "rotation after unlink: ring size");
    check_value(model.port[0].onu_ring[0], 2, "rotation after unlink: head is ONU 2");

    // Both report again through their frame 2 grants (tag 2, written whole).
    // The walk runs 2, 3, so the bursts keep their places: starts 110, 120.
    model.report(0, make_report(20, 20, 2), frame_cycle(2, 5));
    model.report(0, make_report(30, 20, 2), frame_cycle(2, 6));
    run_to(model, frame_cycle(2, DEADLINE));
    expected.delete();
    expected.push_back(dynamic_grant(20, 2, 110, 20, 1, 0, 1, 1, 3));
    expected.push_back(dynamic_grant(30, 3, 120, 20, 1, 0, 1, 1, 3));
    expect_list(model, expected, 0, 3, "rotation after unlink, frame 3");
    // Walk 2, 3: the head moves on to ONU 3
    check_value(model.port[0].onu_ring[0], 3, "rotation: head advances to ONU 3");

    // Walk 3, 2 with the old head ONU 3 unlinked: the next is ONU 2
    model.report(0, make_report(30, 0, 3), frame_cycle(3, 5));
    model.report(0, make_report(20, 20, 3), frame_cycle(3, 6));
    run_to(model, frame_cycle(3, DEADLINE));
    expected.delete();
    expected.push_back(dynamic_grant(20, 2, 110, 20, 1, 0, 1, 1, 4));
    expect_list(model, expected, 0, 4, "rotation after unlink, frame 4");
    check_value(model.port[0].onu_ring.size(), 1, "rotation: ring of one");
    check_value(model.port[0].onu_ring[0], 2, "rotation: head is ONU 2");

    // Ring 2, 3 with head 2 and ONU 3 unlinked: no other ONU remains, so the
    // old head ONU 2 starts the next walk
    model.report(0, make_report(30, 20, 4), frame_cycle(4, 5));
    model.report(0, make_report(30, 0, 4), frame_cycle(4, 6));
    model.report(0, make_report(20, 20, 4), frame_cycle(4, 7));
    run_to(model, frame_cycle(4, DEADLINE));
    check_value(model.port[0].onu_ring.size(), 1, "rotation: ONU 3 unlinked again");
    check_value(model.port[0].onu_ring[0], 2, "rotation: old head ONU 2 kept");
  endfunction

  // In-flight tag rule of a report
  function automatic void test_inflight_tag();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    tables = base_tables();
    tables.sla[180] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);

    model.report(0, make_report(180, 100, 0), frame_cycle(1, 5));
    // Held over the freeze, carried by the grant of frame 1 (tag 1), which is
    // earlier than the in-flight tag 2: 150 - 100 = 50 once the list is out
    model.report(0, make_report(180, 150, 1), frame_cycle(1, 60));
    run_to(model, frame_cycle(1, DEADLINE));
    expected.push_back(dynamic_grant(180, 1, 80, 100, 1, 0, 1, 1, 2));
    expect_list(model, expected, 0, 2, "in-flight, frame 2");
    check_value(model.demand(0, 180), 50, "in-flight: held report less the in-flight grant");
    check_value(model.port[0].inflight[180], 100, "in-flight: grant kept");

    // Tag 10 is not earlier than 2 ((2 - 10) mod 16 = 8): written whole when
    // it leaves the FIFO in the next cycle
    model.report(0, make_report(180, 77, 10), frame_cycle(1, DEADLINE + 5));
    run_to(model, frame_cycle(1, DEADLINE + 6));
    check_value(model.demand(0, 180), 77, "in-flight: tag distance 8 writes R");
    check_value(model.port[0].inflight[180], 0, "in-flight: used grant dropped");

    // Carried by the in-flight grant itself (tag 2): written whole, then granted
    model.report(0, make_report(180, 70, 2), frame_cycle(2, 5));
    run_to(model, frame_cycle(2, DEADLINE));
    expected.delete();
    expected.push_back(dynamic_grant(180, 1, 80, 70, 1, 0, 1, 1, 3));
    expect_list(model, expected, 0, 3, "in-flight, frame 3");
  endfunction

  // ===========================================================================
  // Placement rules
  // ===========================================================================

  function automatic grant_record_t record(int alloc, int onu, int words, bit report, bit mgmt,
                                           bit first, bit last_of_onu, bit last);
    grant_record_t item;
    item = '0;
    item.alloc = ALLOC_W'(alloc);
    item.onu = ONU_W'(onu);
    item.words = WORD_W'(words);
    item.report = report;
    item.mgmt = mgmt;
    item.onu_first = first;
    item.onu_last = last_of_onu;
    item.last = last;
    return item;
  endfunction

  function automatic gdb_ref_place placement(gdb_ref_tables tables, int frame_count);
    gdb_ref_place place;
    place = new(FRAME);
    place.tables = tables;
    place.live = new[ONUS_PER_PORT];
    place.eligible = new[ONUS_PER_PORT];
    place.hint_words = new[ALLOCS_PER_PORT];
    foreach (place.live[o]) begin
      place.live[o] = '0;
      place.eligible[o] = 1;
    end
    place.frame_count = frame_count;
    return place;
  endfunction

  function automatic void check_entry(list_entry_t entry, int alloc, int rx, int size, bit report,
                                      bit mgmt, bit first, bit last, bit placeholder, string name);
    check_value(entry.grant.alloc, alloc, {name, ": alloc"});
    check_value(entry.rx_position, rx, {name, ": receive position"});
    check_value(entry.grant.start, rx + EQD_MAX, {name, ": start"});
    check_value(entry.grant.size, size, {name, ": size"});
    check_value(entry.grant.report, report, {name, ": report"});
    check_value(entry.grant.mgmt, mgmt, {name, ": mgmt"});
    check_value(entry.grant.first_of_burst, first, {name, ": first of burst"});
    check_value(entry.grant.last_of_burst, last, {name, ": last of burst"});
    check_value(entry.placeholder, placeholder, {name, ": placeholder"});
  endfunction

  function automatic void test_placement();
    gdb_ref_tables tables;
    gdb_ref_place  place;
    tables = base_tables();
    // Window 0: fixed, allocation 200 of ONU 4, [100, 200), every frame.
    // Window 1: fixed, allocation 201 of ONU 4, [300, 340), period 2 phase 1.
    // Window 2: latency-critical, allocation 202 of ONU 4, [400, 500), every frame.
    tables.sla[200] = make_sla(4, 0, 1, 0, 0, 0, 0, 0);
    tables.sla[201] = make_sla(4, 0, 1, 0, 0, 0, 0, 0);
    tables.sla[202] = make_sla(4, 0, 1, 0, 0, 0, 0, 0);
    tables.window[0] = '{
        enable: 1,
        kind: WINDOW_FIXED,
        alloc: 200,
        onu: 4,
        start: 100,
        size: 100,
        default: 0
    };
    tables.window[1] = '{
        enable: 1,
        kind: WINDOW_FIXED,
        alloc: 201,
        onu: 4,
        start: 300,
        size: 40,
        period_log2: 1,
        phase: 1,
        default: 0
    };
    tables.window[2] = '{
        enable: 1,
        kind: WINDOW_LC,
        alloc: 202,
        onu: 4,
        start: 400,
        size: 100,
        default: 0
    };

    // Frame 2: window 1 is free space. Hint of 30 for the latency-critical window.
    place = placement(tables, 2);
    place.hint_words[202] = 30;
    place.records.push_back(record(10, 1, 80, 1, 0, 1, 1, 0));
    place.records.push_back(record(11, 2, 20, 1, 1, 1, 1, 0));
    place.records.push_back(record(12, 3, 250, 1, 1, 1, 1, 1));
    place.run();
    // ONU 1: header 10, r 10, fits (90 <= 100), cursor 90
    // ONU 2: header 10 + 3, r 103 > 100, a = -3: moved with its slot past window 0,
    //        then placeholder of window 1, r = 200 + 13 = 213, fits
    // ONU 3: header 13, r 246, 246 + 250 > 400, a = 154: cut at 400, rest 96, past the
    //        latency-critical window, r = 500 + 10 = 510
    check_value(place.entries.size(), 7, "placement: entries");
    check_entry(place.entries[0], 10, 10, 80, 1, 0, 1, 1, 0, "placement: ONU 1");
    check_entry(place.entries[1], 200, 110, 90, 0, 0, 1, 1, 0, "placement: window 0");
    check_entry(place.entries[2], 201, 310, 30, 0, 0, 1, 1, 1, "placement: window 1 free");
    check_entry(place.entries[3], 11, 213, 20, 1, 1, 1, 1, 0, "placement: ONU 2 moved");
    check_entry(place.entries[4], 12, 246, 154, 0, 1, 1, 1, 0, "placement: ONU 3 cut");
    check_entry(place.entries[5], 202, 410, 30, 0, 0, 1, 1, 0, "placement: LC window");
    check_entry(place.entries[6], 12, 510, 96, 1, 0, 1, 1, 0, "placement: ONU 3 rest");
    check(!place.truncated && !place.overflow, "placement: no fault");

    // Frame 3: window 1 reserved. Cut of 3 words is a move, raise to min_grant.
    place = placement(tables, 3);
    place.records.push_back(record(10, 1, 87, 0, 0, 1, 1, 0));
    place.records.push_back(record(13, 1, 5, 1, 0, 0, 1, 0));
    place.records.push_back(record(14, 2, 30, 1, 0, 1, 1, 1));
    place.run();
    // ONU 1: r 10, 87 words to 97. Record 13 continues at 97, 97 + 5 > 100, a = 3 < 4:
    //        moved past window 0 into a new burst, r = 210, cursor 215
    // ONU 2: r 225, 225 + 30 = 255 <= 300, fits
    // Window 1 reserved at 300, written after; LC window without hint is a placeholder
    check_value(place.entries.size(), 6, "placement 2: entries");
    check_entry(place.entries[0], 10, 10, 87, 0, 0, 1, 1, 0, "placement 2: ONU 1");
    check_entry(place.entries[1], 200, 110, 90, 0, 0, 1, 1, 0, "placement 2: window 0");
    check_entry(place.entries[2], 13, 210, 5, 1, 0, 1, 1, 0, "placement 2: ONU 1 moved");
    check_entry(place.entries[3], 14, 225, 30, 1, 0, 1, 1, 0, "placement 2: ONU 2");
    check_entry(place.entries[4], 201, 310, 30, 0, 0, 1, 1, 0, "placement 2: window 1");
    check_entry(place.entries[5], 202, 410, 0, 0, 0, 1, 1, 1, "placement 2: LC no hint");

    // A cut whose rest is below min_grant is raised to it
    place = placement(tables, 2);
    place.records.push_back(record(15, 1, 88, 1, 0, 1, 1, 1));
    place.run();
    // r 10, 98 > 100? no: 10 + 88 = 98 fits. Use 92: a = 90, rest 2 raised to 4
    check_entry(place.entries[0], 15, 10, 88, 1, 0, 1, 1, 0, "placement 3: fits");
    place = placement(tables, 2);
    place.records.push_back(record(15, 1, 92, 1, 0, 1, 1, 1));
    place.run();
    check_entry(place.entries[0], 15, 10, 90, 0, 0, 1, 1, 0, "placement 3: cut");
    check_entry(place.entries[3], 15, 210, 4, 1, 0, 1, 1, 0, "placement 3: rest raised");
  endfunction

  // ===========================================================================
  // Discovery, ranging, hints, estimate and staleness
  // ===========================================================================

  function automatic void test_discovery();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    grant_t        grant;
    burst_event_t  result;
    tables = base_tables();
    tables.cfg.discovery_period = 2;
    tables.cfg.serial_offset = 1500;
    tables.cfg.serial_size = 100;
    tables.cfg.ranging_offset = 1500;
    tables.cfg.ranging_size = 50;
    tables.cfg.ranging_timeout = 1;
    check(tables.place_discovery(FRAME), "discovery: placed");
    check_value(tables.cfg.serial_start, 1500, "discovery: serial start");
    check_value(tables.cfg.ranging_start, 1600, "discovery: ranging after serial");
    tables.onu[5].enable = 1;
    tables.sla[190] = make_sla(5, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);

    // ONU 5 is not ranged: its report links it but it gets nothing
    model.ranging_command(0, 5, 1);
    model.report(0, make_report(190, 25, 0), frame_cycle(1, 5));
    run_to(model, frame_cycle(1, DEADLINE));
    // Serial: start 1500 + 100, ranging: start 1600 + 100, profile of ONU 5
    grant = '0;
    grant.start = 1600;
    grant.size = 100;
    grant.first_of_burst = 1;
    grant.last_of_burst = 1;
    grant.kind = GRANT_SERIAL;
    grant.frame_tag = 2;
    expected.push_back(grant);
    grant.onu   = 5;
    grant.start = 1700;
    grant.size  = 50;
    grant.kind  = GRANT_RANGING;
    expected.push_back(grant);
    expect_list(model, expected, 0, 2, "discovery, frame 2");
    check(model.port[0].ranging_active, "discovery: ranging in progress");

    // Result during frame 2: eqd 40, ranged. Frame 3 is not a discovery frame.
    result = '0;
    result.kind = EVENT_RANGING;
    result.onu = 5;
    result.value_b = 40;
    run_to(model, frame_cycle(2, 10));
    model.burst_event(0, result, frame_cycle(2, 11));
    run_to(model, frame_cycle(2, DEADLINE));
    check(model.port[0].live[5].ranged, "discovery: ranged");
    expected.delete();
    // r = 10, start 10 + 100 - 40 = 70
    expected.push_back(dynamic_grant(190, 5, 70, 25, 1, 0, 1, 1, 3));
    expect_list(model, expected, 0, 3, "discovery, frame 3");

    // Frame 4 is a discovery frame with no ranging command
    run_to(model, frame_cycle(3, DEADLINE));
    expected.delete();
    grant = '0;
    grant.start = 1600;
    grant.size = 100;
    grant.first_of_burst = 1;
    grant.last_of_burst = 1;
    grant.kind = GRANT_SERIAL;
    grant.frame_tag = 4;
    expected.push_back(grant);
    expect_list(model, expected, 0, 4, "discovery, frame 4");
  endfunction

  function automatic void test_hints();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    hint_t         word;
    tables = base_tables();
    // Latency-critical window of allocation 210 (ONU 1) at [300, 400)
    tables.sla[210] = make_sla(1, 0, 1, 0, 0, 0, 0, 0);
    tables.sla[210].fixed_words = 90;
    tables.window[0] = '{
        enable: 1,
        kind: WINDOW_LC,
        alloc: 210,
        onu: 1,
        start: 300,
        size: 100,
        default: 0
    };
    model = new_model(tables);

    word = '0;
    word.alloc = 210;
    word.words = 50;
    model.hint(word, frame_cycle(1, 10));
    // In the cutoff cycle: belongs to the next cutoff
    word.words = 200;
    model.hint(word, frame_cycle(1, CUTOFF));
    // Hint for an allocation without a window is dropped
    word.alloc = 211;
    model.hint(word, frame_cycle(1, 20));
    run_to(model, frame_cycle(1, DEADLINE));
    // r = 310, start 310 + 100 - 30 = 380, size min(50, 90)
    expected.push_back(window_grant(210, 1, 380, 50, 2, 0));
    expect_list(model, expected, 0, 2, "hints, frame 2");

    run_to(model, frame_cycle(2, DEADLINE));
    expected.delete();
    expected.push_back(window_grant(210, 1, 380, 90, 3, 0));
    expect_list(model, expected, 0, 3, "hints, frame 3 clamped");

    run_to(model, frame_cycle(3, DEADLINE));
    expect_no_list(model, "hints, frame 4 without a hint");
  endfunction

  function automatic void test_estimate();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    burst_event_t  usage;
    tables = base_tables();
    tables.sla[220] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    model = new_model(tables);
    usage = '0;
    usage.kind = EVENT_USAGE;
    usage.alloc = 220;
    usage.onu = 1;
    // 0 -> 128 -> 192 -> 152, as in the traffic monitor example
    usage.value_a = 8;
    usage.value_b = 8;
    model.burst_event(0, usage, 5);
    model.burst_event(0, usage, 6);
    usage.value_a = 12;
    usage.value_b = 2;
    model.burst_event(0, usage, 7);
    model.advance(6);
    check_value(model.port[0].estimate[220], 192, "estimate: two full grants");
    model.advance(7);
    check_value(model.port[0].estimate[220], 152, "estimate: partly used grant");
    // Taken at 5, leaves the FIFO at 6, written at the end of 9, offered and
    // taken at 11, out of the ingress FIFO at 12
    model.advance(11);
    check(!model.port[0].linked[220], "estimate: no activation before its offer");
    model.advance(12);
    check(model.port[0].linked[220], "estimate: activation links");
    // Malformed: used above granted
    usage.value_a = 4;
    usage.value_b = 5;
    model.burst_event(0, usage, 8);
    model.advance(8);
    check_value(model.port[0].estimate[220], 152, "estimate: malformed event dropped");
  endfunction

  function automatic void stale_case(int stale_frames, bit granted, string name);
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    onu_live_t     live;
    tables = base_tables();
    tables.cfg.stale_frames = 8'(stale_frames);
    // ONU 3 sleeps, wake windows where n mod 4 = 1
    tables.onu[3].wake_log2 = 2;
    tables.onu[3].wake_phase = 1;
    tables.sla[230] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    live = model.port[0].live[3];
    live.power = POWER_SLEEP;
    model.set_onu_live(0, 3, live, 1);
    // Stamp 1. Cutoff of frame 4 (n = 5) sees an age of 3.
    model.report(0, make_report(230, 40, 0), frame_cycle(1, 5));
    run_to(model, frame_cycle(4, DEADLINE));
    if (granted) begin
      // ONU 3: r = 10, start 10 + 100 - 20 = 90
      expected.push_back(dynamic_grant(230, 3, 90, 40, 1, 0, 1, 1, 5));
      expect_list(model, expected, 0, 5, name);
    end else begin
      expect_no_list(model, name);
      check(!model.port[0].linked[230], {name, ": stale entry unlinked"});
    end
  endfunction

  function automatic void test_staleness();
    stale_case(3, 1, "staleness, limit 3");
    stale_case(2, 0, "staleness, limit 2");
  endfunction

  // A move before a burst opens idles up to h + m + min_grant - 1 words, which
  // the split reserve of the free capacity covers
  function automatic void test_split_reserve();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    onu_live_t     live;
    tables = base_tables();
    tables.sla[200] = make_sla(4, 0, 1, 1, 0, 0, 0, 0);
    tables.sla[200].fixed_words = 90;
    tables.window[0] = '{
        enable: 1,
        kind: WINDOW_FIXED,
        alloc: 200,
        onu: 4,
        start: 1000,
        size: 100,
        default: 0
    };
    tables.sla[110] = make_sla(1, 2, 255, 1, 0, 0, 0, 10000);
    tables.sla[120] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    live = model.port[0].live[2];
    live.mgmt_req = 1;
    model.set_onu_live(0, 2, live, 1);

    model.report(0, make_report(110, 975, 0), frame_cycle(1, 5));
    model.report(0, make_report(120, 889, 0), frame_cycle(1, 6));
    run_to(model, frame_cycle(1, DEADLINE));
    // F = 2000 - 100 - (10 + 3 + 4 - 1) = 1884, C = 10 + 13, P = 1861 < Db = 1864.
    // Buckets b(975, 255) = 19 and b(889, 1) = 34, b* = 34 (380672 <= 476416),
    // L = 256 * (1861 - 975) = 226816, t = 975 and floor(226816 / 256) = 886.
    // ONU 1: r 10, ends at 985. ONU 2: header 13, r 998, a = 2 < 4: moved with its
    // slot past the window, r = 1100 + 13 = 1113, ends at 1999.
    check_value(model.build[0].solver.free_capacity, 1884, "split reserve: F");
    check_value(model.build[0].solver.level_bucket, 34, "split reserve: b*");
    check(!model.build[0].place.truncated, "split reserve: no truncation");
    check_value(model.warnings, 0, "split reserve: no placer fault");
    expected.push_back(dynamic_grant(110, 1, 80, 975, 1, 0, 1, 1, 2));
    expected.push_back(window_grant(200, 4, 1010 + 100 - 50, 90, 2, 0));
    expected.push_back(dynamic_grant(120, 2, 1213, 886, 1, 1, 1, 1, 2));
    expect_list(model, expected, 0, 2, "split reserve");
  endfunction

  // Waking by backlog and by the host, and the end of the awake state
  // A report taken in cycle r leaves the FIFO in r + 1 and is written, with
  // its wake, in r + 2. A host power write in that cycle is applied first,
  // so the ONU ends awake, and one a cycle later clears the flag.
  function automatic void wake_and_host_write_case(int offset, bit awake, string name);
    gdb_ref_tables tables;
    gdb_ref_model  model;
    onu_live_t     live;
    longint        taken;
    tables = base_tables();
    tables.cfg.wake_threshold = 100;
    tables.sla[240] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    live = model.port[0].live[3];
    live.power = POWER_SLEEP;
    model.set_onu_live(0, 3, live, 1);
    taken = frame_cycle(1, 20);
    model.report(0, make_report(240, 500, 0), taken);
    model.set_onu_live_word(0, 3, 1, 32'(POWER_DOZE), taken + offset);
    run_to(model, taken + 5);
    check_value(model.port[0].live[3].awake, awake, name);
  endfunction

  // A report taken in the frame start cycle waits behind the sweep, which
  // links allocation 2 and ends in s + 2. The report is written, with its
  // wake, in s + 4 at the earliest and s + 20 at the latest. A doze write
  // without a wake request in s + 4 leaves the ONU awake, one after s + 20
  // clears it, and one between leaves the order open until the awake flag
  // is read.
  function automatic void power_window_case(int offset, bit open, bit read_awake, bit awake,
                                            string name);
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    onu_live_t       live;
    longint unsigned start;
    tables = base_tables();
    tables.cfg.wake_threshold = 100;
    tables.sla[240] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[2] = make_sla(4, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    live = model.port[0].live[3];
    live.power = POWER_SLEEP;
    model.set_onu_live(0, 3, live, 1);
    start = frame_cycle(2, 0);
    model.report(0, make_report(240, 500, 0), start);
    model.set_onu_live_word(0, 3, 1, 32'(POWER_DOZE), start + 4 + offset);
    run_to(model, start + 4 + offset);
    check_value(model.port[0].sweep_end, start + 2, {name, ": sweep end"});
    check((model.awake_open_until(0, 3) >= 0) == open, {name, ": order open"});
    if (open) begin
      check_value(model.awake_open_until(0, 3), start + 20, {name, ": last wake cycle"});
      check(model.awake_read(0, 3, read_awake), {name, ": awake read allowed"});
    end
    check_value(model.port[0].live[3].awake, awake, name);
    check_value(model.awake_unresolved, 0, {name, ": resolved before the cutoff"});
  endfunction

  function automatic void test_wake();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    onu_live_t     live;
    tables = base_tables();
    tables.cfg.wake_threshold = 100;
    tables.onu[3].wake_log2 = 2;
    tables.onu[3].wake_phase = 1;
    tables.sla[240] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    live = model.port[0].live[3];
    live.power = POWER_SLEEP;
    model.set_onu_live(0, 3, live, 1);
    wake_and_host_write_case(2, 1, "wake: host write in the write cycle comes first");
    wake_and_host_write_case(3, 0, "wake: host write a cycle later clears it");
    power_window_case(0, 0, 0, 1, "wake window: write at the earliest wake");
    power_window_case(1, 1, 1, 1, "wake window: write a cycle later, wake after it");
    power_window_case(5, 1, 0, 0, "wake window: write five cycles later, wake before it");
    power_window_case(17, 0, 0, 0, "wake window: write after the latest wake");

    // 500 > 100 wakes ONU 3, so it is granted in frame 2 (r 10, start 90)
    model.report(0, make_report(240, 500, 0), frame_cycle(1, 5));
    run_to(model, frame_cycle(1, DEADLINE));
    expected.push_back(dynamic_grant(240, 3, 90, 500, 1, 0, 1, 1, 2));
    expect_list(model, expected, 0, 2, "wake, frame 2");
    check(model.port[0].live[3].awake, "wake: awake after frame 2");

    // Still awake for frames 3 and 4, and frame 5 is a wake window whose
    // write-back ends the awake state
    for (int frame = 2; frame <= 4; frame++) begin
      model.report(0, make_report(240, 50, frame), frame_cycle(frame, 5));
      run_to(model, frame_cycle(frame, DEADLINE));
      expected.delete();
      expected.push_back(dynamic_grant(240, 3, 90, 50, 1, 0, 1, 1, frame + 1));
      expect_list(model, expected, 0, frame + 1, $sformatf("wake, frame %0d", frame + 1));
    end
    check(!model.port[0].live[3].awake, "wake: cleared by the wake window");
    model.report(0, make_report(240, 50, 5), frame_cycle(5, 5));
    run_to(model, frame_cycle(5, DEADLINE));
    expect_no_list(model, "wake, frame 6 asleep");

    // Host wake request with the power word: granted in frame 7
    model.set_onu_live_word(0, 3, 1, 32'h0000_0102, frame_cycle(6, 3));
    run_to(model, frame_cycle(6, DEADLINE));
    check(model.port[0].live[3].awake, "wake: host request");
    expected.delete();
    expected.push_back(dynamic_grant(240, 3, 90, 50, 1, 0, 1, 1, 7));
    expect_list(model, expected, 0, 7, "wake, frame 7");
    // Word 1 with power active clears awake
    model.set_onu_live_word(0, 3, 1, 32'h0000_0100, frame_cycle(7, 3));
    run_to(model, frame_cycle(7, 4));
    check(!model.port[0].live[3].awake, "wake: active power clears awake");
  endfunction

  // ===========================================================================
  // Configuration copy, hint checks, activation order and ranging timing
  // ===========================================================================

  // Frame 2 starts at cycle s = frame_cycle(2, 0) with the swap, SLA entry a is
  // copied in cycle s + 4 + a and window w in cycle s + 4 + w. The sweep of
  // frame 2 waits for the last SLA word in cycle s + 515, and the report words
  // accepted from s on wait behind it.
  function automatic void test_copy();
    gdb_ref_tables tables;
    gdb_ref_tables moved;
    gdb_ref_model  model;
    grant_t        expected[$];
    hint_t         word;
    tables = base_tables();
    tables.sla[160] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[210] = make_sla(3, 0, 1, 0, 0, 0, 0, 0);
    model = new_model(tables);
    moved = tables.copy();
    moved.sla[160].onu = 2;
    moved.window[0] = '{
        enable: 1,
        kind: WINDOW_LC,
        alloc: 210,
        onu: 3,
        start: 300,
        size: 100,
        default: 0
    };
    model.commit(0, moved, frame_cycle(1, 10));

    // Checked in s + 4, before window 0 is copied but in the copy: stored
    // without the check
    word = '0;
    word.alloc = 210;
    word.words = 20;
    model.hint(word, frame_cycle(2, 3));
    run_to(model, frame_cycle(2, 4));
    check(model.port[0].hint_stored[210] && model.expected_event_total(0, EVENT_HINT_DROPPED) == 0,
          "copy: hint before the window copy stored without the check");

    // Accepted before the copy of entry 160 (cycle s + 164), applied after it
    model.report(0, make_report(160, 40, 0), frame_cycle(2, 10));
    run_to(model, frame_cycle(2, 20));
    check(!model.port[0].linked[160], "copy: report waits for the copy");
    check(model.port[0].copying && model.port[0].sweep_pending(), "copy: sweep waits for the copy");

    // The cutoff at position 50 comes before the copy ends, and its walk
    // waits for the sweep and the report, which take ONU 2. The window gets
    // its hint: r = 310, start 310 + 100 - 20 = 390. 160 under ONU 2: r 10,
    // start 110.
    run_to(model, frame_cycle(2, DEADLINE));
    check(model.port[0].linked[160] && model.port[0].linked_onu[160] == 2,
          "copy: report linked under ONU 2");
    expected.push_back(dynamic_grant(160, 2, 110, 40, 1, 0, 1, 1, 3));
    expected.push_back(window_grant(210, 3, 390, 20, 3, 0));
    expect_list(model, expected, 0, 3, "copy, new ONU");

    // The next report keeps it there
    model.report(0, make_report(160, 40, 3), frame_cycle(3, 20));
    run_to(model, frame_cycle(3, DEADLINE));
    expected.delete();
    expected.push_back(dynamic_grant(160, 2, 110, 40, 1, 0, 1, 1, 4));
    expect_list(model, expected, 0, 4, "copy, next frame");
  endfunction

  // Checks the ONU of an allocation's grant in a list, or that it has none
  function automatic void expect_grant_onu(gdb_ref_list list, int alloc, int onu, string name);
    int found;
    found = -1;
    foreach (list.grants[i]) if (list.grants[i].alloc == alloc) found = i;
    if (onu < 0) begin
      check(found < 0, $sformatf("%s: no grant for %0d", name, alloc));
    end else if (found < 0) begin
      check(0, $sformatf("%s: grant for %0d", name, alloc));
    end else begin
      check_value(list.grants[found].onu, onu, $sformatf("%s: ONU of %0d", name, alloc));
    end
  endfunction

  // Polls of a swap frame. With poll_log2 = 2, count 2 makes 2, 6 and 10 due.
  // The bank moves 2 from ONU 1 to ONU 2 and 10 from ONU 1 to ONU 4, and
  // keeps 6 on ONU 3. 10 was linked by a report before the swap, so the sweep
  // leaves it, and the walk finds it under ONU 1 and unlinks it. The sweep
  // waits for the last SLA copy word in cycle s + 515, and with the cutoff at
  // position 50 the walk waits for it.
  function automatic void sweep_swap_case(int cutoff, string name);
    gdb_ref_tables tables;
    gdb_ref_tables moved;
    gdb_ref_model  model;
    gdb_ref_list   list;
    longint        swap_cycle;
    tables = base_tables();
    tables.cfg.cutoff = WORD_W'(cutoff);
    tables.cfg.poll_log2 = 2;
    tables.cfg.assured_poll_log2 = 2;
    tables.cfg.poll_slots = 4;
    tables.sla[2]  = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[6]  = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[10] = make_sla(1, 2, 1, 1, 0, 0, 0, 100);
    model = new_model(tables);
    moved = tables.copy();
    moved.sla[2].onu  = 2;
    moved.sla[10].onu = 4;
    model.commit(0, moved, frame_cycle(1, 10));

    // 10 keeps 900 words of demand after its grant of 100
    model.report(0, make_report(10, 1000, 0), frame_cycle(1, 5));
    run_to(model, frame_cycle(1, DEADLINE));
    expect_grant_onu(model.ready[0], 10, 1, {name, ", before the swap"});
    void'(model.next_list(0, list));

    // A report of 6 with no demand waits behind the sweep
    swap_cycle = frame_cycle(2, 0);
    model.report(0, make_report(6, 0, 2), swap_cycle + 1);
    if (cutoff > 515) begin
      run_to(model, swap_cycle + 514);
      check(model.port[0].copying && model.port[0].sweep_pending() && !model.port[0].linked[2] &&
            !model.port[0].linked[6],
            {name, ": sweep waits to the last copy word"});
      run_to(model, swap_cycle + 515);
      check(!model.port[0].linked[2], {name, ": no link in the last copy word's cycle"});
      run_to(model, swap_cycle + 516);
      check(!model.port[0].sweep_pending(), {name, ": sweep runs after the last copy word"});
      check(model.port[0].linked[2] && model.port[0].linked_onu[2] == 2 &&
            model.port[0].poll_mark[2], {name, ": 2 linked under ONU 2 with a mark"});
      check(model.port[0].linked[6] && model.port[0].linked_onu[6] == 3 &&
            model.port[0].poll_mark[6], {name, ": 6 linked under ONU 3 with a mark"});
      check(model.port[0].linked[10] && model.port[0].linked_onu[10] == 1 &&
            !model.port[0].poll_mark[10], {name, ": 10 left under ONU 1 without a mark"});
    end

    // Polls of report_words under the new ONUs, none for 10
    run_to(model, frame_cycle(2, DEADLINE));
    if (!model.next_list(0, list)) begin
      check(0, {name, ": no list"});
      return;
    end
    check_value(list.frame_count, 3, {name, ": frame"});
    check_value(list.grants.size(), 2, {name, ": entries"});
    expect_grant_onu(list, 2, 2, name);
    expect_grant_onu(list, 6, 3, name);
    expect_grant_onu(list, 10, -1, name);
    check(!model.port[0].linked[10] && model.demand(0, 10) == 0,
          {name, ": 10 unlinked and cleared under its old ONU"});
  endfunction

  // After a reset the port is out of sync, so the commit swaps when its slot
  // ends, 100 cycles before the sync pulse of cycle 4010. The first frame
  // start (4011, count 1) falls in the copy before the words of 401 and 405,
  // so its sweep waits for the last SLA word in cycle 3914 + 511 and links
  // them under ONUs 2 and 3, not under the ONU 0 that reset left in the copy.
  function automatic void sweep_after_reset_case();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    gdb_ref_list   list;
    onu_live_t     live;
    tables = base_tables();
    tables.cfg.cutoff = 700;
    tables.cfg.poll_log2 = 2;
    tables.cfg.assured_poll_log2 = 2;
    tables.cfg.poll_slots = 4;
    tables.sla[401] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[405] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new(1, FRAME);
    model.commit_walk_cycles = 1000;
    for (int o = 1; o <= 4; o++) begin
      live = '0;
      live.ranged = 1;
      live.power = POWER_ACTIVE;
      model.port[0].live[o] = live;
    end
    run_to(model, 2909);
    model.commit(0, tables, 2910);
    run_to(model, 4424);
    check(model.port[0].in_sync && model.port[0].copying && model.port[0].sweep_pending() &&
          !model.port[0].linked[401], "sweep after reset: waits for the copy");
    run_to(model, 4425);
    check(!model.port[0].linked[401], "sweep after reset: no link in the last copy word's cycle");
    run_to(model, 4426);
    check(model.port[0].linked[401] && model.port[0].linked_onu[401] == 2 &&
          model.port[0].linked[405] && model.port[0].linked_onu[405] == 3,
          "sweep after reset: linked under the new ONUs");
    run_to(model, 4011 + DEADLINE);
    if (!model.next_list(0, list)) begin
      check(0, "sweep after reset: no list");
      return;
    end
    check_value(list.frame_count, 2, "sweep after reset: frame");
    expect_grant_onu(list, 401, 2, "sweep after reset");
    expect_grant_onu(list, 405, 3, "sweep after reset");
  endfunction

  // Reports of allocations that the swap of frame 2 moves from ONU 1 to
  // ONU 2. A word that leaves the FIFO by the swap cycle s takes ONU 1, and
  // the walk unlinks it. A word still in the FIFO at the swap pulse waits for
  // the copy and takes ONU 2. With backlog set, a freeze held by hand holds
  // five words and ends in cycle s - 3, so four leave by s and the fifth
  // waits. Without it, the word taken in s - 1 leaves in s and the one taken
  // in s waits.
  function automatic void fifo_at_swap_case(bit backlog, string name);
    gdb_ref_tables tables;
    gdb_ref_tables moved;
    gdb_ref_model  model;
    gdb_ref_list   list;
    longint        swap_cycle;
    int            count;
    tables = base_tables();
    tables.cfg.cutoff = 700;
    count = backlog ? 5 : 2;
    for (int a = 300; a < 300 + count; a++) tables.sla[a] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    moved = tables.copy();
    for (int a = 300; a < 300 + count; a++) moved.sla[a].onu = 2;
    model.commit(0, moved, frame_cycle(1, 10));
    swap_cycle = frame_cycle(2, 0);
    if (backlog) begin
      run_to(model, swap_cycle - 20);
      model.port[0].frozen = 1;
      for (int i = 0; i < count; i++) model.report(0, make_report(300 + i, 40, 1), swap_cycle - 10 + i);
      run_to(model, swap_cycle - 4);
      model.release_freeze(0);
    end else begin
      model.report(0, make_report(300, 40, 1), swap_cycle - 1);
      model.report(0, make_report(301, 40, 1), swap_cycle);
    end
    run_to(model, swap_cycle + 1);
    for (int a = 300; a < 299 + count; a++) begin
      check(model.port[0].linked[a] && model.port[0].linked_onu[a] == 1,
            $sformatf("%s: %0d left the FIFO before the pulse, under ONU 1", name, a));
    end
    check(!model.port[0].linked[299 + count], {name, ": last word held at the pulse"});
    run_to(model, swap_cycle + 517);
    check(model.port[0].linked[299 + count] && model.port[0].linked_onu[299 + count] == 2,
          {name, ": last word applied after the copy under ONU 2"});
    run_to(model, frame_cycle(2, DEADLINE));
    if (!model.next_list(0, list)) begin
      check(0, {name, ": no list"});
      return;
    end
    check_value(list.grants.size(), 1, {name, ": entries"});
    for (int a = 300; a < 299 + count; a++) expect_grant_onu(list, a, -1, name);
    expect_grant_onu(list, 299 + count, 2, name);
  endfunction

  function automatic void test_swap_sweep();
    sweep_swap_case(700, "swap sweep");
    sweep_swap_case(CUTOFF, "swap sweep, cutoff in the copy");
    sweep_after_reset_case();
    fifo_at_swap_case(0, "FIFO at a swap");
    fifo_at_swap_case(1, "FIFO at a swap, backlog");
  endfunction

  // A hint in the cycle before the cutoff counts for it, one in the cutoff cycle not
  function automatic void test_hint_edges();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    hint_t         word;
    tables = base_tables();
    tables.sla[210] = make_sla(1, 0, 1, 0, 0, 0, 0, 0);
    tables.window[0] = '{
        enable: 1,
        kind: WINDOW_LC,
        alloc: 210,
        onu: 1,
        start: 300,
        size: 100,
        default: 0
    };
    model = new_model(tables);
    word = '0;
    word.alloc = 210;
    word.words = 11;
    model.hint(word, frame_cycle(1, CUTOFF - 1));
    word.words = 22;
    model.hint(word, frame_cycle(1, CUTOFF));
    run_to(model, frame_cycle(1, DEADLINE));
    expected.push_back(window_grant(210, 1, 380, 11, 2, 0));
    expect_list(model, expected, 0, 2, "hint edges, frame 2");
    run_to(model, frame_cycle(2, DEADLINE));
    expected.delete();
    expected.push_back(window_grant(210, 1, 380, 22, 3, 0));
    expect_list(model, expected, 0, 3, "hint edges, frame 3");
  endfunction

  // Hints around a swap at the start of frame 2, s = frame_cycle(2, 0), with
  // the cutoff at position 700 and the last SLA copy word in cycle s + 515.
  // 210 has a latency-critical window in both banks, 220 only in the new one
  // and 230 in neither.
  function automatic void test_hint_copy();
    gdb_ref_tables tables;
    gdb_ref_tables moved;
    gdb_ref_model  model;
    grant_t        expected   [$];
    hint_t         word;
    longint        swap_cycle;
    tables = base_tables();
    tables.cfg.cutoff = 700;
    tables.sla[210] = make_sla(1, 0, 1, 0, 0, 0, 0, 0);
    tables.sla[220] = make_sla(3, 0, 1, 0, 0, 0, 0, 0);
    tables.sla[230] = make_sla(4, 0, 1, 0, 0, 0, 0, 0);
    tables.window[0] = '{
        enable: 1,
        kind: WINDOW_LC,
        alloc: 210,
        onu: 1,
        start: 300,
        size: 100,
        default: 0
    };
    model = new_model(tables);
    moved = tables.copy();
    moved.window[1] = '{
        enable: 1,
        kind: WINDOW_LC,
        alloc: 220,
        onu: 3,
        start: 500,
        size: 100,
        default: 0
    };
    model.commit(0, moved, frame_cycle(1, 10));
    swap_cycle = frame_cycle(2, 0);

    // Checked before the cutoff against the old bank: dropped and counted
    word = '0;
    word.alloc = 230;
    word.words = 10;
    model.hint(word, frame_cycle(1, 100));

    // From the cutoff cycle on a hint belongs to the swap frame's cutoff
    word.alloc = 220;
    word.words = 33;
    model.hint(word, frame_cycle(1, 700));
    run_to(model, frame_cycle(1, 701));
    check_value(model.expected_event_total(0, EVENT_HINT_DROPPED), 1,
                "hint copy: checked hint without a window dropped");
    check(model.port[0].hint_stored[220] && model.port[0].hint_store[220] == 33,
          "hint copy: hint of the next cutoff stored without the check");
    run_to(model, frame_cycle(1, DEADLINE));
    expect_no_list(model, "hint copy, frame 2");

    // Checked in the frame start cycle before the pulse, and in the pulse cycle
    word.words = 44;
    model.hint(word, swap_cycle - 1);
    word.alloc = 210;
    word.words = 55;
    model.hint(word, swap_cycle);

    // Checked in the last SLA copy word's cycle, then in the cycle after it
    word.alloc = 230;
    word.words = 20;
    model.hint(word, swap_cycle + 514);
    model.hint(word, swap_cycle + 515);
    run_to(model, swap_cycle + 514);
    check(model.port[0].copying, "hint copy: copy runs to the last SLA word");
    run_to(model, swap_cycle + 515);
    check(model.port[0].hint_stored[230] && model.expected_event_total(0, EVENT_HINT_DROPPED) == 1,
          "hint copy: hint checked in the last copy word's cycle stored without the check");
    run_to(model, swap_cycle + 516);
    check_value(model.expected_event_total(0, EVENT_HINT_DROPPED), 2,
                "hint copy: hint checked after the copy dropped");

    // 210: r = 310, start 310 + 100 - 30 = 380. 220: r = 510, start 510 + 100 - 20 = 590.
    run_to(model, frame_cycle(2, DEADLINE));
    expected.push_back(window_grant(210, 1, 380, 55, 3, 0));
    expected.push_back(window_grant(220, 3, 590, 44, 3, 0));
    expect_list(model, expected, 0, 3, "hint copy, swap frame");
  endfunction

  // Activations held by a freeze are offered lowest index first
  function automatic void test_activation_order();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    burst_event_t  usage;
    tables = base_tables();
    tables.sla[225] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    tables.sla[221] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    model = new_model(tables);
    usage = '0;
    usage.kind = EVENT_USAGE;
    usage.value_a = 8;
    usage.value_b = 8;
    // Both taken during the freeze of frame 1, 225 first
    usage.alloc = 225;
    model.burst_event(0, usage, frame_cycle(1, 100));
    usage.alloc = 221;
    model.burst_event(0, usage, frame_cycle(1, 101));
    run_to(model, frame_cycle(1, DEADLINE + 10));
    check(model.port[0].linked[221] && model.port[0].linked[225], "activation: both linked");
    check(model.port[0].alloc_ring[1].size() == 2 && model.port[0].alloc_ring[1][0] == 221,
          "activation: lowest index first");
    // E = 128 each, demand 8: ONU 1 burst 221 (r 10, start 80) then 225 (r 18, start 88)
    run_to(model, frame_cycle(2, DEADLINE));
    expected.push_back(dynamic_grant(221, 1, 80, 8, 0, 0, 1, 0, 3));
    expected.push_back(dynamic_grant(225, 1, 88, 8, 0, 0, 0, 1, 3));
    expect_list(model, expected, 0, 3, "activation order");
  endfunction

  // Index of an ONU in the ring, -1 when it is not in it
  function automatic int ring_index(gdb_ref_model model, int onu);
    foreach (model.port[0].onu_ring[i]) if (model.port[0].onu_ring[i] == onu) return i;
    return -1;
  endfunction

  // The freeze ends with the write-back, not with the publication. A usage
  // event waits only for the Gather phase, and its activation is offered
  // from two cycles after the deadline.
  function automatic void freeze_case(bit estimate_writeback, string name);
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    burst_event_t    usage;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[225] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    tables.sla[226] = make_sla(3, 2, 1, 0, 0, 0, 0, 10000);
    tables.sla[231] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[232] = make_sla(4, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    model.estimate_writeback = estimate_writeback;
    usage = '0;
    usage.kind = EVENT_USAGE;
    usage.value_a = 8;
    usage.value_b = 8;

    // Frame 1, empty walk. A report in the cutoff cycle is held, and so is
    // a usage event of that cycle, the only cycle of a certain hold when no
    // entry reads an estimate.
    cutoff = frame_cycle(1, CUTOFF);
    model.report(0, make_report(231, 40, 0), cutoff);
    usage.alloc = 225;
    model.burst_event(0, usage, cutoff);
    run_to(model, cutoff);
    check_value(model.port[0].estimate[225], 0, {name, ": usage held in Gather"});
    run_to(model, cutoff + 20);
    check_value(model.demand(0, 231), 0, {name, ": report held"});
    check_value(model.port[0].estimate[225], 128, {name, ": usage applied after the certain hold"});
    run_to(model, cutoff + 200);
    check_value(model.port[0].estimate[225], 128, {name, ": usage applied after Gather"});
    check_value(model.demand(0, 231), estimate_writeback ? 40 : 0, {
                name, ": report applied at the end of the write-back"});
    run_to(model, frame_cycle(1, DEADLINE + 10));
    check(ring_index(model, 2) == 0 && ring_index(model, 1) == 1, {
          name, ": activation after the held report"});

    // Frame 2: the usage event of 226 comes between the cutoff and the
    // deadline, the report of 232 after it. The mark waits for two cycles
    // after the deadline, so the report links first either way.
    cutoff = frame_cycle(2, CUTOFF);
    usage.alloc = 226;
    model.burst_event(0, usage, cutoff + 500);
    model.report(0, make_report(232, 40, 1), cutoff + 520);
    run_to(model, frame_cycle(2, DEADLINE + 1));
    check(ring_index(model, 3) < 0, {name, ": no activation before the deadline ends the hold"});
    run_to(model, frame_cycle(2, DEADLINE + 10));
    check(ring_index(model, 4) >= 0 && ring_index(model, 4) < ring_index(model, 3), {
          name, ": activation after the deadline"});
  endfunction

  // Records held past the deadline: the solve is late, the fallback is
  // published at the deadline, the freeze ends with it and nothing is
  // written back. The stream's fallback mark then only agrees.
  function automatic void records_held_case();
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[231] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[232] = make_sla(4, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    model.auto_publish = 0;
    cutoff = frame_cycle(1, CUTOFF);
    model.report(0, make_report(231, 40, 0), cutoff - 20);
    model.report(0, make_report(232, 30, 0), cutoff + 200);
    run_to(model, cutoff - 1);
    model.records_held(cutoff, DEADLINE - CUTOFF + 64);
    run_to(model, frame_cycle(1, DEADLINE));
    check_value(model.demand(0, 232), 0, "records held: report still held at the deadline");
    check_value(model.expected_event_count(0, EVENT_FALLBACK), 1,
                "records held: fallback counted at the deadline");
    run_to(model, frame_cycle(1, DEADLINE + 1));
    model.list_started(0, 1, frame_cycle(1, DEADLINE + 2));
    run_to(model, frame_cycle(1, DEADLINE + 2));
    check_value(model.demand(0, 231), 40, "records held: no write-back");
    check_value(model.demand(0, 232), 30, "records held: report applied after the fallback");
    check_value(model.warnings, 0, "records held: model warnings");
  endfunction

  function automatic int held_activations(gdb_ref_model model);
    int count;
    foreach (model.port[0].held[i]) count += model.port[0].held[i].kind == REF_ACTIVATION;
    return count;
  endfunction

  // The records are held past the deadline. The mark set in the hold is
  // offered two cycles after the deadline, and the activation then comes
  // behind the held report, which the freeze released at the deadline.
  function automatic void release_while_frozen_case();
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    burst_event_t    usage;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[225] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    tables.sla[232] = make_sla(4, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    model.auto_publish = 0;
    usage = '0;
    usage.kind = EVENT_USAGE;
    usage.alloc = 225;
    usage.value_a = 8;
    usage.value_b = 8;
    cutoff = frame_cycle(1, CUTOFF);
    run_to(model, cutoff - 1);
    model.records_held(cutoff, DEADLINE - CUTOFF + 64);
    model.burst_event(0, usage, cutoff + 100);
    model.report(0, make_report(232, 30, 0), cutoff + 200);
    run_to(model, frame_cycle(1, DEADLINE + 1));
    check_value(held_activations(model), 0, "release while frozen: no offer before d + 2");
    run_to(model, frame_cycle(1, DEADLINE + 2));
    check_value(held_activations(model), 1, "release while frozen: offer taken in d + 2");
    check(!model.port[0].linked[225], "release while frozen: activation held by the freeze");
    run_to(model, frame_cycle(1, DEADLINE + 19));
    model.list_started(0, 1, frame_cycle(1, DEADLINE + 20));
    run_to(model, frame_cycle(1, DEADLINE + 21));
    check(model.port[0].linked[225] && model.port[0].linked[232],
          "release while frozen: both linked at the end of the freeze");
    check(ring_index(model, 4) >= 0 && ring_index(model, 4) < ring_index(model, 1),
          "release while frozen: activation after the held report");
    check_value(model.warnings, 0, "release while frozen: model warnings");
  endfunction

  // Abandoned in the Grant phase: the walk's unlinks stand and no rotation is
  // made, so the head stays at ONU 1 where a completed solve would move it on
  function automatic void abandon_grant_case();
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[10] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[20] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[30] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    model.auto_publish = 0;
    cutoff = frame_cycle(1, CUTOFF);
    model.report(0, make_report(10, 20, 0), frame_cycle(1, 5));
    model.report(0, make_report(20, 20, 0), frame_cycle(1, 6));
    model.report(0, make_report(30, 20, 0), frame_cycle(1, 7));
    model.report(0, make_report(30, 0, 0), frame_cycle(1, 8));
    run_to(model, cutoff - 1);
    model.records_held(cutoff, DEADLINE - CUTOFF + 64);
    run_to(model, frame_cycle(1, DEADLINE + 1));
    model.list_started(0, 1, frame_cycle(1, DEADLINE + 2));
    check(!model.port[0].linked[30], "abandon in Grant: unlink of 30 stands");
    check_value(model.port[0].onu_ring.size(), 2, "abandon in Grant: ring size");
    check_value(model.port[0].onu_ring[0], 1, "abandon in Grant: head stays at ONU 1");
    check_value(model.demand(0, 10), 20, "abandon in Grant: no write-back");

    // The next walk starts at ONU 1 and its solve completes: head to ONU 2
    run_to(model, frame_cycle(2, DEADLINE + 1));
    model.list_started(0, 0, frame_cycle(2, DEADLINE + 2));
    check_value(model.port[0].onu_ring[0], 2, "abandon in Grant: next rotation");
  endfunction

  // Two ports with allocations 10 (ONU 1) and 20 (ONU 2) reporting in frame
  // 1, and port 1's deadline moved to the given word
  function automatic gdb_ref_model two_port_model(int deadline_1);
    gdb_ref_tables tables [2];
    gdb_ref_model  model;
    onu_live_t     live;
    model = new(2, FRAME);
    model.commit_walk_cycles = 0;
    model.auto_publish = 0;
    for (int p = 0; p < 2; p++) begin
      tables[p] = base_tables();
      tables[p].sla[10] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
      tables[p].sla[20] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
      model.set_tables(p, tables[p]);
      for (int o = 1; o <= 4; o++) begin
        live = '0;
        live.ranged = 1;
        live.power = POWER_ACTIVE;
        model.port[p].live[o] = live;
      end
    end
    tables[1].cfg.deadline = WORD_W'(deadline_1);
    model.set_tables(1, tables[1]);
    for (int p = 0; p < 2; p++) begin
      model.report(p, make_report(10, 20, 0), frame_cycle(1, 5));
      model.report(p, make_report(10, 0, 0), frame_cycle(1, 6));
      model.report(p, make_report(20, 20, 0), frame_cycle(1, 7));
    end
    return model;
  endfunction

  // Port 1 is queued behind port 0, whose records are held, and its deadline
  // passes before its walk starts. The dropped solve never walked, so the
  // unlink and the clear of its walk are not made.
  function automatic void abandon_queued_case();
    gdb_ref_model    model;
    longint unsigned cutoff;
    model = two_port_model(CUTOFF + 100);
    cutoff = frame_cycle(1, CUTOFF);
    for (longint t = model.now + 1; t <= longint'(frame_cycle(1, DEADLINE + 1)); t++) begin
      if (t >= 10 && (t - 10) % FRAME == 0) begin
        model.frame_sync(0, t);
        model.frame_sync(1, t);
      end
      if (t == longint'(cutoff)) model.records_held(cutoff, DEADLINE - CUTOFF + 64);
      model.advance(t);
      if (t == longint'(frame_cycle(1, CUTOFF + 101))) model.list_started(1, 1, t);
    end
    model.list_started(0, 1, frame_cycle(1, DEADLINE + 2));
    check(model.port[1].linked[10], "abandon queued: 10 still linked");
    check_value(model.port[1].onu_ring[0], 1, "abandon queued: head stays at ONU 1");
    check(!model.port[0].linked[10], "abandon queued: port 0 walked and unlinked 10");
    check_value(model.port[0].onu_ring[0], 2, "abandon queued: port 0 head left at ONU 2");
  endfunction

  // A late solve whose complete and fallback lists are both empty streams
  // nothing. It is still a missed deadline: the fallback is counted, nothing
  // is written back and the freeze ends at the deadline.
  function automatic void empty_late_case();
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[231] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    model.auto_publish = 0;
    cutoff = frame_cycle(1, CUTOFF);
    model.report(0, make_report(231, 40, 0), cutoff + 200);
    run_to(model, cutoff - 1);
    model.records_held(cutoff, DEADLINE - CUTOFF + 64);
    run_to(model, frame_cycle(1, DEADLINE));
    check(model.build[0].resolved && model.build[0].published_fallback,
          "empty late: fallback published at the deadline");
    check_value(model.expected_event_count(0, EVENT_FALLBACK), 1, "empty late: fallback counted");
    expect_no_list(model, "empty late");
    run_to(model, frame_cycle(1, DEADLINE + 3));
    check_value(model.demand(0, 231), 40, "empty late: held report applied after the deadline");

    // The next solve is not held, and its list is complete
    run_to(model, frame_cycle(2, DEADLINE + 1));
    model.list_started(0, 0, frame_cycle(2, DEADLINE + 2));
    check(model.build[0].resolved && !model.build[0].published_fallback,
          "empty late: next list complete");
    check_value(model.expected_event_count(0, EVENT_FALLBACK), 1,
                "empty late: one fallback in two frames");
    check_value(model.warnings, 0, "empty late: model warnings");
  endfunction

  // Two ports miss together. Port 1 is queued behind port 0, whose records
  // are held, and its deadline comes after port 0's but inside the hold.
  // Port 0 is dropped at its deadline, so port 1 walks then, keeps the
  // unlink of its walk and misses its own deadline too.
  function automatic void two_late_case();
    gdb_ref_model    model;
    longint unsigned cutoff;
    model = two_port_model(DEADLINE + 20);
    cutoff = frame_cycle(1, CUTOFF);
    for (longint t = model.now + 1; t <= longint'(frame_cycle(1, DEADLINE + 30)); t++) begin
      if (t >= 10 && (t - 10) % FRAME == 0) begin
        model.frame_sync(0, t);
        model.frame_sync(1, t);
      end
      if (t == longint'(cutoff)) model.records_held(cutoff, DEADLINE - CUTOFF + 64);
      model.advance(t);
      if (t == longint'(frame_cycle(1, DEADLINE))) begin
        check(model.build[1].walk_start <= longint'(frame_cycle(1, DEADLINE + 1)),
              "two late: port 1 walks once port 0 is dropped");
      end
    end
    for (int p = 0; p < 2; p++) begin
      check(model.build[p].resolved && model.build[p].published_fallback, $sformatf(
            "two late: port %0d published a fallback", p));
      check_value(model.expected_event_count(p, EVENT_FALLBACK), 1, $sformatf(
                  "two late: port %0d fallback counted", p));
      check(!model.port[p].linked[10], $sformatf("two late: port %0d unlinked 10 in its walk", p));
      check_value(model.demand(p, 20), 20, $sformatf("two late: port %0d no write-back", p));
    end
    check_value(model.warnings, 0, "two late: model warnings");
  endfunction

  // Two non-reporting allocations are walked as entries 0 and 1, so a usage
  // event is certainly held up to cycle c + 5 and may be held up to the
  // deadline. The model ends the hold at c + 6, and an estimate read may
  // give the value from before the event until 36 cycles after the deadline.
  function automatic void usage_hold_window_case();
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    burst_event_t    usage;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[221] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    tables.sla[222] = make_sla(2, 2, 1, 0, 0, 0, 0, 10000);
    model = new_model(tables);
    usage = '0;
    usage.kind = EVENT_USAGE;
    usage.value_a = 8;
    usage.value_b = 8;
    usage.alloc = 221;
    model.burst_event(0, usage, frame_cycle(1, 5));
    usage.alloc = 222;
    model.burst_event(0, usage, frame_cycle(1, 6));
    cutoff = frame_cycle(1, CUTOFF);
    run_to(model, cutoff - 1);
    check(model.port[0].linked[221] && model.port[0].linked[222], "hold window: both activated");

    usage.alloc = 221;
    model.burst_event(0, usage, cutoff + 5);
    usage.alloc = 222;
    model.burst_event(0, usage, cutoff + 6);
    run_to(model, cutoff + 5);
    check_value(model.port[0].usage_hold_sure_end, cutoff + 5, "hold window: certain end");
    check_value(model.port[0].estimate[221], 128, "hold window: event of c + 5 held");
    run_to(model, cutoff + 6);
    check_value(model.port[0].estimate[221], 192, "hold window: held event applied at c + 6");
    check_value(model.port[0].estimate[222], 192, "hold window: event of c + 6 applied at once");
    check_value(model.port[0].usage_held_total, 1, "hold window: one event held");
    run_to(model, frame_cycle(1, DEADLINE + 36));
    check(model.estimate_allowed(0, 222, 128) && model.estimate_allowed(0, 222, 192) &&
          !model.estimate_allowed(0, 222, 160), "hold window: reads before and after the event");
    run_to(model, frame_cycle(1, DEADLINE + 37));
    check(!model.estimate_allowed(0, 222, 128) && model.estimate_allowed(0, 222, 192),
          "hold window: only the applied value after the window");
  endfunction

  function automatic void test_freeze_end();
    freeze_case(1, "freeze end");
    freeze_case(0, "freeze to publication");
    usage_hold_window_case();
    records_held_case();
    release_while_frozen_case();
    abandon_grant_case();
    abandon_queued_case();
    empty_late_case();
    two_late_case();
  endfunction

  // Release is judged when the monitor takes the allocation, the cycle
  // before the offer. A usage event taken seven cycles before the cutoff is
  // offered and taken in the cycle before it and linked before the walk. One
  // taken six cycles before is offered in the cutoff cycle and held by the
  // freeze, ahead of a report of the same ONU taken after the cutoff. One
  // taken five cycles before waits for the deadline, behind the report.
  function automatic void release_case(int offset, bit before_walk, bit ahead, string name);
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    burst_event_t    usage;
    longint unsigned cutoff;
    tables = base_tables();
    tables.sla[225] = make_sla(1, 2, 1, 0, 0, 0, 0, 10000);
    tables.sla[226] = make_sla(1, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);
    usage = '0;
    usage.kind = EVENT_USAGE;
    usage.alloc = 225;
    usage.value_a = 8;
    usage.value_b = 8;
    cutoff = frame_cycle(1, CUTOFF);
    model.burst_event(0, usage, longint'(cutoff) + offset);
    model.report(0, make_report(226, 40, 0), cutoff + 10);
    run_to(model, cutoff);
    check_value(model.port[0].linked[225], before_walk, {name, ": linked before the walk"});
    check_value(held_activations(model), offset == -6, {name, ": held in the freeze"});
    run_to(model, frame_cycle(1, DEADLINE + 10));
    check(model.port[0].linked[225] && model.port[0].linked[226], {name, ": both linked"});
    check_value(model.port[0].alloc_ring[1][0] == 225, ahead, {name, ": activation ahead"});
  endfunction

  function automatic void test_activation_release();
    release_case(-7, 1, 1, "release seven before the cutoff");
    release_case(-6, 0, 1, "release six before the cutoff");
    release_case(-5, 0, 0, "release five before the cutoff");
  endfunction

  // Discovery every frame, ranging time-out 1 and ONU 5 enabled
  function automatic gdb_ref_tables ranging_tables();
    gdb_ref_tables tables;
    tables = base_tables();
    tables.cfg.discovery_period = 1;
    tables.cfg.serial_offset = 1500;
    tables.cfg.serial_size = 100;
    tables.cfg.ranging_offset = 1500;
    tables.cfg.ranging_size = 50;
    tables.cfg.ranging_timeout = 1;
    void'(tables.place_discovery(FRAME));
    tables.onu[5].enable = 1;
    return tables;
  endfunction

  // A result taken in the cycle of the (T + 1)-th frame start still counts
  function automatic void ranging_case(int offset, bit ranged, string name);
    gdb_ref_tables tables;
    gdb_ref_model  model;
    burst_event_t  result;
    tables = ranging_tables();
    model = new_model(tables);
    // Written in the cutoff cycle of frame 1, so first taken by frame 2's cutoff
    model.ranging_command(0, 5, frame_cycle(1, CUTOFF));
    run_to(model, frame_cycle(1, DEADLINE));
    check(!model.port[0].ranging_active, {name, ": command not seen in its cutoff cycle"});
    // Published for frame 3, whose start is the first frame start after it
    run_to(model, frame_cycle(2, DEADLINE));
    check(model.port[0].ranging_active, {name, ": ranging in progress"});
    result = '0;
    result.kind = EVENT_RANGING;
    result.onu = 5;
    result.value_b = 40;
    model.burst_event(0, result, frame_cycle(4, 0) + offset);
    run_to(model, frame_cycle(4, 10));
    check_value(model.port[0].live[5].ranged, ranged, {name, ": outcome"});
    check(!model.port[0].ranging_active, {name, ": ranging ended"});
    // Done: delay 40, ONU 5, outcome 1. Time-out: delay 0, outcome 3, and the
    // late result finds no ranging in progress, a burst-event error.
    if (ranged) begin
      check_value(model.expected_ranging_result(0), 40 | (5 << 17) | (1 << 24), {
                  name, ": result register"});
      check_value(model.expected_event_count(0, EVENT_RANGING_DONE), 1, {name, ": done event"});
    end else begin
      check_value(model.expected_ranging_result(0), (5 << 17) | (3 << 24), {
                  name, ": result register"});
      check_value(model.expected_event_count(0, EVENT_RANGING_FAILED), 1, {name, ": failed event"});
      check_value(model.expected_event_count(0, EVENT_BURST_ERROR), 1, {name, ": late result"});
    end
  endfunction

  // A commit after publication raises ranging_timeout from 1 to 4. The
  // ranging keeps T = 1, so a result one cycle after the second frame start
  // is too late.
  function automatic void ranging_swap_case();
    gdb_ref_tables tables;
    gdb_ref_tables longer;
    gdb_ref_model  model;
    burst_event_t  result;
    tables = ranging_tables();
    model = new_model(tables);
    model.commit_walk_cycles = 0;
    model.ranging_command(0, 5, frame_cycle(1, CUTOFF));
    run_to(model, frame_cycle(2, DEADLINE));
    check(model.port[0].ranging_active, "ranging across a swap: in progress");

    longer = tables.copy();
    longer.cfg.ranging_timeout = 4;
    model.commit(0, longer, frame_cycle(2, DEADLINE + 10));
    run_to(model, frame_cycle(3, 10));
    check_value(model.port[0].tables.cfg.ranging_timeout, 4, "ranging across a swap: swapped");

    result = '0;
    result.kind = EVENT_RANGING;
    result.onu = 5;
    result.value_b = 40;
    model.burst_event(0, result, frame_cycle(4, 0) + 1);
    run_to(model, frame_cycle(4, 10));
    check(!model.port[0].live[5].ranged, "ranging across a swap: not ranged");
    check(!model.port[0].ranging_active, "ranging across a swap: ended");
    check_value(model.expected_ranging_result(0), (5 << 17) | (3 << 24),
                "ranging across a swap: result register");
    check_value(model.expected_event_count(0, EVENT_RANGING_FAILED), 1,
                "ranging across a swap: failed event");
  endfunction

  function automatic void test_ranging_timing();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    ranging_case(0, 1, "ranging, result in the time-out cycle");
    ranging_case(1, 0, "ranging, result after the time-out");
    ranging_swap_case();

    // A delay of 200,000 is above EQD_LIMIT (100) and does not fit 17 bits:
    // out of range, the register shows 131,071 and outcome 2
    tables = base_tables();
    tables.cfg.discovery_period = 1;
    tables.cfg.serial_offset = 1500;
    tables.cfg.serial_size = 100;
    tables.cfg.ranging_offset = 1500;
    tables.cfg.ranging_size = 50;
    tables.cfg.ranging_timeout = 2;
    void'(tables.place_discovery(FRAME));
    tables.onu[5].enable = 1;
    model = new_model(tables);
    model.ranging_command(0, 5, 1);
    run_to(model, frame_cycle(2, 10));
    model.burst_event(0, make_event(EVENT_RANGING, 5, 2, 0, 0, 200000), frame_cycle(2, 11));
    run_to(model, frame_cycle(2, 20));
    check(!model.port[0].live[5].ranged, "ranging out of range: not ranged");
    check_value(model.expected_ranging_result(0), 131071 | (5 << 17) | (2 << 24),
                "ranging out of range: result register");
    check_value(model.expected_event_count(0, EVENT_RANGING_FAILED), 1,
                "ranging out of range: failed event");
  endfunction

  // ===========================================================================
  // Fallback and frame timing
  // ===========================================================================

  function automatic void test_fallback();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    grant_t        expected[$];
    onu_live_t     live;
    tables = fill_tables();
    model = new_model(tables);
    model.auto_publish = 0;
    model.estimate_writeback = 0;

    // Frame 2 list: only the window (no reports)
    run_to(model, frame_cycle(1, DEADLINE));
    model.list_started(0, 0, frame_cycle(1, DEADLINE + 2));
    expected.push_back(window_grant(200, 4, 560, 1490, 2, 0));
    expect_list(model, expected, 0, 2, "fallback, good list");

    // Frame 3 misses its deadline. The report is held and its solve dropped.
    model.report(0, make_report(140, 50, 0), frame_cycle(2, 5));
    run_to(model, frame_cycle(2, CUTOFF + 1));
    live = model.port[0].live[4];
    live.eqd = 80;
    model.set_onu_live(0, 4, live, frame_cycle(2, CUTOFF + 10));
    run_to(model, frame_cycle(2, DEADLINE));
    model.list_started(0, 1, frame_cycle(2, DEADLINE + 2));
    // Window from the last good list, start 510 + 100 - 80 = 530, tag 3
    expected.delete();
    expected.push_back(window_grant(200, 4, 530, 1490, 3, 1));
    expect_list(model, expected, 1, 3, "fallback, window re-evaluated");
    check_value(model.demand(0, 140), 50, "fallback: no write-back");

    // ONU 4 switched off: the next fallback streams nothing
    live.power = POWER_OFF;
    model.set_onu_live(0, 4, live, frame_cycle(3, 10));
    run_to(model, frame_cycle(3, DEADLINE));
    model.list_started(0, 1, frame_cycle(3, DEADLINE + 2));
    expect_no_list(model, "fallback, ONU off");
    check_value(model.expected_event_count(0, EVENT_FALLBACK), 2, "fallback: published twice");
  endfunction

  function automatic void test_timer();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    tables = base_tables();
    model  = new_model(tables);
    model.frame_sync(0, 10);
    for (longint t = 0; t <= 11; t++) model.advance(t);
    check_value(model.superframe(0), 1, "timer: frame 1 after the first pulse");
    check_value(model.port[0].position, 0, "timer: position 0 a cycle after the pulse");

    // No more pulses: three carried frames, then sync loss at the fourth wrap
    model.advance(11 + 3 * FRAME);
    check_value(model.superframe(0), 4, "timer: three carried frames");
    check(model.port[0].in_sync, "timer: still in sync");
    model.advance(11 + 4 * FRAME);
    check(!model.port[0].in_sync, "timer: sync lost at the fourth wrap");
    check_value(model.superframe(0), 4, "timer: count held");

    // A misplaced pulse is ignored while in sync, any pulse acquires when out
    model.frame_sync(0, 11 + 4 * FRAME + 100);
    model.advance(11 + 4 * FRAME + 101);
    check(model.port[0].in_sync, "timer: acquired");
    check_value(model.superframe(0), 5, "timer: count after acquisition");
    model.frame_sync(0, 11 + 4 * FRAME + 300);
    model.advance(11 + 4 * FRAME + 301);
    check_value(model.port[0].position, 200, "timer: misplaced pulse ignored");
    // Sync errors: three carried wraps, the wrap that loses sync, the
    // misplaced pulse. The acquisition counts none.
    check_value(model.expected_event_count(0, EVENT_SYNC_ERROR), 5, "timer: sync errors");
    check_value(model.expected_event_count(0, EVENT_SYNC_LOSS), 1, "timer: sync loss");
  endfunction

  // ===========================================================================
  // Invariant checkers
  // ===========================================================================

  function automatic void test_checkers(gdb_ref_model source);
    gdb_check_invariants invariants;
    gdb_ref_model        model;
    gdb_ref_list         list;
    grant_t              broken     [$];
    gdb_ref_view         view;
    int                  found;

    // The good list of the leftover fill case passes
    invariants = new(1, FRAME);
    model = new_model(fill_tables());
    model.report(0, make_report(140, 50, 0), frame_cycle(1, 5));
    model.report(0, make_report(150, 50, 0), frame_cycle(1, 6));
    model.report(0, make_report(130, 700, 0), frame_cycle(1, 7));
    run_to(model, frame_cycle(1, DEADLINE));
    void'(model.next_list(0, list));
    check_value(invariants.check_list(list.grants, list.view), 0, "checker: good list passes");

    // Burst of ONU 1 pushed into the window
    broken = list.grants;
    broken[1].start = broken[1].start + 100;
    found = invariants.check_list(broken, list.view);
    check(found >= 2, "checker: overlap with the window caught");

    // Grant that runs past the frame end
    broken = list.grants;
    broken[1].start = 1700;
    broken[1].size = 500;
    found = invariants.check_list(broken, list.view);
    check(found >= 1, "checker: frame bound caught");
    check(invariants.messages[invariants.messages.size()-1].len() > 0, "checker: message written");

    // Two ONU bursts on top of each other
    broken = list.grants;
    broken[0].start = 100;
    found = invariants.check_list(broken, list.view);
    check(found >= 1, "checker: overlap of two bursts caught");

    // Grant to an ONU that sleeps outside its wake window
    view = list.view;
    view.onu_eligible[2] = 0;
    found = invariants.check_list(list.grants, view);
    check(found >= 1, "checker: ineligible ONU caught");
    view.onu_eligible[2] = 1;

    // Fixed window missed, then moved
    broken = list.grants;
    void'(broken.pop_back());
    found = invariants.check_list(broken, list.view);
    check(found >= 1, "checker: missed window caught");
    broken = list.grants;
    broken[2].start = broken[2].start - 8;
    found = invariants.check_list(broken, list.view);
    check(found >= 1, "checker: moved window caught");

    // Assured allocation 130 backlogged for 8 frames and given nothing
    invariants.reconfigured(0);
    broken = list.grants;
    broken.delete(1);
    view = list.view;
    check(view.backlogged[130], "checker: 130 backlogged in the view");
    found = 0;
    for (int k = 0; k < 8; k++) found += invariants.check_list(broken, view);
    check_value(found, 1, "checker: assured rate short over 8 frames caught");
    invariants.reconfigured(0);
    found = 0;
    for (int k = 0; k < 8; k++) found += invariants.check_list(list.grants, view);
    check_value(found, 0, "checker: assured rate met over 8 frames");
  endfunction

  // Backlogged assured allocations, and the 8-frame check over frames that
  // need not follow each other
  function automatic void test_assured_backlog();
    gdb_ref_tables       tables;
    gdb_ref_model        model;
    gdb_ref_list         list;
    gdb_check_invariants invariants;
    grant_t              short_list [$];
    grant_t              fallback   [$];
    gdb_ref_view         idle;
    onu_live_t           live;
    int                  found;
    tables = base_tables();
    // Rate 100 on every allocation. 130 (ONU 1): depth 150, demand 500.
    // 131 (ONU 2): depth 50. 132 (ONU 3): demand 60. 133 (ONU 4): ONU off.
    tables.sla[130] = make_sla(1, 0, 1, 1, 100, 150, 0, 0);
    tables.sla[131] = make_sla(2, 0, 1, 1, 100, 50, 0, 0);
    tables.sla[132] = make_sla(3, 0, 1, 1, 100, 300, 0, 0);
    tables.sla[133] = make_sla(4, 0, 1, 1, 100, 300, 0, 0);
    model = new_model(tables);
    live = model.port[0].live[4];
    live.power = POWER_OFF;
    model.port[0].live[4] = live;
    model.report(0, make_report(130, 500, 0), frame_cycle(1, 5));
    model.report(0, make_report(131, 500, 0), frame_cycle(1, 6));
    model.report(0, make_report(132, 60, 0), frame_cycle(1, 7));
    model.report(0, make_report(133, 500, 0), frame_cycle(1, 8));
    run_to(model, frame_cycle(1, DEADLINE));
    void'(model.next_list(0, list));
    // 130: d 500 >= 100, tokens 150 >= 100, ONU eligible
    check(list.view.backlogged[130], "backlog: demand and tokens at the rate");
    check_value(list.view.assured_due[130], 100, "backlog: due is the rate");
    // 131: tokens 50 < 100 (depth below rate). 132: d 60 < 100. 133: ONU off.
    check(!list.view.backlogged[131], "backlog: tokens below the rate");
    check(!list.view.backlogged[132], "backlog: demand below the rate");
    check(!list.view.backlogged[133], "backlog: ONU not eligible");
    // 130 gets a = 100 plus catch-up min(500, 150) - 100 = 50
    check_value(list.grants[0].alloc, 130, "backlog: first grant is 130");
    check_value(list.grants[0].size, 150, "backlog: 130 granted a + c");

    // 130 short by 10 words in backlogged frames that alternate with idle
    // frames: 8 backlogged frames owe 800 and carry 8 * 140 = 1120. Shorten
    // to 90: 8 * (90 - 100) = -80, caught once, at the 8th backlogged frame
    // (the 15th list). Idle frames are not backlogged and count for nothing.
    invariants = new(1, FRAME);
    idle = new();
    idle.port = 0;
    idle.tables = list.view.tables;
    idle.eqd_max = list.view.eqd_max;
    idle.live = list.view.live;
    idle.onu_eligible = list.view.onu_eligible;
    idle.ranging_onu = -1;
    short_list = list.grants;
    short_list[0].size = 90;
    found = 0;
    for (int k = 0; k < 15; k++) begin
      if (k % 2 == 0) found += invariants.check_list(short_list, list.view);
      else found += invariants.check_list(short_list, idle);
    end
    check_value(found, 1, "assured: 8 backlogged frames apart, short by 80");

    // Fallback lists are not published complete and never count
    invariants.reconfigured(0);
    fallback = short_list;
    foreach (fallback[i]) fallback[i].fallback = 1;
    found = 0;
    for (int k = 0; k < 9; k++) found += invariants.check_list(fallback, list.view);
    check_value(found, 0, "assured: fallback frames not counted");

    // Any 8 frames: seven with 150 and one with 0 carry 1050 >= 800
    invariants.reconfigured(0);
    found = 0;
    short_list[0].size = 0;
    found += invariants.check_list(short_list, list.view);
    for (int k = 0; k < 8; k++) found += invariants.check_list(list.grants, list.view);
    check_value(found, 0, "assured: one empty frame among eight is made up");
  endfunction

  // Burst supervisor outcomes, malformed input and the port events they pulse
  function automatic void test_supervisor();
    gdb_ref_tables   tables;
    gdb_ref_model    model;
    grant_t          expected[$];
    hint_t           word;
    report_t         bad;
    longint unsigned lost;
    longint unsigned late;
    longint unsigned rogue;
    tables = base_tables();
    tables.cfg.burst_tolerance = 2;
    tables.sla[20] = make_sla(2, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[30] = make_sla(3, 2, 1, 1, 0, 0, 0, 10000);
    tables.sla[40] = make_sla(4, 2, 1, 1, 0, 0, 0, 10000);
    model = new_model(tables);

    // Frame 1 has no governing list: its events are dropped uncounted
    model.report(0, make_report(20, 20, 0), frame_cycle(1, 5));
    model.report(0, make_report(30, 20, 0), frame_cycle(1, 6));
    model.report(0, make_report(40, 20, 0), frame_cycle(1, 7));
    model.burst_event(0, make_event(EVENT_START, 2, 1, 4), frame_cycle(1, 100));
    run_to(model, frame_cycle(1, DEADLINE));
    // Bursts at r = 10, 40, 70 (ONU 4: start 70 + 100 - 50 = 120), each
    // expected to start E = r - preamble 4 - delimiter 2: 4, 34, 64
    expected.push_back(dynamic_grant(20, 2, 110, 20, 1, 0, 1, 1, 2));
    expected.push_back(dynamic_grant(30, 3, 120, 20, 1, 0, 1, 1, 2));
    expected.push_back(dynamic_grant(40, 4, 120, 20, 1, 0, 1, 1, 2));
    expect_list(model, expected, 0, 2, "supervisor, frame 2");

    // Frame 2, T = 2
    model.report(0, make_report(20, 20, 2), frame_cycle(2, 5));
    // ONU 3 at 34: burst 0 (ONU 2) cannot be it and 4 + 2 < 34, so it is lost.
    // Burst 1 is on time (|34 - 34| <= 2).
    model.burst_event(0, make_event(EVENT_START, 3, 2, 34), frame_cycle(2, 100));
    model.burst_event(0, make_event(EVENT_END, 3, 2, 59), frame_cycle(2, 101));
    // ONU 4 at 68 > 64 + 2: late
    model.burst_event(0, make_event(EVENT_START, 4, 2, 68), frame_cycle(2, 102));
    model.burst_event(0, make_event(EVENT_END, 4, 2, 89), frame_cycle(2, 103));
    // A second end of ONU 4 and idle energy: rogue
    model.burst_event(0, make_event(EVENT_END, 4, 2, 95), frame_cycle(2, 104));
    model.burst_event(0, make_event(EVENT_IDLE_ENERGY, 0, 2, 1990), frame_cycle(2, 105));
    // Errors: stale tag 5, a loss that matches nothing, usage with 0 granted,
    // kind 9, a ranging event with no ranging in progress
    model.burst_event(0, make_event(EVENT_START, 2, 5, 4), frame_cycle(2, 106));
    model.burst_event(0, make_event(EVENT_LOSS, 1, 2, 500), frame_cycle(2, 107));
    model.burst_event(0, make_event(EVENT_USAGE, 2, 2, 0, 20, 0), frame_cycle(2, 108));
    model.burst_event(0, make_event(9, 2, 2, 0), frame_cycle(2, 109));
    model.burst_event(0, make_event(EVENT_RANGING, 2, 2, 0, 0, 40), frame_cycle(2, 110));
    // Well formed but unused: usage of a reporting allocation
    model.burst_event(0, make_event(EVENT_USAGE, 2, 2, 10, 20, 5), frame_cycle(2, 111));
    // Malformed report and hint, and a hint without a latency-critical window
    // before the cutoff. The one after the cutoff is stored without the check.
    bad = make_report(20, 5, 2);
    bad.reserved = 1;
    model.report(0, bad, frame_cycle(2, 112));
    word = '0;
    word.alloc = 20;
    word.words = 10;
    model.hint(word, frame_cycle(2, CUTOFF - 10));
    model.hint(word, frame_cycle(2, 113));
    word.reserved_low = 1;
    model.hint(word, frame_cycle(2, 114));
    run_to(model, frame_cycle(2, DEADLINE));
    check_value(model.expected_event_count(0, EVENT_LOST_BURST), 1,
                "supervisor: skipped burst lost");
    check_value(model.expected_event_count(0, EVENT_LATE_BURST), 1, "supervisor: late start");
    check_value(model.expected_event_count(0, EVENT_ROGUE), 2, "supervisor: rogue end and energy");
    check_value(model.expected_event_count(0, EVENT_BURST_ERROR), 5, "supervisor: errors");
    check_value(model.expected_event_count(0, EVENT_MALFORMED_REPORT), 1, "malformed report");
    check_value(model.expected_event_count(0, EVENT_HINT_DROPPED), 1, "hint dropped");
    check_value(model.expected_malformed_hints_total(), 1, "malformed hint");
    check(model.expected_global_irq(), "malformed hint interrupt");

    // Frame 3 governs one burst of ONU 2 at E = 4. A start at 1 is 3 words
    // early: rogue, and the burst stays expected. The loss at 5 matches it.
    model.report(0, make_report(30, 20, 3), frame_cycle(3, 5));
    model.burst_event(0, make_event(EVENT_START, 2, 3, 1), frame_cycle(3, 100));
    model.burst_event(0, make_event(EVENT_END, 2, 3, 30), frame_cycle(3, 101));
    model.burst_event(0, make_event(EVENT_LOSS, 2, 3, 5), frame_cycle(3, 102));
    run_to(model, frame_cycle(3, DEADLINE));

    // Frame 4 governs one burst of ONU 3 at E = 4 that never comes. Idle
    // energy tagged 5 closes frame 4 (lost) and is rogue in frame 5, whose
    // complete list is empty.
    run_to(model, frame_cycle(5, 10));
    model.burst_event(0, make_event(EVENT_IDLE_ENERGY, 0, 5, 700), frame_cycle(5, 11));
    run_to(model, frame_cycle(5, DEADLINE));
    // Lost: ONU 2 twice, ONU 3 once. Late: ONU 4. Rogue: ends of ONU 4, the
    // early start of ONU 2 and two idle energies.
    check_value(model.expected_event_count(0, EVENT_LOST_BURST), 3, "supervisor: lost total");
    check_value(model.expected_event_count(0, EVENT_ROGUE), 4, "supervisor: rogue total");
    check_value(model.expected_event_count(0, EVENT_BURST_ERROR), 5, "supervisor: no new errors");
    model.expected_onu_totals(0, 2, lost, late, rogue);
    check(lost == 2 && late == 0 && rogue == 1, "supervisor: ONU 2 totals");
    model.expected_onu_totals(0, 3, lost, late, rogue);
    check(lost == 1 && late == 0 && rogue == 0, "supervisor: ONU 3 totals");
    model.expected_onu_totals(0, 4, lost, late, rogue);
    check(lost == 0 && late == 1 && rogue == 1, "supervisor: ONU 4 totals");

    // Host view: window words read and clear, counters read and clear,
    // interrupt status bits 8 to 13 set, write 1 to clear
    check_value(model.read_supervisor_word(0, 2, 0), 2, "supervisor window: ONU 2 lost");
    check_value(model.read_supervisor_word(0, 2, 0), 0, "supervisor window: cleared by the read");
    check_value(model.read_supervisor_word(0, 4, 0), 32'h0001_0000,
                "supervisor window: ONU 4 late");
    check_value(model.read_supervisor_word(0, 4, 1), 1, "supervisor window: ONU 4 rogue");
    check_value(model.read_event_count(0, EVENT_LOST_BURST), 3, "EVENT_COUNT[8] read");
    check_value(model.read_event_count(0, EVENT_LOST_BURST), 0, "EVENT_COUNT[8] cleared");
    check_value(model.expected_event_total(0, EVENT_LOST_BURST), 3, "lost since reset");
    check_value(model.expected_irq_status(0), 16'h3F00, "IRQ_STATUS");
    model.irq_status_written(0, 16'h0100);
    check_value(model.expected_irq_status(0), 16'h3E00, "IRQ_STATUS bit 8 cleared");
    check_value(model.read_malformed_hints(), 1, "MALFORMED_HINTS read");
    check_value(model.read_malformed_hints(), 0, "MALFORMED_HINTS cleared");
  endfunction

  // Events inside an open discovery window are dropped uncounted
  // ===========================================================================
  // RAM error correction
  // ===========================================================================

  // Runs the error model alone to a cycle
  function automatic void ecc_run(gdb_ref_ecc ecc, longint cycle);
    ecc.advance(cycle);
  endfunction

  // Sizes of section 18.1, check bits of section 18.2, slot timing of
  // section 18.7, injection of section 18.8 and counting of section 18.9
  function automatic void test_ecc();
    gdb_ref_ecc         ecc;
    longint             words;
    longint             data_bits;
    longint             stored_bits;
    int unsigned        widths      [10] = '{9, 16, 17, 20, 24, 32, 40, 48, 49, 57};
    int unsigned        checks      [10] = '{5, 6, 6, 6, 6, 7, 7, 7, 7, 7};
    logic        [31:0] value;
    bit                 error;
    longint             slot;
    longint             found;

    ecc = new();
    words = 0;
    data_bits = 0;
    stored_bits = 0;
    for (int unsigned ram = 0; ram < gdb_ref_ecc::INSTANCES; ram++) begin
      words += ecc.words(ram);
      for (int unsigned l = 0; l < ecc.lanes(ram); l++) begin
        data_bits += longint'(ecc.words(ram)) * ecc.data_bits(ram, l);
        stored_bits += longint'(ecc.words(ram)) * ecc.codeword_bits(ram, l);
      end
    end
    check_value(words, 46848, "ecc: words of all instances");
    check_value(data_bits, 1531904, "ecc: data bits of all instances");
    check_value(stored_bits, 1881088, "ecc: stored bits of all instances");
    foreach (widths[i]) begin
      check_value(gdb_ref_ecc::check_bits(widths[i]), checks[i], $sformatf(
                  "ecc: check bits of a %0d-bit lane", widths[i]));
    end
    check_value(ecc.codeword_bits(gdb_ref_ecc::LIST_FIRST, 0), 56, "ecc: list lane 0");
    check_value(ecc.codeword_bits(gdb_ref_ecc::LIST_FIRST, 1), 55, "ecc: list lane 1");

    // Reset values and slot timing
    value = ecc.host_read(gdb_ref_ecc::SCRUB_INTERVAL, error);
    check_value(value, 75937, "ecc: SCRUB_INTERVAL at reset");
    value = ecc.host_read(gdb_ref_ecc::GLOBAL_IRQ_MASK, error);
    check_value(value, 4, "ecc: GLOBAL_IRQ_MASK at reset");
    check_value(ecc.next_slot(0), INIT_SWEEP_CYCLES + 75937, "ecc: first slot after reset");
    check_value(ecc.interval() * 4096, 311037952, "ecc: one hint RAM pass at the reset value");
    check(!ecc.host_write(gdb_ref_ecc::SCRUB_INTERVAL, 2, 1000), "ecc: interval write taken");
    check_value(ecc.next_slot(1000), 1005, "ecc: interval 2 acts as 4 from the cycle after");
    check(!ecc.host_write(gdb_ref_ecc::SCRUB_INTERVAL, 0, 1001), "ecc: interval 0 taken");
    check_value(ecc.next_slot(1001), -1, "ecc: interval 0 grants no slot");

    // Refusals and busy
    void'(ecc.host_write(gdb_ref_ecc::ECC_TARGET, gdb_ref_ecc::target_value(66, 0, 7), 1002));
    check(ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h8000_000E, 1003), "ecc: link bit 14 refused");
    check(ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h8001_0303, 1004), "ecc: equal bits refused");
    check(!ecc.pending, "ecc: a refused start is not pending");
    check(!ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h8001_0D00, 1005), "ecc: link bits 0, 13");
    check(ecc.pending, "ecc: start pending with interval 0");
    check(ecc.host_write(gdb_ref_ecc::ECC_TARGET, 0, 1006), "ecc: target busy");
    check(ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h1, 1007), "ecc: command busy");
    check(!ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h4000_0000, 1008), "ecc: cancel taken");
    check(!ecc.pending, "ecc: cancel ends the command");
    value = ecc.host_read(gdb_ref_ecc::ECC_INJECT, error);
    check_value(value, 32'h0001_0D00, "ecc: cancel stores nothing");

    // A double flip, found by the scrub, counted and kept; a single one
    // corrected and written back
    check(!ecc.host_write(gdb_ref_ecc::SCRUB_INTERVAL, 8, 1010), "ecc: interval 8");
    check(!ecc.host_write(gdb_ref_ecc::ECC_TARGET, gdb_ref_ecc::target_value(66, 0, 3), 1012),
          "ecc: target link word 3");
    check(!ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h8001_0D00, 1013), "ecc: start again");
    ecc_run(ecc, 1019);
    check(ecc.pending, "ecc: pending before the slot");
    ecc_run(ecc, 1020);
    check(ecc.pending, "ecc: pending until the write reaches the array in s + 2");
    ecc_run(ecc, 1021);
    check(!ecc.pending, "ecc: done at the end of the cycle of the write");
    check(ecc.lane_state(66, 3, 0) == gdb_ref_ecc::LANE_UNCORRECTABLE, "ecc: two flips stored");
    check_value(ecc.scrub_position(66), 0, "ecc: the injection slot keeps the scrub address");
    slot = ecc.scrub_reaches(66, 3, 1022);
    check_value(slot, 1019 + 4 * 8, "ecc: scrub reaches word 3 in the fourth slot after");
    ecc_run(ecc, slot + 2);
    check_value(ecc.uncorrectable[gdb_ref_ecc::GROUP_OCCUPANCY], 1,
                "ecc: counted at the end of s + 2");
    check(ecc.first_valid && ecc.first_instance == 66 && ecc.first_word == 3, "ecc: first error");
    check_value(ecc.scrub_writes, 0, "ecc: an uncorrectable word is not written");
    check_value(ecc.irq_bits(), 3'b100, "ecc: uncorrectable interrupt");

    // Clear in the cycle of the next count of the same word
    found = ecc.scrub_reaches(66, 3, slot + 2) + 2;
    check(!ecc.host_write(gdb_ref_ecc::ECC_CLEAR, 1, found), "ecc: clear");
    ecc_run(ecc, found);
    check_value(ecc.uncorrectable[gdb_ref_ecc::GROUP_OCCUPANCY], 1, "ecc: count after the clear");

    // Same flips again leave the word clean
    check(!ecc.host_write(gdb_ref_ecc::ECC_INJECT, 32'h8001_0D00, found + 1), "ecc: take out");
    ecc_run(ecc, found + 20);
    check(ecc.lane_state(66, 3, 0) == gdb_ref_ecc::LANE_CLEAN, "ecc: flips taken out");

    // A table word bad in copy 1 and the shared copy, readable in copy 0,
    // repaired in both, with the lowest instance then lane as first error
    check(!ecc.host_write(gdb_ref_ecc::ECC_CLEAR, 1, found + 21), "ecc: clear before tie");
    ecc.store(gdb_ref_ecc::ONU_SHARED, 20, 0, 128'h3);
    ecc.store(gdb_ref_ecc::ONU_COPY1, 20, 3, 128'h5);
    ecc.store(gdb_ref_ecc::ONU_COPY1, 20, 2, 128'h9);
    ecc.store(gdb_ref_ecc::ONU_COPY0, 20, 1, 128'h1);
    slot = ecc.scrub_reaches(gdb_ref_ecc::ONU_COPY0, 20, found + 22);
    ecc_run(ecc, slot + 8);
    check_value(ecc.uncorrectable[gdb_ref_ecc::GROUP_TABLES], 3, "ecc: three bad table lanes");
    check_value(ecc.corrected[gdb_ref_ecc::GROUP_TABLES], 1, "ecc: one corrected table lane");
    check(
        ecc.first_instance == gdb_ref_ecc::ONU_COPY1 && ecc.first_lane == 2 && ecc.first_word == 20,
        "ecc: tie goes to copy 1 lane 2");
    check_value(ecc.scrub_writes, 3, "ecc: three copies written");
    check_value(ecc.latent_errors(), 0, "ecc: table repaired");
  endfunction

  function automatic void test_supervisor_discovery();
    gdb_ref_tables tables;
    gdb_ref_model  model;
    tables = base_tables();
    tables.cfg.discovery_period = 2;
    tables.cfg.serial_offset = 1500;
    tables.cfg.serial_size = 100;
    tables.cfg.ranging_offset = 1500;
    tables.cfg.ranging_size = 50;
    tables.cfg.ranging_timeout = 1;
    void'(tables.place_discovery(FRAME));
    tables.onu[5].enable = 1;
    model = new_model(tables);
    model.ranging_command(0, 5, 1);
    run_to(model, frame_cycle(1, DEADLINE));
    // Frame 2 opens serial [1500, 1599] and ranging [1600, 1649]
    model.burst_event(0, make_event(EVENT_START, 3, 2, 1500), frame_cycle(2, 100));
    model.burst_event(0, make_event(EVENT_START, 3, 2, 1649), frame_cycle(2, 101));
    model.burst_event(0, make_event(EVENT_START, 3, 2, 1650), frame_cycle(2, 102));
    model.burst_event(0, make_event(EVENT_LOSS, 3, 2, 1550), frame_cycle(2, 103));
    run_to(model, frame_cycle(2, DEADLINE));
    check_value(model.expected_event_count(0, EVENT_ROGUE), 1,
                "discovery: start after the windows");
    check_value(model.expected_event_count(0, EVENT_BURST_ERROR), 0, "discovery: loss dropped");
    // Frame 3 has no discovery window: a start at 1500 is rogue
    model.burst_event(0, make_event(EVENT_START, 3, 3, 1500), frame_cycle(3, 100));
    run_to(model, frame_cycle(3, 200));
    check_value(model.expected_event_count(0, EVENT_ROGUE), 2, "discovery: closed window");
    // Ranging in progress since frame 2 and no result: time-out at the second
    // frame start after publication, ranging failed with outcome 3
    run_to(model, frame_cycle(4, 10));
    check_value(model.expected_event_count(0, EVENT_RANGING_FAILED), 1, "ranging time-out event");
    check_value(model.expected_ranging_result(0), 32'h0300_0000 | (5 << 17), "ranging result");
  endfunction

  // ===========================================================================
  // Random traffic: every list of the model keeps the invariants
  // ===========================================================================

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic gdb_ref_tables random_tables();
    gdb_ref_tables tables;
    int unsigned   position;
    int unsigned   guaranteed;
    int unsigned   largest;
    int unsigned   unused_count;
    int unsigned   unused_split;
    bit            has_assured  [int];
    gdb_ref_model  scratch;

    tables = base_tables();
    tables.cfg.mgmt_words = 8'(pick(0, 1) * 3);
    tables.cfg.poll_log2 = 4'(pick(2, 5));
    tables.cfg.assured_poll_log2 = 4'(pick(1, tables.cfg.poll_log2));
    tables.cfg.poll_slots = 8'(pick(0, 3));
    tables.cfg.stale_frames = 8'(pick(1, 4));
    tables.cfg.wake_threshold = 24'(pick(100, 400));
    for (int k = 0; k < PROFILES_PER_PORT; k++) begin
      tables.profile[k].guard = 8'(pick(2, 6));
      tables.profile[k].preamble = 8'(pick(2, 8));
      tables.profile[k].delimiter = 8'(pick(1, 4));
    end
    for (int o = 1; o <= 12; o++) begin
      tables.onu[o].enable = 1;
      tables.onu[o].profile = 2'(pick(0, 3));
      tables.onu[o].wake_log2 = 4'(pick(0, 2));
      tables.onu[o].wake_phase = 8'(pick(0, (1 << tables.onu[o].wake_log2) - 1));
    end

    // Windows in ascending order, apart or back to back
    position = pick(200, 400);
    for (int w = 0; w < 3; w++) begin
      int unsigned onu;
      int unsigned alloc;
      int unsigned payload;
      onu = pick(1, 12);
      alloc = 300 + w;
      payload = pick(20, 60);
      tables.sla[alloc] = make_sla(onu, 0, 1, 1, 0, 0, 0, 0);
      tables.sla[alloc].fixed_words = 16'(payload);
      tables.window[w].enable = 1;
      tables.window[w].kind = 1'(pick(0, 1));
      tables.window[w].alloc = ALLOC_W'(alloc);
      tables.window[w].onu = ONU_W'(onu);
      tables.window[w].start = WORD_W'(position);
      tables.window[w].size = WORD_W'(payload + tables.overhead(onu));
      tables.window[w].period_log2 = 3'(pick(0, 2));
      tables.window[w].phase = 7'(pick(0, (1 << tables.window[w].period_log2) - 1));
      position += tables.window[w].size + ((pick(0, 2) == 0) ? 0 : pick(50, 300));
    end

    // Discovery every other frame or not at all
    if (pick(0, 1) == 1) begin
      tables.cfg.discovery_period = 8'(pick(1, 3));
      tables.cfg.serial_offset = WORD_W'(pick(0, 1800));
      tables.cfg.serial_size = WORD_W'(pick(20, 60));
      tables.cfg.ranging_offset = WORD_W'(pick(0, 1800));
      tables.cfg.ranging_size = WORD_W'(pick(20, 60));
      tables.cfg.ranging_timeout = 2;
      if (!tables.place_discovery(FRAME)) tables.cfg.discovery_period = 0;
    end

    // Allocations
    for (int a = 100; a < 140; a++) begin
      int unsigned onu;
      int unsigned tier;
      int unsigned rate;
      onu  = pick(1, 12);
      tier = pick(0, 2);
      rate = (pick(0, 3) == 0) ? pick(2, 12) : 0;
      if (tier == 0 && rate == 0) tier = 2;
      tables.sla[a] = make_sla(
          onu,
          tier,
          pick(
              1, 255
          ),
          pick(
              0, 4
          ) != 0,
          rate,
          rate * pick(
              1, 4
          ),
          pick(
              10, 200
          ),
          pick(
              100, 800)
      );
    end

    // Drop assured rates until the guarantee of every phase fits
    scratch = new(1, FRAME);
    largest = 0;
    foreach (tables.profile[k]) begin
      if (profile_overhead(tables.profile[k]) > largest)
        largest = profile_overhead(tables.profile[k]);
    end
    for (int attempt = 0; attempt < 40; attempt++) begin
      longint worst;
      guaranteed = 0;
      has_assured.delete();
      foreach (tables.sla[a]) begin
        if (tables.sla[a].enable && tables.sla[a].assured_rate != 0) begin
          guaranteed += tables.sla[a].assured_rate;
          has_assured[tables.sla[a].onu] = 1;
        end
      end
      foreach (has_assured[o]) guaranteed += tables.overhead(o) + tables.cfg.mgmt_words;
      guaranteed += tables.cfg.poll_slots * (6 + largest + tables.cfg.mgmt_words);
      worst = 1 << 30;
      for (int n = 0; n < 4; n++) begin
        longint capacity;
        capacity = scratch.free_capacity(
            tables,
            n,
            tables.cfg.discovery_period != 0,
            tables.cfg.discovery_period != 0,
            unused_count,
            unused_split
        );
        if (capacity < worst) worst = capacity;
      end
      if (guaranteed <= worst) break;
      for (int a = 100; a < 140; a++) begin
        if (tables.sla[a].assured_rate != 0) begin
          tables.sla[a].assured_rate = 0;
          break;
        end
      end
    end
    return tables;
  endfunction

  // Start and end of every burst of a list, on time, during the frame it governs
  function automatic void send_bursts(gdb_ref_model model, gdb_ref_list list);
    int unsigned slot;
    int          onu;
    longint      last_word;
    slot = 1;
    onu  = -1;
    foreach (list.grants[i]) begin
      grant_t         grant;
      profile_entry_t profile;
      longint         first_word;
      grant = list.grants[i];
      if (grant.kind != GRANT_DYNAMIC && grant.kind != GRANT_WINDOW) continue;
      if (grant.first_of_burst) begin
        profile = list.view.tables.profile[grant.profile];
        first_word = list.view.rx_position(grant) - profile.preamble - profile.delimiter -
            (grant.mgmt ? longint'(list.view.tables.cfg.mgmt_words) : 0);
        model.burst_event(0, make_event(EVENT_START, grant.onu, list.frame_count, int'(first_word)),
                          frame_cycle(list.frame_count, slot));
        slot++;
      end
      if (grant.last_of_burst) begin
        last_word = list.view.rx_position(grant) + grant.size - 1;
        model.burst_event(0, make_event(EVENT_END, grant.onu, list.frame_count, int'(last_word)),
                          frame_cycle(list.frame_count, slot));
        slot++;
      end
    end
  endfunction

  function automatic void test_random(int runs, int frames);
    gdb_ref_tables       tables;
    gdb_ref_model        model;
    gdb_check_invariants invariants;
    gdb_ref_list         list;
    int                  lists;
    int                  violations;
    bit                  missed;
    for (int run = 0; run < runs; run++) begin
      tables = random_tables();
      model = new_model(tables);
      model.auto_publish = 0;
      model.estimate_writeback = (run % 2) == 1;
      invariants = new(1, FRAME);
      for (int o = 5; o <= 12; o++) begin
        onu_live_t live;
        live = '0;
        live.ranged = pick(0, 9) != 0;
        live.eqd = EQD_W'(pick(0, EQD_MAX));
        live.power = (pick(0, 3) == 0) ? 2'(pick(1, 3)) : POWER_ACTIVE;
        live.mgmt_req = pick(0, 3) == 0;
        model.port[0].live[o] = live;
      end
      for (int o = 1; o <= 12; o++) begin
        if (!model.port[0].live[o].ranged && pick(0, 1) == 1) model.ranging_command(0, o, 0);
      end
      lists = 0;
      violations = 0;
      for (int frame = 1; frame <= frames; frame++) begin
        // Reports, hints and usage events at random positions of the frame
        for (int k = 0; k < 12; k++) begin
          int unsigned alloc;
          int unsigned position;
          alloc = pick(100, 139);
          position = pick(1, FRAME - 2);
          if (tables.sla[alloc].reporting) begin
            model.report(0, make_report(alloc, pick(0, 700), (frame - pick(0, 1)) & 15),
                         frame_cycle(frame, position));
          end else begin
            burst_event_t usage;
            usage = '0;
            usage.kind = EVENT_USAGE;
            usage.alloc = ALLOC_W'(alloc);
            usage.value_a = 16'(pick(1, 100));
            usage.value_b = 24'(pick(0, usage.value_a));
            model.burst_event(0, usage, frame_cycle(frame, position));
          end
        end
        for (int w = 0; w < 3; w++) begin
          hint_t word;
          word = '0;
          word.alloc = ALLOC_W'(300 + w);
          word.words = 16'(pick(0, 80));
          if (pick(0, 1) == 1) model.hint(word, frame_cycle(frame, pick(1, FRAME - 2)));
        end
        // One deadline in eight is missed, in the runs that wait for the
        // publication, by holding the records from the cutoff
        missed = !model.estimate_writeback && pick(0, 7) == 0;
        run_to(model, frame_cycle(frame, CUTOFF) - 1);
        if (missed) model.records_held(frame_cycle(frame, CUTOFF), DEADLINE - CUTOFF + 64);
        run_to(model, frame_cycle(frame, DEADLINE));
        model.list_started(0, missed, frame_cycle(frame, DEADLINE + 1));
        run_to(model, frame_cycle(frame + 1, 0) - 1);
        while (model.next_list(
            0, list
        )) begin
          int found;
          lists++;
          found = invariants.check_list(list.grants, list.view);
          if (found != 0) begin
            violations += found;
            $display("random run %0d: %s", run, list.describe());
          end
          send_bursts(model, list);
        end
      end
      foreach (invariants.messages[i]) $display("random run %0d: %s", run, invariants.messages[i]);
      check(lists > frames / 2, $sformatf("random run %0d: lists published (%0d)", run, lists));
      check_value(violations, 0, $sformatf("random run %0d: invariant violations", run));
      check_value(model.warnings, 0, $sformatf("random run %0d: model warnings", run));
      // Every burst came on time from its own ONU
      for (int e = EVENT_LOST_BURST; e <= EVENT_BURST_ERROR; e++) begin
        if (e == EVENT_MALFORMED_REPORT) continue;
        check_value(model.expected_event_total(0, e), 0, $sformatf(
                    "random run %0d: supervisor event %0d", run, e));
      end
      if (model.warnings != 0) foreach (model.messages[i]) $display("  %s", model.messages[i]);
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    gdb_ref_model kept;
    passed = 0;
    failed = 0;
    test_buckets();
    test_example_1();
    test_example_2();
    test_example_3();
    test_receive_offset();
    test_leftover_fill(kept);
    test_onu_mismatch();
    test_sleep_polls();
    test_rotation();
    test_rotation_unlink();
    test_inflight_tag();
    test_placement();
    test_discovery();
    test_hints();
    test_estimate();
    test_staleness();
    test_split_reserve();
    test_copy();
    test_swap_sweep();
    test_hint_edges();
    test_hint_copy();
    test_activation_order();
    test_activation_release();
    test_freeze_end();
    test_ranging_timing();
    test_wake();
    test_fallback();
    test_timer();
    test_checkers(kept);
    test_assured_backlog();
    test_supervisor();
    test_supervisor_discovery();
    test_ecc();
    test_random(20, 40);
    $display("tb_ref_model: %0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "tb_ref_model: failures");
    $finish;
  end

  /* verilator lint_on WIDTHEXPAND */

endmodule
