// =============================================================================
// test_wake_cutoff_backlog.svh : wakes from reports behind a FIFO backlog
// =============================================================================

// Every port has one dozing ONU outside its wake windows, with the first
// and only window of the window table and a reporting allocation. In each
// case a report of that allocation above the wake threshold is taken a set
// number of cycles before the cutoff, or in the cutoff cycle, with k words
// of other ONUs' allocations still in the FIFO ahead of it. The backlog is
// built by the poll sweep at the frame start, which fills the FIFO, and is
// held by a stream of one word per cycle up to the cutoff. A gap of 15 - k
// cycles before the report leaves k words ahead of it. A report taken
// before the cutoff must make the ONU eligible in the list of that cutoff,
// and one taken in the cutoff cycle only in the next list.
class test_wake_cutoff_backlog extends gdb_test_base;

  typedef struct {
    int unsigned lead;   // cycles from the report's acceptance to the cutoff
    int unsigned ahead;  // words ahead of it in the FIFO
  } wake_case_t;

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FILL_ONUS = 12;
  localparam int unsigned FILL_ALLOCS_PER_ONU = 8;
  localparam int unsigned FILL_ALLOCS = FILL_ONUS * FILL_ALLOCS_PER_ONU;
  localparam int unsigned POLL_SLOTS = 64;
  localparam int unsigned WAKE_ONU = 20;
  localparam int unsigned WAKE_PROFILE = 1;
  localparam int unsigned WAKE_DELAY = 77;
  localparam int unsigned WAKE_LOG2 = 8;
  localparam int unsigned WAKE_PHASE = 255;
  localparam int unsigned REPORT_ALLOC = 200;
  localparam int unsigned FIXED_ALLOC = 201;
  localparam int unsigned FIXED_START = 20000;
  localparam int unsigned FIXED_WORDS = 64;
  localparam int unsigned PEAK_WORDS = 8192;
  localparam int unsigned THRESHOLD = 4096;

  // Leads of the cases: the cycle before the cutoff, four cycles before it
  // and the cutoff cycle itself
  localparam int unsigned LEAD_LATE = 1;
  localparam int unsigned LEAD_EARLY = 4;
  localparam int unsigned LEAD_CUTOFF = 0;

  wake_case_t    cases        [NUM_PORTS]               [$];
  gdb_grant_list seen         [NUM_PORTS][int unsigned];
  gdb_ref_list   modelled     [NUM_PORTS][int unsigned];

  // Acceptance of the last waking report of each port
  longint        taken_tick   [NUM_PORTS];
  int            taken_fill   [NUM_PORTS];
  longint        taken_anchor [NUM_PORTS];
  int unsigned   taken_words  [NUM_PORTS];

  int unsigned   cases_run;
  int unsigned   cases_failed;
  string         failed_cases [        $];

  function new();
    super.new("test_wake_cutoff_backlog");
    cutoff   = 4000;
    deadline = 12000;
  endfunction

  virtual function void build();
    watchdog_cycles = 40 * FRAME_WORDS;
  endfunction

  virtual function void observe_list(gdb_grant_list list, gdb_ref_list expected);
    if (expected == null || list.fallback) return;
    seen[list.port][expected.frame_count] = list;
    modelled[list.port][expected.frame_count] = expected;
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================

  // Fill allocations on active ONUs, polled every second frame, so the
  // sweep of each frame start links half of them. The dozing ONU has wake
  // windows every 256 frames, at a phase the run never reaches.
  function void setup_port(int unsigned p);
    gdb_port_setup setup;
    setup = env.setups[p];
    standard_settings(p);
    setup.shadow.cfg.poll_log2 = 1;
    setup.shadow.cfg.assured_poll_log2 = 1;
    setup.shadow.cfg.poll_slots = POLL_SLOTS;
    setup.shadow.cfg.wake_threshold = THRESHOLD;

    for (int unsigned o = 0; o < FILL_ONUS; o++) begin
      setup.set_onu(o, o % PROFILES_PER_PORT, 16 + 19 * o);
    end
    for (int unsigned a = 0; a < FILL_ALLOCS; a++) begin
      setup.set_alloc(a, a / FILL_ALLOCS_PER_ONU, 1, a % 2 ? TIER_BEST_EFFORT : TIER_NON_ASSURED,
                      1 + a % 16, 0, 0, 1024, 4096);
    end

    setup.set_onu(WAKE_ONU, WAKE_PROFILE, WAKE_DELAY, 1, POWER_DOZE, WAKE_LOG2, WAKE_PHASE);
    setup.set_alloc(REPORT_ALLOC, WAKE_ONU, 1, TIER_NON_ASSURED, 4, 0, 0, PEAK_WORDS, PEAK_WORDS);
    setup.set_alloc(FIXED_ALLOC, WAKE_ONU, 1, TIER_NONE, 1, 0, 0, 0, 0, FIXED_WORDS);
    setup.set_window(0, WINDOW_FIXED, FIXED_ALLOC, FIXED_START, FIXED_WORDS + profile_overhead(
                     setup.shadow.profile[WAKE_PROFILE]));
  endfunction

  // Every k from 0 to 15 with the report in the cycle before the cutoff and
  // four cycles before it, and two cases in the cutoff cycle, dealt to the
  // ports in turn
  function void deal_cases();
    wake_case_t all[$];
    for (int unsigned k = 0; k < FIFO_DEPTH; k++) all.push_back('{LEAD_LATE, k});
    for (int unsigned k = 0; k < FIFO_DEPTH; k++) all.push_back('{LEAD_EARLY, k});
    all.push_back('{LEAD_CUTOFF, 3});
    all.push_back('{LEAD_CUTOFF, 15});
    foreach (all[i]) cases[i%NUM_PORTS].push_back(all[i]);
  endfunction

  // ===========================================================================
  // FIFO watch
  // ===========================================================================

  // Words in the port's FIFO at the start of each cycle. A low ready means
  // the FIFO holds sixteen words, and it holds fifteen in the first cycle
  // with a high ready after that, because one word left and none was taken.
  // From there one word leaves per cycle while the FIFO is not empty, which
  // holds from the end of the frame start's sweep up to the cutoff.
  task watch_fifo(int unsigned p);
    int     fill;
    longint anchor;
    bit     was_full;
    fill     = -1;
    anchor   = -1;
    was_full = 0;
    forever begin
      report_t word;
      bit      valid;
      bit      ready;
      bit      taken;
      @(posedge env.sys.i_clk);
      valid = env.port_bus[p].report_valid === 1'b1;
      ready = env.port_bus[p].report_ready === 1'b1;
      word  = env.port_bus[p].report_data;
      if (!env.sys.rst_n) begin
        fill     = -1;
        was_full = 0;
        continue;
      end

      if (!ready) begin
        fill   = FIFO_DEPTH;
        anchor = env.sys.edges_total;
      end else if (was_full) begin
        fill = FIFO_DEPTH - 1;
      end
      taken = valid && ready;
      if (taken && word.alloc == REPORT_ALLOC && word.occupancy > THRESHOLD) begin
        taken_tick[p]   = env.sys.edges_total;
        taken_fill[p]   = fill;
        taken_anchor[p] = anchor;
        taken_words[p]  = word.occupancy;
      end
      was_full = !ready;
      if (fill >= 0 && ready) fill = fill + int'(taken) - int'(fill > 0);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Fill words from the next frame start, one per cycle as far as the FIFO
  // takes them, up to the gap, then the waking report and, with a lead of
  // more than one cycle, fill words up to the cutoff. Most fill words
  // report an empty buffer, so they link nothing.
  function void queue_case(int unsigned p, wake_case_t test_case, int unsigned occupancy,
                           output longint take_tick, output longint start_tick,
                           output longint cutoff_tick);
    gdb_framer               framer;
    logic        [TAG_W-1:0] tag;
    longint                  last_fill;
    int unsigned             alloc;

    framer      = env.framers[p];
    start_tick  = env.position_tick(p, 0) + FRAME_WORDS;
    cutoff_tick = env.position_tick(p, cutoff) + FRAME_WORDS;
    take_tick   = cutoff_tick - test_case.lead;
    last_fill   = take_tick - (FIFO_DEPTH - 1 - test_case.ahead) - 1;
    tag         = TAG_W'(env.model.superframe(p) + 1);

    alloc       = 0;
    for (longint t = start_tick; t <= last_fill; t++) begin
      framer.queue_report_until(alloc, $urandom_range(7) == 0 ? $urandom_range(100, 16) : 0, tag,
                                start_tick, last_fill);
      alloc = (alloc + 1) % FILL_ALLOCS;
    end
    framer.queue_report(REPORT_ALLOC, OCC_W'(occupancy), tag, take_tick);
    for (longint t = take_tick + 1; t < cutoff_tick; t++) begin
      framer.queue_report_until(alloc, 0, tag, t, cutoff_tick - 1);
      alloc = (alloc + 1) % FILL_ALLOCS;
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function void case_check(bit condition, string text, ref bit case_ok);
    check(condition, text);
    if (!condition) case_ok = 0;
  endfunction

  // The report was taken in its cycle, behind the intended backlog
  function void check_taken(int unsigned p, wake_case_t test_case, int unsigned occupancy,
                            longint take_tick, longint start_tick, string label, ref bit case_ok);
    longint position;
    position = env.framers[p].position_at(taken_tick[p]);
    case_check(taken_tick[p] == take_tick && taken_words[p] == occupancy, $sformatf(
               "%s: waking report taken at position %0d, %0d expected",
               label,
               position,
               cutoff - test_case.lead
               ), case_ok);
    case_check(taken_anchor[p] >= start_tick, $sformatf(
               "%s: ready never fell in the frame start's sweep, so the backlog is unknown", label),
               case_ok);
    case_check(taken_fill[p] == int'(test_case.ahead), $sformatf(
               "%s: %0d words ahead of the waking report, %0d intended",
               label,
               taken_fill[p],
               test_case.ahead
               ), case_ok);
  endfunction

  // The ONU's window and dynamic grant in the list of the given frame. A
  // granted window is streamed and a placeholder is not (section 10.4). The
  // allocation's demand is the reported occupancy, which the peak bucket
  // and the pool cover whole, so the grant is exactly that (section 8).
  function void check_list(int unsigned p, int unsigned frame, bit eligible, int unsigned occupancy,
                           string label, ref bit case_ok);
    gdb_grant_list list;
    gdb_ref_list   expected;
    port_cfg_t     cfg;
    int unsigned   overhead;
    int unsigned   windows;
    int unsigned   dynamic;
    int unsigned   model_windows;

    if (!seen[p].exists(frame)) begin
      case_check(0, $sformatf("%s: no list of frame %0d", label, frame), case_ok);
      return;
    end
    list = seen[p][frame];
    expected = modelled[p][frame];
    cfg = env.setups[p].active.cfg;
    overhead = env.setups[p].overhead(WAKE_ONU);
    windows = 0;
    dynamic = 0;

    foreach (list.grants[i]) begin
      grant_t grant;
      grant = list.grants[i];
      if (grant.onu != WAKE_ONU) continue;
      if (grant.kind == GRANT_WINDOW) begin
        bit window_ok;
        window_ok = grant.alloc == FIXED_ALLOC && grant.size == FIXED_WORDS &&
            longint'(grant.start) == longint'(FIXED_START + overhead + cfg.eqd_max - WAKE_DELAY) &&
            grant.first_of_burst && grant.last_of_burst && grant.frame_tag == TAG_W'(frame);
        windows++;
        case_check(window_ok, {label, ": window grant ", grant_text(grant)}, case_ok);
      end else if (grant.kind == GRANT_DYNAMIC && grant.alloc == REPORT_ALLOC) begin
        dynamic++;
        case_check(
            grant.size == occupancy && grant.report && grant.frame_tag == TAG_W'(frame), $sformatf(
            "%s: dynamic grant of %0d words, %0d expected", label, grant.size, occupancy), case_ok);
      end
    end

    if (eligible) begin
      case_check(windows == 1, $sformatf(
                 "%s: frame %0d has %0d window grants of ONU %0d, the window is a placeholder",
                 label,
                 frame,
                 windows,
                 WAKE_ONU
                 ), case_ok);
      case_check(dynamic == 1, $sformatf(
                 "%s: frame %0d has %0d dynamic grants of allocation %0d",
                 label,
                 frame,
                 dynamic,
                 REPORT_ALLOC
                 ), case_ok);
    end else begin
      case_check(windows == 0 && dynamic == 0, $sformatf(
                 "%s: frame %0d grants the ONU %0d window and %0d dynamic grants before its wake",
                 label,
                 frame,
                 windows,
                 dynamic
                 ), case_ok);
    end

    // The model must agree, or the stimulus missed its cycle
    model_windows = 0;
    foreach (expected.grants[i]) begin
      if (expected.grants[i].onu == WAKE_ONU && expected.grants[i].kind == GRANT_WINDOW) begin
        model_windows++;
      end
    end
    case_check(model_windows == int'(eligible), $sformatf(
               "%s: frame %0d model has %0d window grants", label, frame, model_windows), case_ok);
  endfunction

  task check_awake(int unsigned p, bit awake, string label, ref bit case_ok);
    onu_live_t live;
    bit        error;
    env.regs.read_live(p, WAKE_ONU, live, error);
    case_check(!error && live.awake == awake && env.model.port[p].live[WAKE_ONU].awake == awake,
               $sformatf(
               "%s: awake reads %0d, %0d expected, model %0d",
               label,
               live.awake,
               awake,
               env.model.port[p].live[WAKE_ONU].awake
               ), case_ok);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  task run_case(int unsigned p, wake_case_t test_case, int unsigned occupancy);
    longint      take_tick;
    longint      start_tick;
    longint      cutoff_tick;
    int unsigned frame;
    string       label;
    bit          error;
    bit          case_ok;

    // The report carried by the previous case's grant would follow the
    // stream and clear the demand of a report held from the cutoff cycle,
    // so such a case first lets one frame pass without a grant.
    case_ok = 1;
    if (test_case.lead == LEAD_CUTOFF) env.wait_frames(p, 1);
    env.wait_position(p, FRAME_WORDS - 400);
    frame = (env.model.superframe(p) + 2) & 16'hFFFF;
    label = $sformatf(
        "port %0d, report %0d cycles before the cutoff behind %0d words",
        p,
        test_case.lead,
        test_case.ahead
    );
    case_check(!env.model.port[p].live[WAKE_ONU].awake, $sformatf(
               "%s: ONU awake before the case", label), case_ok);
    taken_tick[p] = -1;
    queue_case(p, test_case, occupancy, take_tick, start_tick, cutoff_tick);

    // List of the cutoff, then the awake flag once the freeze has ended
    env.wait_position(p, deadline + 1000);
    check_taken(p, test_case, occupancy, take_tick, start_tick, label, case_ok);
    check_list(p, frame, test_case.lead != LEAD_CUTOFF, occupancy, label, case_ok);
    check_awake(p, 1, $sformatf("%s: after the list", label), case_ok);

    // A report taken in the cutoff cycle wakes the ONU for the next list
    if (test_case.lead == LEAD_CUTOFF) begin
      env.wait_position(p, deadline + 1000);
      check_list(p, frame + 1, 1, occupancy, $sformatf("%s, next list", label), case_ok);
      check_awake(p, 1, $sformatf("%s: after the next list", label), case_ok);
    end

    // Back to doze, which clears the flag (section 5.5)
    env.regs.write_live_power(p, WAKE_ONU, POWER_DOZE, 0, 0, error);
    case_check(!error, $sformatf("%s: power write refused", label), case_ok);
    check_awake(p, 0, $sformatf("%s: after the doze write", label), case_ok);

    cases_run++;
    if (!case_ok) begin
      cases_failed++;
      failed_cases.push_back(
          $sformatf("lead %0d k %0d (port %0d frame %0d)", test_case.lead, test_case.ahead, p, frame
          ));
    end
    $display("case lead %0d k %0d on port %0d, frame %0d: %s", test_case.lead, test_case.ahead, p,
             frame, case_ok ? "pass" : "FAIL");
  endtask

  task run_port(int unsigned p);
    arm_lists(p);
    env.wait_frames(p, 1);
    foreach (cases[p][i]) begin
      run_case(p, cases[p][i], i == 0 ? THRESHOLD + 1 : THRESHOLD + 1 + $urandom_range(1800));
    end
    env.wait_frames(p, 2);
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    commit_result_t result;

    reset_and_wait();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      automatic int unsigned port = p;
      fork
        watch_fifo(port);
      join_none
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      setup_port(p);
      env.configure_port(p, result);
    end
    deal_cases();

    fork
      begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          automatic int unsigned port = p;
          fork
            run_port(port);
          join_none
        end
        wait fork;
      end
    join

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      check_lists(p, cases[p].size() + 2);
    end
    check(env.scoreboard.invariant_errors == 0, "invariant errors");
    $display("%0d of %0d cases failed%s", cases_failed, cases_run, cases_failed == 0 ? "" : ":");
    foreach (failed_cases[i]) $display("  %s", failed_cases[i]);
  endtask

endclass
