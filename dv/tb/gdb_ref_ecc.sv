// =============================================================================
// gdb_ref_ecc.sv : RAM error correction, scrub and injection model
// =============================================================================

class gdb_ref_ecc;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned INSTANCES = 96;
  localparam int unsigned GROUPS = 7;
  localparam int unsigned SLOT_CYCLES = 4;
  localparam longint INTERVAL_RESET = 75937;
  localparam int unsigned COUNT_MOST = 65535;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [2:0] IRQ_MASK_RESET = 3'b100;

  // Register offsets of the global block
  localparam logic [19:0] GLOBAL_IRQ = 20'h0_0020;
  localparam logic [19:0] GLOBAL_IRQ_MASK = 20'h0_0024;
  localparam logic [19:0] SCRUB_INTERVAL = 20'h0_0040;
  localparam logic [19:0] ECC_CLEAR = 20'h0_0044;
  localparam logic [19:0] ECC_FIRST = 20'h0_0048;
  localparam logic [19:0] SCRUB_WRITES = 20'h0_004C;
  localparam logic [19:0] ECC_TARGET = 20'h0_0050;
  localparam logic [19:0] ECC_INJECT = 20'h0_0054;
  localparam logic [19:0] ECC_COUNT = 20'h0_0060;

  // RAM instances
  localparam int unsigned SLA_INSTANCES = 48;
  localparam int unsigned ONU_COPY0 = 48;
  localparam int unsigned ONU_COPY1 = 49;
  localparam int unsigned ONU_SHARED = 50;
  localparam int unsigned FALLBACK_FIRST = 51;
  localparam int unsigned WINDOW_COPY0 = 55;
  localparam int unsigned WINDOW_COPY1 = 56;
  localparam int unsigned PHASE = 57;
  localparam int unsigned DEMAND_FIRST = 58;
  localparam int unsigned FLIGHT_FIRST = 62;
  localparam int unsigned LINK_FIRST = 66;
  localparam int unsigned KEPT_FIRST = 70;
  localparam int unsigned HINT = 74;
  localparam int unsigned CREDIT_FIRST = 75;
  localparam int unsigned ESTIMATE_FIRST = 79;
  localparam int unsigned WORK = 83;
  localparam int unsigned LIST_FIRST = 84;
  localparam int unsigned COUNTERS_FIRST = 92;

  // Counting groups
  localparam int unsigned GROUP_OCCUPANCY = 0;
  localparam int unsigned GROUP_CREDIT = 1;
  localparam int unsigned GROUP_ESTIMATE = 2;
  localparam int unsigned GROUP_WORK = 3;
  localparam int unsigned GROUP_TABLES = 4;
  localparam int unsigned GROUP_LISTS = 5;
  localparam int unsigned GROUP_SUPERVISOR = 6;

  // Scrub units: one per SLA column, one per table, one per other RAM
  localparam int unsigned UNIT_ONU = 48;
  localparam int unsigned UNIT_WINDOW = 49;
  localparam int unsigned UNITS = INSTANCES - 7;

  typedef enum int {
    LANE_CLEAN,
    LANE_CORRECTED,
    LANE_UNCORRECTABLE
  } lane_state_e;

  typedef enum int {
    ACTION_COUNT,
    ACTION_STORE,
    ACTION_SCRUB_WRITE,
    ACTION_INJECT_DONE
  } action_kind_e;

  // A change that the block makes at the end of a later cycle
  typedef struct {
    longint       cycle;
    action_kind_e kind;
    int unsigned  ram;
    int unsigned  word;
    int unsigned  lane;
    bit           uncorrectable;
    logic [127:0] flips;
  } action_t;

  // ===========================================================================
  // State
  // ===========================================================================

  int unsigned         num_ports;
  longint              now;

  // Registers
  longint              scrub_interval;
  longint              timer_from;
  logic        [  2:0] irq;
  logic        [  2:0] irq_mask;
  int unsigned         corrected        [GROUPS];
  int unsigned         uncorrectable    [GROUPS];
  int unsigned         scrub_writes;
  int unsigned         group_writes     [GROUPS];  // scrub writes of each group, for cover points
  bit                  first_valid;
  int unsigned         first_instance;
  int unsigned         first_word;
  int unsigned         first_lane;
  logic        [ 22:0] target;
  logic        [ 16:0] inject;
  longint              clear_cycle;

  // Injection command
  bit                  pending;
  longint              pending_from;
  bit                  inject_scheduled;
  longint              inject_take;
  longint              inject_done;

  // Bank bit of each port, stored flips of each lane, scrub addresses and
  // repair requests of the two tables
  bit                  bank             [    ];
  logic        [127:0] flips[longint];
  int unsigned         scrub_address    [ UNITS];
  bit                  repair_pending   [     2];
  int unsigned         repair_word      [     2];
  action_t             actions          [     $];

  // Totals since reset, for tests that follow the slots
  longint              slots;
  longint              injections_made;
  longint              lookups_bad;
  longint              writes_dropped;

  // Counts of datapath reads whose number the specification leaves to the
  // block are kept apart, as a lower bound
  bit                  count_open       [GROUPS];

  function new(int unsigned num_ports = NUM_PORTS);
    this.num_ports = num_ports;
    bank = new[num_ports];
    reset();
  endfunction

  function void reset();
    scrub_interval = INTERVAL_RESET;
    timer_from = INIT_SWEEP_CYCLES;
    irq = '0;
    irq_mask = IRQ_MASK_RESET;
    foreach (corrected[g]) begin
      corrected[g] = 0;
      uncorrectable[g] = 0;
      count_open[g] = 0;
      group_writes[g] = 0;
    end
    scrub_writes = 0;
    first_valid = 0;
    first_instance = 0;
    first_word = 0;
    first_lane = 0;
    target = '0;
    inject = '0;
    clear_cycle = -1;
    pending = 0;
    pending_from = -1;
    inject_scheduled = 0;
    inject_take = -1;
    inject_done = -1;
    foreach (bank[p]) bank[p] = 0;
    flips.delete();
    foreach (scrub_address[u]) scrub_address[u] = 0;
    foreach (repair_pending[k]) begin
      repair_pending[k] = 0;
      repair_word[k] = 0;
    end
    actions.delete();
    slots = 0;
    injections_made = 0;
    lookups_bad = 0;
    writes_dropped = 0;
    now = -1;
  endfunction

  // ===========================================================================
  // Catalogue
  // ===========================================================================

  function int unsigned words(int unsigned ram);
    if (ram < SLA_INSTANCES) return ALLOCS_PER_PORT;
    if (ram <= ONU_SHARED) return 256;
    if (ram < WINDOW_COPY0) return 64;
    if (ram <= WINDOW_COPY1) return 512;
    if (ram == PHASE) return 1024;
    if (ram == HINT) return 4096;
    if (ram == WORK) return 256;
    if (ram >= COUNTERS_FIRST) return ONUS_PER_PORT;
    if (ram >= LIST_FIRST) return GRANTS_PER_LIST;
    return ALLOCS_PER_PORT;
  endfunction

  function int unsigned lanes(int unsigned ram);
    if (ram >= ONU_COPY0 && ram < WINDOW_COPY0) return 4;
    if (ram == WINDOW_COPY0 || ram == WINDOW_COPY1) return 2;
    if (ram == WORK) return 2;
    if (ram >= LIST_FIRST && ram < COUNTERS_FIRST) return 2;
    return 1;
  endfunction

  function int unsigned data_bits(int unsigned ram, int unsigned lane);
    if (ram < SLA_INSTANCES) return (ram % 6 == 5) ? 16 : 32;
    if (ram < WINDOW_COPY0) return 16;
    if (ram <= WINDOW_COPY1) return 32;
    if (ram == PHASE) return 24;
    if (ram < FLIGHT_FIRST) return 40;
    if (ram < LINK_FIRST) return 20;
    if (ram < KEPT_FIRST) return 9;
    if (ram < HINT) return 17;
    if (ram == HINT) return 16;
    if (ram < ESTIMATE_FIRST) return 57;
    if (ram < WORK) return 24;
    if (ram == WORK) return 48;
    if (ram < COUNTERS_FIRST) return lane == 0 ? 49 : 48;
    return 48;
  endfunction

  // Least r with 2^(r-1) - r >= k
  static function int unsigned check_bits(int unsigned k);
    int unsigned r;
    r = 2;
    while ((1 << (r - 1)) - r < k) r++;
    return r;
  endfunction

  function int unsigned codeword_bits(int unsigned ram, int unsigned lane);
    int unsigned k;
    k = data_bits(ram, lane);
    return k + check_bits(k);
  endfunction

  function int unsigned group(int unsigned ram);
    if (ram < DEMAND_FIRST) return GROUP_TABLES;
    if (ram < CREDIT_FIRST) return GROUP_OCCUPANCY;
    if (ram < ESTIMATE_FIRST) return GROUP_CREDIT;
    if (ram < WORK) return GROUP_ESTIMATE;
    if (ram == WORK) return GROUP_WORK;
    if (ram < COUNTERS_FIRST) return GROUP_LISTS;
    return GROUP_SUPERVISOR;
  endfunction

  // Cycles from a read to its corrected data
  function int unsigned latency(int unsigned ram);
    return (ram < SLA_INSTANCES || ram == WORK) ? 2 : 1;
  endfunction

  // Cycles from the scrub read to the write reaching the array. The masked
  // table RAMs and the demand RAM register their writes.
  function int unsigned reach(int unsigned ram);
    if (ram >= ONU_COPY0 && ram <= WINDOW_COPY1) return latency(ram) + 2;
    if (ram >= DEMAND_FIRST && ram < FLIGHT_FIRST) return latency(ram) + 2;
    return latency(ram) + 1;
  endfunction

  function int unsigned unit_of(int unsigned ram);
    if (ram < SLA_INSTANCES) return ram;
    if (ram < WINDOW_COPY0) return UNIT_ONU;
    if (ram <= WINDOW_COPY1) return UNIT_WINDOW;
    return ram - 7;
  endfunction

  static function int unsigned sla_instance(int unsigned p, int unsigned bank_index,
                                            int unsigned column);
    return 12 * p + 6 * bank_index + column;
  endfunction

  static function int unsigned onu_word(int unsigned p, int unsigned bank_index, int unsigned onu);
    return (p << 6) | (bank_index << 5) | (onu >> 2);
  endfunction

  static function int unsigned fallback_word(int unsigned bank_index, int unsigned onu);
    return (bank_index << 5) | (onu >> 2);
  endfunction

  static function int unsigned window_word(int unsigned p, int unsigned bank_index,
                                           int unsigned window);
    return (p << 7) | (bank_index << 6) | window;
  endfunction

  static function int unsigned phase_word(int unsigned p, int unsigned bank_index,
                                          int unsigned phase);
    return (p << 8) | (bank_index << 7) | phase;
  endfunction

  static function int unsigned hint_word(int unsigned p, int unsigned slot, int unsigned alloc);
    return (p << 10) | (slot << 9) | alloc;
  endfunction

  // ECC_TARGET and ECC_FIRST field layout
  static function logic [31:0] target_value(int unsigned ram, int unsigned lane, int unsigned word);
    return {9'h0, 7'(ram), 2'h0, 2'(lane), 12'(word)};
  endfunction

  static function longint key(int unsigned ram, int unsigned word, int unsigned lane);
    return (longint'(ram) << 16) | (longint'(word) << 2) | longint'(lane);
  endfunction

  // ===========================================================================
  // Stored errors
  // ===========================================================================

  function logic [127:0] stored(int unsigned ram, int unsigned word, int unsigned lane);
    longint index;
    index = key(ram, word, lane);
    return flips.exists(index) ? flips[index] : '0;
  endfunction

  function void store(int unsigned ram, int unsigned word, int unsigned lane, logic [127:0] value);
    longint index;
    index = key(ram, word, lane);
    if (value == '0) begin
      if (flips.exists(index)) flips.delete(index);
    end else begin
      flips[index] = value;
    end
  endfunction

  // Three flips or more have no specified outcome, and no test makes them
  function lane_state_e lane_state(int unsigned ram, int unsigned word, int unsigned lane);
    int unsigned count;
    count = $countones(stored(ram, word, lane));
    if (count == 0) return LANE_CLEAN;
    if (count == 1) return LANE_CORRECTED;
    return LANE_UNCORRECTABLE;
  endfunction

  function bit word_bad(int unsigned ram, int unsigned word);
    for (int unsigned l = 0; l < lanes(ram); l++) begin
      if (lane_state(ram, word, l) == LANE_UNCORRECTABLE) return 1;
    end
    return 0;
  endfunction

  // A write of the lane by the host or the datapath encodes it again
  function void written(int unsigned ram, int unsigned word, int unsigned lane);
    store(ram, word, lane, '0);
  endfunction

  function void word_written(int unsigned ram, int unsigned word);
    for (int unsigned l = 0; l < lanes(ram); l++) written(ram, word, l);
  endfunction

  function int unsigned latent_errors();
    return flips.num();
  endfunction

  // ===========================================================================
  // Counting
  // ===========================================================================

  // A lane read in cycle t whose data are used counts once, in the cycle in
  // which its corrected data leave the wrapper, and is added at the end of
  // the cycle after that.
  function lane_state_e judge(int unsigned ram, int unsigned word, int unsigned lane, longint t);
    lane_state_e state;
    action_t     item;
    state = lane_state(ram, word, lane);
    if (state == LANE_CLEAN) return state;
    item = '{default: 0, kind: ACTION_COUNT};
    item.cycle = t + latency(ram) + 1;
    item.kind = ACTION_COUNT;
    item.ram = ram;
    item.word = word;
    item.lane = lane;
    item.uncorrectable = state == LANE_UNCORRECTABLE;
    actions.push_back(item);
    return state;
  endfunction

  // A datapath read whose number of reads in a solve the specification does
  // not give counts at least once
  function lane_state_e judge_open(int unsigned ram, int unsigned word, int unsigned lane,
                                   longint t);
    lane_state_e state;
    state = judge(ram, word, lane, t);
    if (state != LANE_CLEAN) count_open[group(ram)] = 1;
    return state;
  endfunction

  function void add_count(action_t item);
    int unsigned g;
    g = group(item.ram);
    if (item.uncorrectable) begin
      if (uncorrectable[g] < COUNT_MOST) uncorrectable[g]++;
      irq[2] = 1;
    end else begin
      if (corrected[g] < COUNT_MOST) corrected[g]++;
      irq[1] = 1;
    end
  endfunction

  // ===========================================================================
  // Time
  // ===========================================================================

  function longint interval();
    if (scrub_interval == 0) return 0;
    if (scrub_interval < SLOT_CYCLES) return SLOT_CYCLES;
    return scrub_interval;
  endfunction

  function bit slot_starts(longint t);
    longint n;
    n = interval();
    if (n == 0 || t <= timer_from) return 0;
    return (t - timer_from) % n == 0;
  endfunction

  // First slot start at or after cycle t, or -1 with no slot
  function longint next_slot(longint t);
    longint n;
    longint k;
    n = interval();
    if (n == 0) return -1;
    if (t <= timer_from + n) return timer_from + n;
    k = (t - timer_from + n - 1) / n;
    return timer_from + k * n;
  endfunction

  function void advance(longint cycle);
    while (now < cycle) begin
      now++;
      step(now);
    end
  endfunction

  function void step(longint t);
    action_t later [$];
    action_t due   [$];
    bit      found;

    if (t < INIT_SWEEP_CYCLES) return;
    if (slot_starts(t)) slot(t);

    // A clear takes effect at the end of its cycle, ahead of what is added
    // in that cycle
    if (clear_cycle == t) begin
      foreach (corrected[g]) begin
        corrected[g] = 0;
        uncorrectable[g] = 0;
        count_open[g] = 0;
        group_writes[g] = 0;
      end
      scrub_writes   = 0;
      first_valid    = 0;
      first_instance = 0;
      first_word     = 0;
      first_lane     = 0;
    end

    foreach (actions[i]) begin
      if (actions[i].cycle == t) due.push_back(actions[i]);
      else later.push_back(actions[i]);
    end
    actions = later;
    if (due.size() == 0) return;

    // Lowest instance first, then lowest lane, for the first error
    due.sort(item) with ({item.kind, item.ram, item.lane});
    found = 0;
    foreach (due[i]) begin
      case (due[i].kind)
        ACTION_COUNT: begin
          add_count(due[i]);
          if (due[i].uncorrectable && !first_valid && !found) begin
            found = 1;
            first_valid = 1;
            first_instance = due[i].ram;
            first_word = due[i].word;
            first_lane = due[i].lane;
          end
        end
        ACTION_STORE: store(due[i].ram, due[i].word, due[i].lane, due[i].flips);
        ACTION_SCRUB_WRITE: begin
          if (scrub_writes < COUNT_MOST) scrub_writes++;
          group_writes[group(due[i].ram)]++;
        end
        ACTION_INJECT_DONE: begin
          store(due[i].ram, due[i].word, due[i].lane, stored(due[i].ram, due[i].word, due[i].lane
                ) ^ due[i].flips);
          injections_made++;
        end
        default: ;
      endcase
    end
    if (inject_scheduled && t >= inject_done) begin
      inject_scheduled = 0;
      pending = 0;
    end
  endfunction

  function void schedule(longint cycle, action_kind_e kind, int unsigned ram, int unsigned word,
                         int unsigned lane, logic [127:0] value = '0);
    action_t item;
    item = '{default: 0, kind: ACTION_COUNT};
    item.cycle = cycle;
    item.kind = kind;
    item.ram = ram;
    item.word = word;
    item.lane = lane;
    item.flips = value;
    actions.push_back(item);
  endfunction

  // ===========================================================================
  // Scrub slot
  // ===========================================================================

  // Every RAM is taken to make its read in every slot, which holds when no
  // other access of it falls in the slot's first cycle
  function void slot(longint s);
    int unsigned injected_unit;
    slots++;
    injected_unit = UNITS;
    if (pending && !inject_scheduled && s >= pending_from) begin
      injected_unit = unit_of(target[22:16]);
      start_injection(s);
    end
    for (int unsigned u = 0; u < UNITS; u++) begin
      if (u == injected_unit) continue;
      if (u == UNIT_ONU) scrub_onu_table(s);
      else if (u == UNIT_WINDOW) scrub_window_table(s);
      else scrub_ram(u < SLA_INSTANCES ? u : u + 7, s);
    end
  endfunction

  function void start_injection(longint s);
    int unsigned ram;
    int unsigned word;
    int unsigned lane;
    logic [127:0] value;
    ram = target[22:16];
    word = target[11:0];
    lane = target[13:12];
    value = '0;
    value[inject[6:0]] = 1'b1;
    if (inject[16]) value[inject[14:8]] = 1'b1;
    inject_scheduled = 1;
    inject_take = s + latency(ram) + 1;
    inject_done = s + reach(ram);
    schedule(inject_done, ACTION_INJECT_DONE, ram, word, lane, value);
  endfunction

  function void scrub_ram(int unsigned ram, longint s);
    int unsigned u;
    int unsigned word;
    bit          write;
    u = unit_of(ram);
    word = scrub_address[u];
    write = 0;
    for (int unsigned l = 0; l < lanes(ram); l++) begin
      lane_state_e state;
      state = judge(ram, word, l, s);
      if (state == LANE_CORRECTED) begin
        schedule(s + reach(ram), ACTION_STORE, ram, word, l, '0);
        write = 1;
      end
    end
    if (write) schedule(s + reach(ram) + 1, ACTION_SCRUB_WRITE, ram, word, 0);
    scrub_address[u] = (word + 1) % words(ram);
  endfunction

  // One copy set of a table word: the instances and their word addresses
  function void table_copies(bit onu_table, int unsigned address, output int unsigned ram[$],
                             output int unsigned word[$]);
    ram.delete();
    word.delete();
    if (onu_table) begin
      ram  = '{ONU_COPY0, ONU_COPY1, ONU_SHARED, FALLBACK_FIRST + (address >> 6)};
      word = '{address, address, address, address & 6'h3F};
    end else begin
      ram  = '{WINDOW_COPY0, WINDOW_COPY1};
      word = '{address, address};
    end
  endfunction

  function void scrub_table(bit onu_table, longint s, int unsigned address);
    int unsigned ram        [$];
    int unsigned word       [$];
    int unsigned lane_count;
    table_copies(onu_table, address, ram, word);
    lane_count = lanes(ram[0]);
    foreach (ram[c]) begin
      bit write;
      write = 0;
      for (int unsigned l = 0; l < lane_count; l++) begin
        lane_state_e state;
        bit          readable_elsewhere;
        state = judge(ram[c], word[c], l, s);
        readable_elsewhere = 0;
        foreach (ram[o]) begin
          if (o != c && lane_state(ram[o], word[o], l) != LANE_UNCORRECTABLE) begin
            readable_elsewhere = 1;
          end
        end
        if (state == LANE_CORRECTED || (state == LANE_UNCORRECTABLE && readable_elsewhere)) begin
          schedule(s + reach(ram[c]), ACTION_STORE, ram[c], word[c], l, '0);
          write = 1;
        end
      end
      if (write) begin
        schedule(s + reach(ram[c]) + 1, ACTION_SCRUB_WRITE, ram[c], word[c], 0);
      end
    end
  endfunction

  function void scrub_onu_table(longint s);
    if (repair_pending[0]) begin
      scrub_table(1, s, repair_word[0]);
      repair_pending[0] = 0;
      return;
    end
    scrub_table(1, s, scrub_address[UNIT_ONU]);
    scrub_address[UNIT_ONU] = (scrub_address[UNIT_ONU] + 1) % words(ONU_COPY0);
  endfunction

  function void scrub_window_table(longint s);
    if (repair_pending[1]) begin
      scrub_table(0, s, repair_word[1]);
      repair_pending[1] = 0;
      return;
    end
    scrub_table(0, s, scrub_address[UNIT_WINDOW]);
    scrub_address[UNIT_WINDOW] = (scrub_address[UNIT_WINDOW] + 1) % words(WINDOW_COPY0);
  endfunction

  // A reader of a table copy that finds a lane uncorrectable asks for a
  // repair of its word, unless the table has one pending. A fallback
  // copy's word is named by its ONU table address.
  function void request_repair(int unsigned ram, int unsigned word);
    int unsigned index;
    int unsigned address;
    if (ram < ONU_COPY0 || ram > WINDOW_COPY1) return;
    index   = (ram >= WINDOW_COPY0) ? 1 : 0;
    address = word;
    if (ram >= FALLBACK_FIRST && ram < WINDOW_COPY0) begin
      address = ((ram - FALLBACK_FIRST) << 6) | word;
    end
    if (repair_pending[index]) return;
    repair_pending[index] = 1;
    repair_word[index] = address;
  endfunction

  // Words of the scrub address of a RAM, which the copies of a table share
  function int unsigned unit_words(int unsigned ram);
    if (unit_of(ram) == UNIT_ONU) return words(ONU_COPY0);
    return words(ram);
  endfunction

  // Scrub address of a RAM, for a test that places an error ahead of it
  function int unsigned scrub_position(int unsigned ram);
    return scrub_address[unit_of(ram)];
  endfunction

  // Cycle of the next slot whose scrub read reaches the word, when no slot is
  // skipped, taken by an injection or by a repair
  function longint scrub_reaches(int unsigned ram, int unsigned word, longint t);
    longint first;
    longint ahead;
    first = next_slot(t + 1);
    if (first < 0) return -1;
    ahead = (longint'(word) - longint'(scrub_position(ram)) + unit_words(ram)) % unit_words(ram);
    return first + ahead * interval();
  endfunction

  // ===========================================================================
  // Host accesses of the global registers
  // ===========================================================================

  function bit owns(logic [19:0] address);
    return address == GLOBAL_IRQ || address == GLOBAL_IRQ_MASK ||
        (address >= SCRUB_INTERVAL && address <= ECC_INJECT && address[1:0] == 0) ||
        (address >= ECC_COUNT && address < ECC_COUNT + 4 * GROUPS && address[1:0] == 0);
  endfunction

  // Whether a start names something the build lacks
  function bit start_refused(logic [22:0] target_word, logic [16:0] command);
    int unsigned ram;
    int unsigned lane;
    int unsigned bits;
    ram  = target_word[22:16];
    lane = target_word[13:12];
    if (ram >= INSTANCES) return 1;
    if (target_word[11:0] >= words(ram)) return 1;
    if (lane >= lanes(ram)) return 1;
    bits = codeword_bits(ram, lane);
    if (command[6:0] >= bits) return 1;
    if (command[16] && (command[14:8] >= bits || command[14:8] == command[6:0])) return 1;
    return 0;
  endfunction

  // A write completed in cycle t. Returns the PSLVERR the block must give.
  function bit host_write(logic [19:0] address, logic [31:0] data, longint t);
    case (address)
      GLOBAL_IRQ: begin
        irq[2:1] = irq[2:1] & ~data[2:1];
        return 0;
      end
      GLOBAL_IRQ_MASK: begin
        irq_mask = data[2:0];
        return 0;
      end
      SCRUB_INTERVAL: begin
        scrub_interval = data;
        timer_from = t + 1;
        return 0;
      end
      ECC_CLEAR: begin
        if (data[0]) clear_cycle = t;
        return 0;
      end
      ECC_TARGET: begin
        if (pending) return 1;
        target = data[22:0] & 23'h7F3FFF;
        return 0;
      end
      ECC_INJECT: begin
        if (data[30]) begin
          if (pending) cancel(t);
          return 0;
        end
        if (pending) return 1;
        if (data[31]) begin
          if (start_refused(target, data[16:0])) return 1;
          pending = 1;
          pending_from = t + 1;
        end
        inject = data[16:0] & 17'h17F7F;
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // An injection write taken by the write port in the cycle of the cancel or
  // before it is made, and no later one
  function void cancel(longint t);
    action_t kept[$];
    pending = 0;
    if (!inject_scheduled) return;
    inject_scheduled = 0;
    if (inject_take <= t) return;
    foreach (actions[i]) if (actions[i].kind != ACTION_INJECT_DONE) kept.push_back(actions[i]);
    actions = kept;
  endfunction

  // Value of a read answered at the edge after cycle t, with its PSLVERR
  function logic [31:0] host_read(logic [19:0] address, output bit error);
    error = 0;
    case (address)
      GLOBAL_IRQ: return {29'h0, irq[2:1], 1'b0};
      GLOBAL_IRQ_MASK: return {29'h0, irq_mask};
      SCRUB_INTERVAL: return 32'(scrub_interval);
      ECC_CLEAR: return '0;
      ECC_FIRST:
      return {first_valid, 8'h0, 7'(first_instance), 2'h0, 2'(first_lane), 12'(first_word)};
      SCRUB_WRITES: return {16'h0, 16'(scrub_writes)};
      ECC_TARGET: return {9'h0, target};
      ECC_INJECT: return {pending, 14'h0, inject};
      default: begin
        if (address >= ECC_COUNT && address < ECC_COUNT + 4 * GROUPS) begin
          int unsigned g;
          g = (address - ECC_COUNT) / 4;
          return {16'(uncorrectable[g]), 16'(corrected[g])};
        end
        error = 1;
        return '0;
      end
    endcase
  endfunction

  // Bits 2:1 of GLOBAL_IRQ, bit 0 belongs to the hint checks
  function logic [2:0] irq_bits();
    return {irq[2:1], 1'b0};
  endfunction

  // ===========================================================================
  // Table banks
  // ===========================================================================

  // The background copy writes every lane of the new active bank into the new
  // shadow bank of every copy, corrected and encoded again, or as stored when
  // it reads uncorrectable. Reads that find an error count, and a bad lane of
  // a table asks for a repair. The copy is taken as one step at the swap.
  function void bank_swap(int unsigned p, longint t);
    int unsigned active;
    int unsigned shadow;
    bank[p] = !bank[p];
    active  = bank[p];
    shadow  = !bank[p];

    for (int unsigned c = 0; c < 6; c++) begin
      int unsigned from;
      int unsigned to;
      from = sla_instance(p, active, c);
      to   = sla_instance(p, shadow, c);
      for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) copy_lane(from, a, 0, to, a, t);
    end

    for (int unsigned o = 0; o < ONUS_PER_PORT; o += 4) begin
      int unsigned from_word;
      int unsigned to_word;
      from_word = onu_word(p, active, o);
      to_word   = onu_word(p, shadow, o);
      for (int unsigned l = 0; l < 4; l++) begin
        lane_state_e state;
        logic [127:0] value;
        state = judge(ONU_SHARED, from_word, l, t);
        value = (state == LANE_UNCORRECTABLE) ? stored(ONU_SHARED, from_word, l) : '0;
        if (state == LANE_UNCORRECTABLE) request_repair(ONU_SHARED, from_word);
        store(ONU_COPY0, to_word, l, value);
        store(ONU_COPY1, to_word, l, value);
        store(ONU_SHARED, to_word, l, value);
        store(FALLBACK_FIRST + p, fallback_word(shadow, o), l, value);
      end
    end

    for (int unsigned w = 0; w < WINDOWS_PER_PORT; w++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        lane_state_e state;
        logic [127:0] value;
        state = judge(WINDOW_COPY0, window_word(p, active, w), l, t);
        value = (state == LANE_UNCORRECTABLE) ? stored(WINDOW_COPY0, window_word(p, active, w), l) :
            '0;
        if (state == LANE_UNCORRECTABLE) request_repair(WINDOW_COPY0, window_word(p, active, w));
        store(WINDOW_COPY0, window_word(p, shadow, w), l, value);
        store(WINDOW_COPY1, window_word(p, shadow, w), l, value);
      end
    end
  endfunction

  function void copy_lane(int unsigned from, int unsigned from_word, int unsigned lane,
                          int unsigned to, int unsigned to_word, longint t);
    lane_state_e state;
    state = judge(from, from_word, lane, t);
    store(to, to_word, lane, state == LANE_UNCORRECTABLE ? stored(from, from_word, lane) : '0);
  endfunction

  // Host writes of the shadow bank of port p, taken in the cycle in which
  // they complete
  function void sla_written(int unsigned p, int unsigned alloc, int unsigned column);
    host_written(sla_instance(p, !bank[p], column), alloc, 0);
  endfunction

  function void onu_written(int unsigned p, int unsigned onu);
    int unsigned shadow;
    shadow = !bank[p];
    host_written(ONU_COPY0, onu_word(p, shadow, onu), onu % 4);
    host_written(ONU_COPY1, onu_word(p, shadow, onu), onu % 4);
    host_written(ONU_SHARED, onu_word(p, shadow, onu), onu % 4);
    host_written(FALLBACK_FIRST + p, fallback_word(shadow, onu), onu % 4);
  endfunction

  function void window_written(int unsigned p, int unsigned window, int unsigned host_word);
    host_written(WINDOW_COPY0, window_word(p, !bank[p], window), host_word);
    host_written(WINDOW_COPY1, window_word(p, !bank[p], window), host_word);
  endfunction

  // A write that reaches the word after its scrub read and before the scrub
  // write drops that write, so the corrections of the word's other lanes
  // are not made either (section 18.7)
  function void host_written(int unsigned ram, int unsigned word, int unsigned lane);
    action_t kept  [$];
    bit      found;
    written(ram, word, lane);
    found = 0;
    foreach (actions[i]) begin
      if (actions[i].kind == ACTION_STORE && actions[i].ram == ram && actions[i].word == word) begin
        found = 1;
      end
    end
    if (!found) return;
    foreach (actions[i]) begin
      if (actions[i].kind == ACTION_STORE || actions[i].kind == ACTION_SCRUB_WRITE) begin
        if (actions[i].ram == ram && actions[i].word == word) continue;
      end
      kept.push_back(actions[i]);
    end
    actions = kept;
    writes_dropped++;
  endfunction

  // The walk of a passing commit of p writes each size word of the shadow
  // bank, and the phase entries 0 to 2^L - 1 of the port's shadow bank
  function void walk_writes(int unsigned p, int unsigned phase_log2);
    int unsigned shadow;
    shadow = !bank[p];
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) written(sla_instance(p, shadow, 5), a, 0);
    for (int unsigned n = 0; n < (1 << phase_log2); n++)
    written(PHASE, phase_word(p, shadow, n), 0);
  endfunction

  // The solver's read of the phase entry of its frame in the active bank
  function bit phase_bad(int unsigned p, int unsigned phase, longint t);
    return judge(PHASE, phase_word(p, bank[p], phase), 0, t) == LANE_UNCORRECTABLE;
  endfunction

  // ===========================================================================
  // Commit walk
  // ===========================================================================

  // Checks 22 to 24 of the walk over p's shadow bank, in the walk's order of
  // ONUs, allocations and windows. The walk reads a window again for the
  // placement and each frame phase, so its counts are a floor. Returns the
  // code, or 0 when every entry reads.
  function int unsigned walk_check(int unsigned p, longint t, output int unsigned entry);
    int unsigned shadow;
    int unsigned code;
    shadow = !bank[p];
    code   = 0;
    entry  = 0;
    for (int unsigned o = 0; o < ONUS_PER_PORT; o++) begin
      if (judge_open(ONU_SHARED, onu_word(p, shadow, o), o % 4, t) == LANE_UNCORRECTABLE) begin
        request_repair(ONU_SHARED, onu_word(p, shadow, o));
        if (code == 0) begin
          code  = 22;
          entry = o;
        end
      end
    end
    for (int unsigned a = 0; a < ALLOCS_PER_PORT; a++) begin
      for (int unsigned c = 0; c < 5; c++) begin
        if (judge_open(
                sla_instance(p, shadow, c), a, 0, t
            ) == LANE_UNCORRECTABLE && code == 0) begin
          code  = 23;
          entry = a;
        end
      end
    end
    for (int unsigned w = 0; w < WINDOWS_PER_PORT; w++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (judge_open(WINDOW_COPY1, window_word(p, shadow, w), l, t) == LANE_UNCORRECTABLE) begin
          request_repair(WINDOW_COPY1, window_word(p, shadow, w));
          if (code == 0) begin
            code  = 24;
            entry = w;
          end
        end
      end
    end
    return code;
  endfunction

  // ===========================================================================
  // Datapath readers
  // ===========================================================================

  // Credit engine lookup of allocation a in p's active bank: bad when any of
  // columns 0 to 4 reads uncorrectable. The size column is neither judged
  // nor counted.
  function bit sla_lookup_bad(int unsigned p, int unsigned alloc, longint t);
    bit bad;
    bad = 0;
    for (int unsigned c = 0; c < 5; c++) begin
      if (judge(sla_instance(p, bank[p], c), alloc, 0, t) == LANE_UNCORRECTABLE) bad = 1;
    end
    if (bad) lookups_bad++;
    return bad;
  endfunction

  // Credit word of a lookup or debit, which writes the word again
  function bit credit_bad(int unsigned p, int unsigned alloc, longint t, bit rewritten);
    bit bad;
    bad = judge(CREDIT_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
    if (rewritten) written(CREDIT_FIRST + p, alloc, 0);
    return bad;
  endfunction

  // The solver's read of an ONU entry in ONU copy 0
  function bit solver_onu_bad(int unsigned p, int unsigned onu, longint t);
    bit bad;
    bad = judge_open(ONU_COPY0, onu_word(p, bank[p], onu), onu % 4, t) == LANE_UNCORRECTABLE;
    if (bad) request_repair(ONU_COPY0, onu_word(p, bank[p], onu));
    return bad;
  endfunction

  // The placer's read of an ONU entry in ONU copy 1
  function bit placer_onu_bad(int unsigned p, int unsigned onu, longint t);
    bit bad;
    bad = judge_open(ONU_COPY1, onu_word(p, bank[p], onu), onu % 4, t) == LANE_UNCORRECTABLE;
    if (bad) request_repair(ONU_COPY1, onu_word(p, bank[p], onu));
    return bad;
  endfunction

  // The solver's estimate lookup of a non-reporting entry
  function bit estimate_bad(int unsigned p, int unsigned alloc, longint t);
    return judge(ESTIMATE_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
  endfunction

  // The walk's demand and flight reads of an entry
  function bit occupancy_bad(int unsigned p, int unsigned alloc, longint t);
    bit bad;
    bad = judge_open(DEMAND_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
    if (judge_open(FLIGHT_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE) bad = 1;
    return bad;
  endfunction

  // The placer's read of a window in window copy 0. It reads both host words
  // of the entry, in a number of reads per solve that is not given.
  function bit placer_window_bad(int unsigned p, int unsigned window, longint t);
    bit bad;
    bad = 0;
    for (int unsigned l = 0; l < 2; l++) begin
      if (judge_open(
              WINDOW_COPY0, window_word(p, bank[p], window), l, t
          ) == LANE_UNCORRECTABLE) begin
        bad = 1;
      end
    end
    if (bad) request_repair(WINDOW_COPY0, window_word(p, bank[p], window));
    return bad;
  endfunction

  // The walk's link read of an entry that is not the last of its ONU
  function bit link_bad(int unsigned p, int unsigned alloc, longint t);
    return judge(LINK_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
  endfunction

  // The rotation's read of the kept entry of its allocation
  function bit kept_bad(int unsigned p, int unsigned alloc, longint t);
    return judge(KEPT_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
  endfunction

  // The background copy's read of word 0 of SLA entry a in the new active
  // bank, judged and counted at the swap. A bad word is sent disabled.
  function bit copy_word_bad(int unsigned p, int unsigned alloc);
    return lane_state(sla_instance(p, bank[p], 0), alloc, 0) == LANE_UNCORRECTABLE;
  endfunction

  // The stream's read of list entry i of buffer b of port p. The supervisor
  // reads the entries of its frame as often as its matching needs, so the
  // count of a list with an error is a floor.
  function bit list_entry_bad(int unsigned p, int unsigned buffer, int unsigned index, longint t);
    bit bad;
    bad = 0;
    for (int unsigned l = 0; l < 2; l++) begin
      if (judge_open(LIST_FIRST + 2 * p + buffer, index, l, t) == LANE_UNCORRECTABLE) bad = 1;
    end
    return bad;
  endfunction

  // The placer writes entries 0 to n - 1 of the buffer it builds in
  function void list_written(int unsigned p, int unsigned buffer, int unsigned entries);
    for (int unsigned i = 0; i < entries; i++) word_written(LIST_FIRST + 2 * p + buffer, i);
  endfunction

  // A rebuild writes the link of every allocation that it links behind
  // another of its ONU, which is every one but the last of each new list.
  // The last ones and the unlinked ones keep their words, errors included.
  function void links_written(int unsigned p, int unsigned allocs[$]);
    foreach (allocs[i]) written(LINK_FIRST + p, allocs[i], 0);
  endfunction

  // A report reads the flight word alone, because it replaces the demand
  // and the stamp
  function bit report_flight_bad(int unsigned p, int unsigned alloc, longint t);
    return judge(FLIGHT_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
  endfunction

  // A write-back reads the demand word alone, because it replaces the
  // in-flight words and the tag
  function bit writeback_demand_bad(int unsigned p, int unsigned alloc, longint t);
    return judge(DEMAND_FIRST + p, alloc, 0, t) == LANE_UNCORRECTABLE;
  endfunction

  // A report or write-back of the allocation writes its demand and flight
  // words whole
  function void occupancy_written(int unsigned p, int unsigned alloc);
    written(DEMAND_FIRST + p, alloc, 0);
    written(FLIGHT_FIRST + p, alloc, 0);
  endfunction

  // ===========================================================================
  // Host reads of tables and live windows
  // ===========================================================================

  // The lanes that a host read of a port block address uses, as instance,
  // word and lane. Returns 0 for an address outside the tables and windows.
  function bit host_lanes(int unsigned p, logic [19:0] offset, output int unsigned ram[$],
                          output int unsigned word[$], output int unsigned lane[$]);
    int unsigned shadow;
    int unsigned index;
    ram.delete();
    word.delete();
    lane.delete();
    shadow = !bank[p];
    if (offset >= 20'h4000) begin
      index = (offset - 20'h4000) / 32;
      if (((offset - 20'h4000) % 32) / 4 >= 5) return 0;
      ram.push_back(sla_instance(p, shadow, ((offset - 20'h4000) % 32) / 4));
      word.push_back(index);
      lane.push_back(0);
    end else if (offset >= 20'h3000) begin
      ram.push_back(ESTIMATE_FIRST + p);
      word.push_back((offset - 20'h3000) / 8);
      lane.push_back(0);
    end else if (offset >= 20'h2000) begin
      ram.push_back(CREDIT_FIRST + p);
      word.push_back((offset - 20'h2000) / 8);
      lane.push_back(0);
    end else if (offset >= 20'h1000) begin
      ram  = '{DEMAND_FIRST + p, FLIGHT_FIRST + p};
      word = '{(offset - 20'h1000) / 8, (offset - 20'h1000) / 8};
      lane = '{0, 0};
    end else if (offset >= 20'h0C00) begin
      ram.push_back(COUNTERS_FIRST + p);
      word.push_back((offset - 20'h0C00) / 8);
      lane.push_back(0);
    end else if (offset >= 20'h0800) begin
      return 0;
    end else if (offset >= 20'h0600) begin
      index = (offset - 20'h0600) / 8;
      ram.push_back(WINDOW_COPY0);
      word.push_back(window_word(p, shadow, index));
      lane.push_back(((offset - 20'h0600) % 8) / 4);
    end else if (offset >= 20'h0400) begin
      index = (offset - 20'h0400) / 4;
      ram.push_back(ONU_SHARED);
      word.push_back(onu_word(p, shadow, index));
      lane.push_back(index % 4);
    end else begin
      return 0;
    end
    return 1;
  endfunction

  // A host read completed in cycle t: counts its lanes, asks for a table
  // repair and clears a supervisor word. Returns the PSLVERR due.
  function bit host_table_read(int unsigned p, logic [19:0] offset, longint t);
    int unsigned ram [$];
    int unsigned word[$];
    int unsigned lane[$];
    bit          bad;
    if (!host_lanes(p, offset, ram, word, lane)) return 0;
    bad = 0;
    foreach (ram[i]) begin
      if (judge(ram[i], word[i], lane[i], t) == LANE_UNCORRECTABLE) begin
        bad = 1;
        request_repair(ram[i], word[i]);
      end
      if (ram[i] >= COUNTERS_FIRST) written(ram[i], word[i], lane[i]);
    end
    return bad;
  endfunction

endclass
