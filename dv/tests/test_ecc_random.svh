// =============================================================================
// test_ecc_random.svh : random flips in every error group under traffic
// =============================================================================

// The random test's traffic, commits, ranging and missed deadlines run on
// one thread while a second one places one error at a time. The banks keep
// allocations from ALLOCS_MOST and ONUs from ONUS_MOST out of their tables,
// and flips go only into words that the traffic's readers never reach:
// words of those allocations and ONUs, work and list entries past the
// longest walk and list, and words of the window and phase tables in the
// bank that no commit walk or placer reads. There the scrub, the background
// copy and the host are the only readers, which the model follows, so the
// lists still match and the counts are the model's.
//
// A RAM whose read port is busy in a slot's first cycle skips the slot, and
// a scrub write that meets another write is dropped. The model sees
// neither, so every step polls the block's counts until its scrub has
// reached the word. A single flip whose scrub write was dropped is counted
// again by the next pass. Such extra counts are taken as dropped writes
// only when SCRUB_WRITES equals the model's total and the flip is gone.
// Resets are left out, because the injector cannot follow the model through
// one. At most three ports carry traffic, so that the last one keeps idle
// RAMs whose scrub never skips a slot.
class test_ecc_random extends test_random;

  localparam int unsigned ALLOCS_MOST = 128;
  localparam int unsigned ONUS_MOST = 120;
  localparam int unsigned ONU_WORDS_FREE = ONUS_MOST / 4;

  // A walk has at most ALLOCS_MOST entries, and a list at most one entry
  // for each of them, each window and each split around a window, and the
  // discovery entries
  localparam int unsigned WORK_FREE = 160;
  localparam int unsigned LIST_FREE = 232;

  localparam int unsigned AHEAD_SLOTS = 24;
  localparam int unsigned POLL_CYCLES = 32;
  localparam int unsigned INJECT_WAIT = 16384;
  localparam int unsigned GROUPS = gdb_ref_ecc::GROUPS;

  typedef enum int {
    BANK_ANY,
    BANK_ACTIVE,
    BANK_SHADOW
  } bank_choice_e;

  int unsigned interval_cycles;
  int unsigned pause_most                       = 2000;
  bit          traffic_done;

  // Tallies by group, single (0) or double (1) flip
  int unsigned injected           [GROUPS] [2];
  int unsigned taken_out          [GROUPS];
  int unsigned dropped            [GROUPS];
  int unsigned corrected_total    [GROUPS];
  int unsigned uncorrectable_total[GROUPS];
  int unsigned writes_total       [GROUPS];
  int unsigned steps;
  int unsigned longest_step;
  int unsigned step_dropped;

  function new();
    super.new();
    name = "test_ecc_random";
  endfunction

  virtual function void build();
    reset_pct = 0;
    super.build();
    if (ports_used == NUM_PORTS) ports_used--;
    interval_cycles = $urandom_range(16, 1);
    void'($value$plusargs("SCRUB_INTERVAL=%d", interval_cycles));
    void'($value$plusargs("PAUSE_MOST=%d", pause_most));
    watchdog_cycles += 6 * FRAME_WORDS;
  endfunction

  virtual function gdb_rand_port_config draw(int unsigned port, int unsigned fault_share);
    gdb_rand_port_config bank;
    bank = super.draw(port, fault_share);
    bank.allocs_most = ALLOCS_MOST;
    bank.onus_most = ONUS_MOST;
    if (!bank.randomize()) fail($sformatf("port %0d: configuration not randomized", port));
    return bank;
  endfunction

  function gdb_ref_ecc ecc();
    return env.model.ecc;
  endfunction

  virtual task body();
    fork
      begin
        super.body();
        traffic_done = 1;
      end
      inject_errors();
    join

    check(ecc().latent_errors() == 0, $sformatf(
          "%0d lanes still hold an injected error at the end", ecc().latent_errors()));
    for (int unsigned p = 0; p < ports_used; p++) begin
      check(env.scoreboard.lists_matched[p] == env.scoreboard.lists_seen[p], $sformatf(
            "port %0d: %0d of %0d lists matched the model after the last step",
            p,
            env.scoreboard.lists_matched[p],
            env.scoreboard.lists_seen[p]
            ));
    end
    $display("test_ecc_random: %0d steps, scrub interval %0d, longest step %0d cycles, %s", steps,
             interval_cycles, longest_step, $sformatf("%0d cycles run of a watchdog of %0d",
                                                      env.sys.edges_total, watchdog_cycles));
    for (int unsigned g = 0; g < GROUPS; g++) begin
      $display("test_ecc_random: group %0d: %0d single and %0d double flips, %0d taken out, %s", g,
               injected[g][0], injected[g][1], taken_out[g],
               $sformatf("%0d corrected, %0d uncorrectable, %0d scrub writes, %0d dropped",
                         corrected_total[g], uncorrectable_total[g], writes_total[g], dropped[g]));
    end
  endtask

  // ===========================================================================
  // Steps
  // ===========================================================================

  // Every group takes a single and a double flip in random order, and then
  // random steps follow until the traffic ends
  task inject_errors();
    int unsigned kinds[$];
    int unsigned kind;

    wait (env.scoreboard.expect_lists[0]);
    env.regs.ecc_write(env.regs.SCRUB_INTERVAL, interval_cycles, "scrub interval");
    for (int unsigned k = 0; k <= 2 * GROUPS; k++) kinds.push_back(k);
    kinds.shuffle();
    while (!traffic_done || kinds.size() != 0) begin
      kind = kinds.size() != 0 ? kinds.pop_front() : $urandom_range(2 * GROUPS);
      if (kind == 2 * GROUPS) drop_step();
      else step(kind / 2, kind % 2);
      env.wait_cycles($urandom_range(pause_most));
    end
  endtask

  task step(int unsigned g, bit double_flip);
    int unsigned ram;
    int unsigned word;
    int unsigned lane;
    int unsigned bits;
    int unsigned first;
    int          second;
    longint      started;
    string       label;

    started = env.sys.edges_total;
    step_dropped = 0;
    pick(g, double_flip, ram, word, lane);
    bits   = ecc().codeword_bits(ram, lane);
    first  = $urandom_range(bits - 1);
    second = -1;
    if (double_flip) begin
      second = $urandom_range(bits - 2);
      if (second >= first) second++;
    end
    steps++;
    label = $sformatf("step %0d, RAM %0d word %0d lane %0d", steps, ram, word, lane);
    label = $sformatf("%s bits %0d and %0d", label, first, second);
    $display("[%0d] %s", env.sys.edges_total, label);

    inject(ram, word, lane, first, second, label);
    injected[g][double_flip]++;
    wait_scrubbed(g, ram, word, lane, double_flip, label);

    // A flip that no write takes out is taken out by the same flips again
    if (double_flip && ecc().stored(ram, word, lane) != 0) begin
      inject(ram, word, lane, first, second, {label, ", taken out"});
      taken_out[g]++;
    end
    check_registers(g, label);
    env.regs.ecc_write(env.regs.ECC_CLEAR, 32'h1, label);
    env.regs.ecc_write(env.regs.GLOBAL_IRQ, 32'h6, label);
    if (env.sys.edges_total - started > longest_step) longest_step = env.sys.edges_total - started;
  endtask

  // A single flip in an SLA word of the idle port, and a host write of the
  // word that reaches it after the scrub read and before the scrub write,
  // which drops that write (section 18.7). The host writes the shadow bank,
  // so a flip in the active bank keeps its scrub write. With no reader on the port its
  // scrub skips no slot, so the model places the read in its cycle. The
  // host write is timed from a register write, which takes as long, to end
  // two cycles after the read, clear of the read cycle, which a write would
  // make the RAM skip, and of the scrub write's cycle.
  task drop_step();
    int unsigned                  port_index;
    int unsigned                  column;
    int unsigned                  ram;
    int unsigned                  word;
    int unsigned                  first;
    int unsigned                  drops_before;
    logic        [APB_ADDR_W-1:0] address;
    longint                       started;
    longint                       took;
    longint                       reached;
    bit                           error;
    string                        label;

    port_index = $urandom_range(NUM_PORTS - 1, ports_used);
    column = $urandom_range(4);
    ram = gdb_ref_ecc::sla_instance(port_index, $urandom_range(1), column);
    word = free_word(ram, BANK_ANY);
    address = env.regs.port_base(port_index) + env.regs.SLA_TABLE +
        APB_ADDR_W'(env.regs.SLA_STRIDE * word + 4 * column);
    first = $urandom_range(ecc().codeword_bits(ram, 0) - 1);
    steps++;
    step_dropped = 0;
    label =
        $sformatf("step %0d, RAM %0d word %0d bit %0d with a host write", steps, ram, word, first);
    $display("[%0d] %s", env.sys.edges_total, label);

    started = env.sys.edge_now();
    env.regs.ecc_write(env.regs.GLOBAL_IRQ_MASK, ecc().irq_mask, label);
    took = env.apb.last_edge - started;
    inject(ram, word, 0, first, -1, label);
    injected[gdb_ref_ecc::GROUP_TABLES][0]++;
    reached = ecc().scrub_reaches(ram, word, env.sys.edge_now());
    drops_before = ecc().writes_dropped;
    if (reached >= 0 && host_busy == 0 && env.sys.edge_now() < reached + 2 - took) begin
      while (env.sys.edge_now() < reached + 2 - took) @(posedge env.sys.i_clk);
      env.regs.write(address, 32'h0, error);
      check(!error, $sformatf("%s: the write was refused", label));
      if (!error) ecc().sla_written(port_index, word, column);
      $display("[%0d] %s: scrub read in cycle %0d, write done in %0d of the model's count",
               env.sys.edges_total, label, reached, env.apb.last_edge);
    end
    wait_scrubbed(gdb_ref_ecc::GROUP_TABLES, ram, word, 0, 0, label);
    check_registers(gdb_ref_ecc::GROUP_TABLES, label);
    if (ecc().writes_dropped != drops_before) begin
      dropped[gdb_ref_ecc::GROUP_TABLES]++;
      env.scoreboard.coverage.ecc_seen(gdb_ref_ecc::GROUP_TABLES, ECC_SCRUB_WRITE_DROPPED);
    end
    env.regs.ecc_write(env.regs.ECC_CLEAR, 32'h1, label);
    env.regs.ecc_write(env.regs.GLOBAL_IRQ, 32'h6, label);
  endtask

  task inject(int unsigned ram, int unsigned word, int unsigned lane, int unsigned first,
              int second, string label);
    bit done;
    env.regs.ecc_inject(ram, word, lane, first, second, label);
    env.regs.ecc_wait_injection(INJECT_WAIT, done);
    check(done, $sformatf("%s: injection still pending after %0d cycles", label, INJECT_WAIT));
    wait_model_settled();
  endtask

  task wait_model_settled();
    for (int unsigned k = 0; k < 64 && ecc().actions.size() != 0; k++) begin
      @(posedge env.sys.i_clk);
    end
    repeat (6) @(posedge env.sys.i_clk);
  endtask

  // Polls the group's count and SCRUB_WRITES until the flip is gone, or a
  // double flip that stays has been counted, in the model, and the block's
  // counts have caught up, for up to three scrub passes of the RAM
  task wait_scrubbed(int unsigned g, int unsigned ram, int unsigned word, int unsigned lane,
                     bit double_flip, string label);
    logic        [31:0] count;
    logic        [31:0] writes;
    bit                 error;
    bit                 reached;
    bit                 stays;
    longint             bound;
    int unsigned        extra;
    int unsigned        corrected;
    int unsigned        uncorrectable;

    bound   = env.sys.edges_total + 3 * longint'(ecc().unit_words(ram)) * ecc().interval() + 2048;
    reached = 0;
    while (!reached && env.sys.edges_total < bound) begin
      env.wait_cycles(POLL_CYCLES);
      env.regs.read(env.regs.ECC_COUNT + APB_ADDR_W'(4 * g), count, error);
      env.regs.read(env.regs.SCRUB_WRITES, writes, error);
      corrected = env.model.ecc.corrected[g];
      uncorrectable = env.model.ecc.uncorrectable[g];
      stays = double_flip && ecc().stored(ram, word, lane) != 0;
      reached = ecc().actions.size() == 0 && writes[15:0] == ecc().scrub_writes &&
          count[15:0] >= corrected && count[31:16] >= uncorrectable;
      if (stays) reached &= uncorrectable != 0 && count[31:16] == uncorrectable;
      else reached &= ecc().stored(ram, word, lane) == 0;
    end
    check(reached, $sformatf(
          "%s: ECC_COUNT[%0d] %h and SCRUB_WRITES %0d after %0d cycles, model %0d/%0d and %0d",
          label,
          g,
          count,
          writes[15:0],
          bound - env.sys.edges_total,
          env.model.ecc.uncorrectable[g],
          env.model.ecc.corrected[g],
          ecc().scrub_writes
          ));
    if (!reached) return;

    // Counts beyond the model's come from scrub writes that were dropped
    extra = (count[15:0] - env.model.ecc.corrected[g]) + (count[31:16] - env.model.ecc.uncorrectable[g]);
    step_dropped = extra;
    if (extra != 0) begin
      dropped[g] += extra;
      env.scoreboard.coverage.ecc_seen(g, ECC_SCRUB_WRITE_DROPPED);
      $display("[%0d] %s: %0d scrub writes dropped", env.sys.edges_total, label, extra);
    end
    corrected_total[g] += count[15:0];
    uncorrectable_total[g] += count[31:16];
    writes_total[g] += env.model.ecc.group_writes[g];
  endtask

  // Every counter against the model, the step's group with the counts of
  // its dropped writes, then the first error, the scrub writes and the
  // interrupt bits
  task check_registers(int unsigned g, string label);
    logic [31:0] data;
    logic [31:0] expected;
    bit          error;
    bit          agrees;
    for (int unsigned h = 0; h < GROUPS; h++) begin
      if (h != g) begin
        env.regs.ecc_read(env.regs.ECC_COUNT + APB_ADDR_W'(4 * h), label, data);
        continue;
      end
      env.regs.read(env.regs.ECC_COUNT + APB_ADDR_W'(4 * h), data, error);
      expected = {16'(env.model.ecc.uncorrectable[h]), 16'(env.model.ecc.corrected[h])};
      agrees = !error && data[15:0] >= expected[15:0] && data[31:16] >= expected[31:16] &&
          data[15:0] + data[31:16] - expected[15:0] - expected[31:16] == step_dropped;
      check(agrees, $sformatf(
            "%s: ECC_COUNT[%0d] %h, model %h and %0d dropped writes",
            label,
            h,
            data,
            expected,
            step_dropped
            ));
    end
    env.regs.ecc_read(env.regs.ECC_FIRST, label, data);
    env.regs.ecc_read(env.regs.SCRUB_WRITES, label, data);
    env.regs.ecc_read(env.regs.GLOBAL_IRQ, label, data);
  endtask

  // ===========================================================================
  // Targets
  // ===========================================================================

  // A RAM of the group, a lane, and a free word a few slots ahead of the
  // RAM's scrub address
  task pick(int unsigned g, bit double_flip, output int unsigned ram, output int unsigned word,
            output int unsigned lane);
    int unsigned  p;
    bank_choice_e choice;
    int unsigned  roll;
    p = $urandom_range(NUM_PORTS - 1);
    roll = $urandom_range(4);
    choice = BANK_ANY;
    case (g)
      gdb_ref_ecc::GROUP_OCCUPANCY: begin
        case (roll)
          0: ram = gdb_ref_ecc::DEMAND_FIRST + p;
          1: ram = gdb_ref_ecc::FLIGHT_FIRST + p;
          2: ram = gdb_ref_ecc::LINK_FIRST + p;
          3: ram = gdb_ref_ecc::KEPT_FIRST + p;
          default: ram = gdb_ref_ecc::HINT;
        endcase
      end
      gdb_ref_ecc::GROUP_CREDIT: ram = gdb_ref_ecc::CREDIT_FIRST + p;
      gdb_ref_ecc::GROUP_ESTIMATE: ram = gdb_ref_ecc::ESTIMATE_FIRST + p;
      gdb_ref_ecc::GROUP_WORK: ram = gdb_ref_ecc::WORK;
      gdb_ref_ecc::GROUP_TABLES: table_ram(p, double_flip, ram, choice);
      gdb_ref_ecc::GROUP_LISTS: ram = gdb_ref_ecc::LIST_FIRST + 2 * p + $urandom_range(1);
      default: ram = gdb_ref_ecc::COUNTERS_FIRST + p;
    endcase
    lane = $urandom_range(ecc().lanes(ram) - 1);
    word = free_word(ram, choice);
  endtask

  // A commit walk reads the SLA columns, the shared ONU copy and window copy
  // 1 of the shadow bank, and the placer window copy 0 of the active bank,
  // so those take no flip. A double flip that stays in a column of the
  // active bank is copied into the new shadow bank at a swap, so only the
  // size column takes one, which the next walk writes again. The other
  // double flips go where a clean copy repairs them.
  task table_ram(int unsigned p, bit double_flip, output int unsigned ram,
                 output bank_choice_e choice);
    bit active;
    active = env.model.ecc.bank[p];
    case ($urandom_range(
        double_flip ? 4 : 6
    ))
      0: begin
        ram    = gdb_ref_ecc::sla_instance(p, $urandom_range(1), 5);
        choice = BANK_ANY;
      end
      1: begin
        ram    = $urandom_range(1) ? gdb_ref_ecc::ONU_COPY0 : gdb_ref_ecc::ONU_COPY1;
        choice = BANK_ANY;
      end
      2: begin
        ram    = gdb_ref_ecc::FALLBACK_FIRST + p;
        choice = BANK_ANY;
      end
      3: begin
        ram    = gdb_ref_ecc::WINDOW_COPY0;
        choice = BANK_SHADOW;
      end
      4: begin
        ram    = gdb_ref_ecc::PHASE;
        choice = BANK_SHADOW;
      end
      5: begin
        ram    = gdb_ref_ecc::sla_instance(p, active, $urandom_range(4));
        choice = BANK_ANY;
      end
      default: begin
        ram    = $urandom_range(1) ? gdb_ref_ecc::ONU_SHARED : gdb_ref_ecc::WINDOW_COPY1;
        choice = BANK_ACTIVE;
      end
    endcase
  endtask

  // The first free word from AHEAD_SLOTS slots past the scrub address, in
  // the order of the scrub. The copies of the ONU table share the address
  // {port, bank, onu[6:2]}, of which a fallback copy holds its port's part.
  function int unsigned free_word(int unsigned ram, bank_choice_e choice);
    int unsigned depth;
    int unsigned address;
    int unsigned word;
    depth = ecc().unit_words(ram);
    for (int unsigned k = 0; k < depth; k++) begin
      address = (ecc().scrub_position(ram) + AHEAD_SLOTS + k) % depth;
      word = address;
      if (ram >= gdb_ref_ecc::FALLBACK_FIRST && ram < gdb_ref_ecc::WINDOW_COPY0) begin
        if ((address >> 6) != ram - gdb_ref_ecc::FALLBACK_FIRST) continue;
        word = address & 6'h3F;
      end
      if (free(ram, word, choice)) return word;
    end
    fail($sformatf("RAM %0d has no free word", ram));
    return 0;
  endfunction

  function bit free(int unsigned ram, int unsigned word, bank_choice_e choice);
    int unsigned port_index;
    int unsigned bank_index;
    if (ram < gdb_ref_ecc::SLA_INSTANCES) return word >= ALLOCS_MOST;
    if (ram < gdb_ref_ecc::WINDOW_COPY0) begin
      port_index = word >> 6;
      bank_index = (word >> 5) & 1;
      if (ram >= gdb_ref_ecc::FALLBACK_FIRST) return (word & 5'h1F) >= ONU_WORDS_FREE;
    end else if (ram <= gdb_ref_ecc::WINDOW_COPY1) begin
      port_index = word >> 7;
      bank_index = (word >> 6) & 1;
    end else if (ram == gdb_ref_ecc::PHASE) begin
      port_index = word >> 8;
      bank_index = (word >> 7) & 1;
    end else if (ram == gdb_ref_ecc::HINT) begin
      return (word & 9'h1FF) >= ALLOCS_MOST;
    end else if (ram == gdb_ref_ecc::WORK) begin
      return word >= WORK_FREE;
    end else if (ram >= gdb_ref_ecc::COUNTERS_FIRST) begin
      return word >= ONUS_MOST;
    end else if (ram >= gdb_ref_ecc::LIST_FIRST) begin
      return word >= LIST_FREE;
    end else begin
      return word >= ALLOCS_MOST;
    end
    if (choice == BANK_ACTIVE && bank_index != env.model.ecc.bank[port_index]) return 0;
    if (choice == BANK_SHADOW && bank_index == env.model.ecc.bank[port_index]) return 0;
    if (ram <= gdb_ref_ecc::ONU_SHARED) return (word & 5'h1F) >= ONU_WORDS_FREE;
    return 1;
  endfunction

endclass
