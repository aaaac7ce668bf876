// =============================================================================
// gdb_reg_model.svh : register map and host sequences
// =============================================================================

typedef enum int {
  COMMIT_IDLE     = 0,
  COMMIT_BUSY     = 1,
  COMMIT_DONE     = 2,
  COMMIT_REJECTED = 3
} commit_state_e;

typedef struct {
  bit          done;
  bit          passed;
  int unsigned state;
  int unsigned code;
  int unsigned entry;
  bit          timed_out;
  bit          refused;
  longint      request_cycle;
  longint      done_cycle;
} commit_result_t;

// Activity window order
typedef enum int {
  ACTIVITY_CYCLES          = 0,
  ACTIVITY_SOLVER          = 1,
  ACTIVITY_CREDIT          = 2,
  ACTIVITY_INGRESS         = 3,
  ACTIVITY_MONITOR         = 4,
  ACTIVITY_PLACER          = 5,
  ACTIVITY_GRANT_OUTPUT    = 6,
  ACTIVITY_SUPERVISOR      = 7,
  ACTIVITY_STATE_RAMS      = 8,
  ACTIVITY_SOLVE           = 9,
  ACTIVITY_GROUP_OCCUPANCY = 10,
  ACTIVITY_GROUP_CREDIT    = 11,
  ACTIVITY_GROUP_ESTIMATE  = 12,
  ACTIVITY_GROUP_WORK      = 13
} activity_index_e;

class gdb_reg_model;

  // ===========================================================================
  // Address map
  // ===========================================================================

  // Global block
  localparam logic [APB_ADDR_W-1:0] BLOCK_ID = 20'h0_0000;
  localparam logic [APB_ADDR_W-1:0] VERSION = 20'h0_0004;
  localparam logic [APB_ADDR_W-1:0] SIZES0 = 20'h0_0008;
  localparam logic [APB_ADDR_W-1:0] SIZES1 = 20'h0_000C;
  localparam logic [APB_ADDR_W-1:0] SIZES2 = 20'h0_0010;
  localparam logic [APB_ADDR_W-1:0] STATUS = 20'h0_0014;
  localparam logic [APB_ADDR_W-1:0] GLOBAL_IRQ = 20'h0_0020;
  localparam logic [APB_ADDR_W-1:0] GLOBAL_IRQ_MASK = 20'h0_0024;
  localparam logic [APB_ADDR_W-1:0] MALFORMED_HINTS = 20'h0_0028;
  localparam logic [APB_ADDR_W-1:0] ACTIVITY_CLEAR = 20'h0_0030;
  localparam logic [APB_ADDR_W-1:0] SCRUB_INTERVAL = 20'h0_0040;
  localparam logic [APB_ADDR_W-1:0] ECC_CLEAR = 20'h0_0044;
  localparam logic [APB_ADDR_W-1:0] ECC_FIRST = 20'h0_0048;
  localparam logic [APB_ADDR_W-1:0] SCRUB_WRITES = 20'h0_004C;
  localparam logic [APB_ADDR_W-1:0] ECC_TARGET = 20'h0_0050;
  localparam logic [APB_ADDR_W-1:0] ECC_INJECT = 20'h0_0054;
  localparam logic [APB_ADDR_W-1:0] ECC_COUNT = 20'h0_0060;
  localparam logic [APB_ADDR_W-1:0] ACTIVITY_WINDOW = 20'h0_0100;
  localparam int unsigned ACTIVITY_COUNTERS = 18;

  localparam logic [31:0] BLOCK_ID_VALUE = 32'h4744_4241;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  // ECC_INJECT fields
  localparam logic [31:0] INJECT_START = 32'h8000_0000;
  localparam logic [31:0] INJECT_CANCEL = 32'h4000_0000;
  localparam logic [31:0] INJECT_TWO = 32'h0001_0000;

  // Port block
  localparam logic [APB_ADDR_W-1:0] PORT_FIRST = 20'h4_0000;
  localparam logic [APB_ADDR_W-1:0] PORT_STRIDE = 20'h1_0000;

  localparam logic [APB_ADDR_W-1:0] PORT_ENABLE = 20'h0000;
  localparam logic [APB_ADDR_W-1:0] TIMING = 20'h0004;
  localparam logic [APB_ADDR_W-1:0] EQD_MAX = 20'h0008;
  localparam logic [APB_ADDR_W-1:0] GRANT_SIZES = 20'h000C;
  localparam logic [APB_ADDR_W-1:0] POLL = 20'h0010;
  localparam logic [APB_ADDR_W-1:0] PROBE = 20'h0014;
  localparam logic [APB_ADDR_W-1:0] DISCOVERY = 20'h0018;
  localparam logic [APB_ADDR_W-1:0] SERIAL_WINDOW = 20'h001C;
  localparam logic [APB_ADDR_W-1:0] RANGING_WINDOW = 20'h0020;
  localparam logic [APB_ADDR_W-1:0] WAKE_THRESHOLD = 20'h0024;
  localparam logic [APB_ADDR_W-1:0] SUPERVISION = 20'h0028;
  localparam logic [APB_ADDR_W-1:0] PLACED = 20'h0030;
  localparam logic [APB_ADDR_W-1:0] EQD_LIMIT = 20'h0034;
  localparam logic [APB_ADDR_W-1:0] PORT_STATUS = 20'h0038;
  localparam logic [APB_ADDR_W-1:0] RANGING_RESULT = 20'h003C;
  localparam logic [APB_ADDR_W-1:0] COMMIT = 20'h0040;
  localparam logic [APB_ADDR_W-1:0] COMMIT_STATUS = 20'h0044;
  localparam logic [APB_ADDR_W-1:0] RANGING_COMMAND = 20'h0048;
  localparam logic [APB_ADDR_W-1:0] IRQ_STATUS = 20'h0050;
  localparam logic [APB_ADDR_W-1:0] IRQ_MASK = 20'h0054;
  localparam logic [APB_ADDR_W-1:0] EVENT_COUNT = 20'h0080;

  localparam logic [APB_ADDR_W-1:0] PROFILE_TABLE = 20'h0100;
  localparam logic [APB_ADDR_W-1:0] ONU_TABLE = 20'h0400;
  localparam logic [APB_ADDR_W-1:0] WINDOW_TABLE = 20'h0600;
  localparam logic [APB_ADDR_W-1:0] LIVE_STATE = 20'h0800;
  localparam logic [APB_ADDR_W-1:0] SUPERVISOR_WINDOW = 20'h0C00;
  localparam logic [APB_ADDR_W-1:0] OCCUPANCY_WINDOW = 20'h1000;
  localparam logic [APB_ADDR_W-1:0] CREDIT_WINDOW = 20'h2000;
  localparam logic [APB_ADDR_W-1:0] ESTIMATE_WINDOW = 20'h3000;
  localparam logic [APB_ADDR_W-1:0] SLA_TABLE = 20'h4000;
  localparam int unsigned SLA_STRIDE = 32;

  // Port events
  localparam int unsigned EVENT_COMMIT_DONE = 0;
  localparam int unsigned EVENT_COMMIT_REJECTED = 1;
  localparam int unsigned EVENT_REFUSED_WRITE = 2;
  localparam int unsigned EVENT_SYNC_ERROR = 4;
  localparam int unsigned EVENT_SYNC_LOSS = 5;
  localparam int unsigned EVENT_MALFORMED_REPORT = 11;
  localparam int unsigned EVENT_EVENT_ERROR = 12;
  localparam int unsigned EVENT_HINT_DROPPED = 13;
  localparam int unsigned EVENT_FALLBACK = 14;
  localparam int unsigned EVENT_PLACER_FAULT = 15;

  gdb_apb_driver apb;
  gdb_scoreboard scoreboard;
  gdb_port_setup setups            [NUM_PORTS];
  gdb_tally      tally;

  // A walk ends within 10,000 cycles and the swap waits for one frame start
  int unsigned   commit_poll_cycles             = 32;
  int unsigned   commit_poll_limit              = (2 * FRAME_WORDS + 12000) / 32;
  longint        apb_errors;

  function new(gdb_apb_driver driver, gdb_scoreboard board, gdb_port_setup port_setups[NUM_PORTS],
               gdb_tally result);
    apb        = driver;
    scoreboard = board;
    tally      = result;
    foreach (port_setups[p]) setups[p] = port_setups[p];
  endfunction

  function logic [APB_ADDR_W-1:0] port_base(int unsigned port);
    return PORT_FIRST + APB_ADDR_W'(port) * PORT_STRIDE;
  endfunction

  function logic [APB_ADDR_W-1:0] live_address(int unsigned port, int unsigned onu,
                                               int unsigned word);
    return port_base(port) + LIVE_STATE + APB_ADDR_W'(8 * onu + 4 * word);
  endfunction

  // ===========================================================================
  // Single accesses
  // ===========================================================================

  task write(logic [APB_ADDR_W-1:0] address, logic [31:0] data, output bit error,
             input logic [3:0] strobe = 4'hF);
    apb.write(address, data, error, strobe);
    if (apb.timed_out) tally.fail($sformatf("apb: write of %h never completed", address));
    scoreboard.coverage.ecc_access(1, address, data, error, scoreboard.model.ecc);
    if (error) write_refused(address);
  endtask

  // Cover points of refused writes: any PSLVERR, and a refused write to a
  // port's shadow bank or commit register
  function void write_refused(logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] offset;
    scoreboard.coverage.malformed(MALFORMED_APB_ERROR);
    if (address < PORT_FIRST) return;
    offset = (address - PORT_FIRST) % PORT_STRIDE;
    if (offset <= SUPERVISION || offset == COMMIT ||
        (offset >= PROFILE_TABLE && offset < PROFILE_TABLE + 4 * PROFILES_PER_PORT) ||
        (offset >= ONU_TABLE && offset < LIVE_STATE) || offset >= SLA_TABLE) begin
      scoreboard.coverage.commit_seen(COMMIT_ITEM_REFUSED_WRITE);
    end
  endfunction

  task read(logic [APB_ADDR_W-1:0] address, output logic [31:0] data, output bit error);
    apb.read(address, data, error);
    if (apb.timed_out) tally.fail($sformatf("apb: read of %h never completed", address));
    scoreboard.coverage.ecc_access(0, address, data, error, scoreboard.model.ecc);
    if (error) scoreboard.coverage.malformed(MALFORMED_APB_ERROR);
  endtask

  // A write that the test expects to succeed
  task write_ok(logic [APB_ADDR_W-1:0] address, logic [31:0] data);
    bit error;
    write(address, data, error);
    if (error) begin
      apb_errors++;
      tally.fail($sformatf("apb: write of %h = %h answered with PSLVERR", address, data));
    end
  endtask

  task read_ok(logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    bit error;
    read(address, data, error);
    if (error) begin
      apb_errors++;
      tally.fail($sformatf("apb: read of %h answered with PSLVERR", address));
    end
  endtask

  // ===========================================================================
  // Shadow bank
  // ===========================================================================

  // Register images of the port settings, in address order
  function void settings_words(port_cfg_t cfg, output logic [APB_ADDR_W-1:0] offsets[$],
                               output logic [31:0] values[$]);
    offsets = '{
        PORT_ENABLE,
        TIMING,
        EQD_MAX,
        GRANT_SIZES,
        POLL,
        PROBE,
        DISCOVERY,
        SERIAL_WINDOW,
        RANGING_WINDOW,
        WAKE_THRESHOLD,
        SUPERVISION
    };
    values.delete();
    values.push_back({31'h0, cfg.enable});
    values.push_back({cfg.deadline, cfg.cutoff});
    values.push_back({15'h0, cfg.eqd_max});
    values.push_back({cfg.mgmt_words, cfg.report_words, cfg.min_grant});
    values.push_back({8'h0, cfg.stale_frames, cfg.poll_slots, cfg.assured_poll_log2, cfg.poll_log2
                     });
    values.push_back({16'h0, cfg.probe_words});
    values.push_back({16'h0, cfg.ranging_timeout, cfg.discovery_period});
    values.push_back({cfg.serial_size, cfg.serial_offset});
    values.push_back({cfg.ranging_size, cfg.ranging_offset});
    values.push_back({8'h0, cfg.wake_threshold});
    values.push_back({24'h0, cfg.burst_tolerance});
  endfunction

  task write_settings(int unsigned port);
    logic [APB_ADDR_W-1:0] offsets[$];
    logic [          31:0] values [$];
    settings_words(setups[port].shadow.cfg, offsets, values);
    foreach (offsets[i]) write_ok(port_base(port) + offsets[i], values[i]);
  endtask

  task write_sla(int unsigned port, int unsigned alloc);
    logic [$bits(sla_entry_t)-1:0] bits;
    bits = setups[port].shadow.sla[alloc];
    for (int unsigned w = 0; w < SLA_COLUMNS; w++) begin
      write_ok(port_base(port) + SLA_TABLE + APB_ADDR_W'(SLA_STRIDE * alloc + 4 * w),
               bits[w*32+:32]);
      scoreboard.model.ecc.sla_written(port, alloc, w);
    end
  endtask

  task write_onu(int unsigned port, int unsigned onu);
    write_ok(port_base(port) + ONU_TABLE + APB_ADDR_W'(4 * onu), setups[port].shadow.onu[onu]);
    scoreboard.model.ecc.onu_written(port, onu);
  endtask

  task write_profile(int unsigned port, int unsigned index);
    write_ok(port_base(port) + PROFILE_TABLE + APB_ADDR_W'(4 * index),
             setups[port].shadow.profile[index]);
  endtask

  task write_window(int unsigned port, int unsigned index);
    logic [63:0] bits;
    bits = setups[port].shadow.window[index];
    write_ok(port_base(port) + WINDOW_TABLE + APB_ADDR_W'(8 * index), bits[31:0]);
    scoreboard.model.ecc.window_written(port, index, 0);
    write_ok(port_base(port) + WINDOW_TABLE + APB_ADDR_W'(8 * index + 4), bits[63:32]);
    scoreboard.model.ecc.window_written(port, index, 1);
  endtask

  // Writes the used part of a port's shadow bank
  task write_tables(int unsigned port);
    write_settings(port);
    for (int unsigned i = 0; i < PROFILES_PER_PORT; i++) write_profile(port, i);
    for (int unsigned i = 0; i < setups[port].onus_used; i++) write_onu(port, i);
    for (int unsigned i = 0; i < setups[port].allocs_used; i++) write_sla(port, i);
    for (int unsigned i = 0; i < WINDOWS_PER_PORT; i++) write_window(port, i);
  endtask

  // ===========================================================================
  // Commit
  // ===========================================================================

  task read_commit_status(int unsigned port, output commit_result_t result);
    logic [31:0] status;
    bit          error;
    read(port_base(port) + COMMIT_STATUS, status, error);
    result.state  = status[1:0];
    result.done   = status[1:0] == COMMIT_DONE || status[1:0] == COMMIT_REJECTED;
    result.passed = status[1:0] == COMMIT_DONE;
    result.code   = status[12:8];
    result.entry  = status[24:16];
  endtask

  // Requests a commit of the port's shadow bank and polls its status. When
  // the test expects the commit to pass, the model gets the bank at the
  // request edge.
  task commit(int unsigned port, bit expect_pass, output commit_result_t result);
    bit error;

    result = '{default: 0};
    write(port_base(port) + COMMIT, 32'h1, error);
    result.request_cycle = apb.last_edge;
    if (error) begin
      result.refused = 1;
      return;
    end
    scoreboard.coverage.commit_request(scoreboard.frame_phase(port));
    if (expect_pass) post_commit(port, result.request_cycle);
    else post_commit_slot(port, result.request_cycle);
    wait_commit(port, result);
    if (result.passed) commit_passed(port);
  endtask

  // The discovery windows the commit placed must be where the tables put them
  task commit_passed(int unsigned port);
    logic [31:0] placed;
    setups[port].active = setups[port].shadow.copy();
    void'(setups[port].active.place_discovery());
    setups[port].shadow.cfg.serial_start  = setups[port].active.cfg.serial_start;
    setups[port].shadow.cfg.ranging_start = setups[port].active.cfg.ranging_start;
    read_ok(port_base(port) + PLACED, placed);
    tally.check(
        placed == {setups[port].active.cfg.ranging_start, setups[port].active.cfg.serial_start},
        $sformatf(
        "port %0d: PLACED %h, discovery windows expected at %0d and %0d",
        port,
        placed,
        setups[port].active.cfg.serial_start,
        setups[port].active.cfg.ranging_start
        ));
  endtask

  task wait_commit(int unsigned port, inout commit_result_t result);
    commit_result_t status;
    for (int unsigned polls = 0; polls < commit_poll_limit; polls++) begin
      repeat (commit_poll_cycles) @(posedge apb.apb.i_clk);
      read_commit_status(port, status);
      if (status.state == COMMIT_IDLE) begin
        tally.fail($sformatf("port %0d: commit status idle after a request", port));
        break;
      end
      if (status.done) begin
        if (!status.passed) scoreboard.coverage.commit_rejected(status.code);
        result.done       = 1;
        result.state      = status.state;
        result.passed     = status.passed;
        result.code       = status.code;
        result.entry      = status.entry;
        result.done_cycle = apb.last_edge;
        return;
      end
    end
    result.timed_out = 1;
  endtask

  // A commit that the test expects to be rejected still holds the walk slot
  function void post_commit_slot(int unsigned port, longint cycle);
    gdb_host_event host_event;
    host_event        = new();
    host_event.kind   = HOST_COMMIT;
    host_event.port   = port;
    host_event.tables = null;
    host_event.cycle  = cycle;
    scoreboard.post(host_event);
  endfunction

  function void post_commit(int unsigned port, longint cycle);
    gdb_host_event host_event;
    host_event        = new();
    host_event.kind   = HOST_COMMIT;
    host_event.port   = port;
    host_event.tables = setups[port].shadow.copy();
    host_event.cycle  = cycle;
    void'(host_event.tables.place_discovery());
    scoreboard.post(host_event);
  endfunction

  // ===========================================================================
  // Live state
  // ===========================================================================

  function void post_live(int unsigned port, int unsigned onu, int unsigned word, logic [31:0] data,
                          longint cycle);
    gdb_host_event host_event;
    host_event       = new();
    host_event.kind  = HOST_LIVE;
    host_event.port  = port;
    host_event.onu   = onu;
    host_event.word  = word;
    host_event.data  = data;
    host_event.cycle = cycle;
    scoreboard.post(host_event);
  endfunction

  task write_live_delay(int unsigned port, int unsigned onu, int unsigned eqd, bit ranged,
                        output bit error);
    logic [31:0] data;
    data = {7'h0, ranged, 7'h0, 17'(eqd)};
    write(live_address(port, onu, 0), data, error);
    if (!error) begin
      setups[port].live[onu].eqd    = EQD_W'(eqd);
      setups[port].live[onu].ranged = ranged;
      post_live(port, onu, 0, data, apb.last_edge);
    end
  endtask

  task write_live_power(int unsigned port, int unsigned onu, power_state_e power, bit mgmt_req,
                        bit wake, output bit error);
    logic [31:0] data;
    data = {23'h0, wake, 3'h0, mgmt_req, 2'h0, 2'(power)};
    write(live_address(port, onu, 1), data, error);
    if (!error) begin
      setups[port].live[onu].power    = power;
      setups[port].live[onu].mgmt_req = mgmt_req;
      setups[port].live[onu].awake    = wake && (power == POWER_DOZE || power == POWER_SLEEP);
      post_live(port, onu, 1, data, apb.last_edge);
      if (setups[port].live[onu].awake) scoreboard.coverage.power_seen(POWER_AWAKE_BY_HOST);
    end
  endtask

  // A power write that meets a report wake held through an SLA copy can
  // land on either side of it (specification, section 14.2). The awake
  // flag is read once the wake can no longer come, and the model takes the
  // order it shows if that order is one the window allows.
  task settle_awake(int unsigned port, int unsigned onu, longint write_cycle);
    logic   [31:0] word1;
    longint        wake_last;
    bit            error;
    while (scoreboard.model.now < write_cycle) @(posedge apb.apb.i_clk);
    wake_last = scoreboard.model.awake_open_until(port, onu);
    if (wake_last < 0) return;
    while (apb.sys.edge_now() <= wake_last) @(posedge apb.apb.i_clk);
    read(live_address(port, onu, 1), word1, error);
    tally.check(!error && scoreboard.model.awake_read(port, onu, word1[12]), $sformatf(
                "port %0d: ONU %0d awake %0d after a power write in cycle %0d, outside the window",
                port, onu, word1[12], write_cycle));
  endtask

  task write_live(int unsigned port, int unsigned onu, onu_live_t live, output bit error);
    bit second_error;
    write_live_delay(port, onu, live.eqd, live.ranged, error);
    write_live_power(port, onu, power_state_e'(live.power), live.mgmt_req, live.awake,
                     second_error);
    error |= second_error;
  endtask

  task write_all_live(int unsigned port);
    bit error;
    for (int unsigned o = 0; o < setups[port].onus_used; o++) begin
      write_live(port, o, setups[port].live[o], error);
      if (error) tally.fail($sformatf("port %0d: live state write of ONU %0d refused", port, o));
    end
  endtask

  task read_live(int unsigned port, int unsigned onu, output onu_live_t live, output bit error);
    logic [31:0] word0;
    logic [31:0] word1;
    bit          second_error;
    read(live_address(port, onu, 0), word0, error);
    read(live_address(port, onu, 1), word1, second_error);
    live          = '0;
    live.eqd      = word0[16:0];
    live.ranged   = word0[24];
    live.power    = word1[1:0];
    live.mgmt_req = word1[4];
    live.awake    = word1[12];
    error |= second_error;
  endtask

  // ===========================================================================
  // Ranging
  // ===========================================================================

  task range_onu(int unsigned port, int unsigned onu, output bit error);
    gdb_host_event host_event;
    write(port_base(port) + RANGING_COMMAND, 32'(onu), error);
    if (error) scoreboard.coverage.discovery(DISCOVERY_QUEUE_FULL);
    if (!error) begin
      host_event       = new();
      host_event.kind  = HOST_RANGING;
      host_event.port  = port;
      host_event.onu   = onu;
      host_event.cycle = apb.last_edge;
      scoreboard.post(host_event);
    end
  endtask

  // ===========================================================================
  // Status, events and activity
  // ===========================================================================

  // The APB answers with wait states until the initialization sweep ends,
  // so the first read returns only once the block is ready.
  task wait_ready();
    logic [31:0] data;
    read_ok(STATUS, data);
    if (!data[0]) tally.fail("STATUS.ready low after the first read");
  endtask

  task read_port_status(int unsigned port, output int unsigned count, output bit in_sync,
                        output bit solve_busy);
    logic [31:0] data;
    read_ok(port_base(port) + PORT_STATUS, data);
    count      = data[15:0];
    in_sync    = data[16];
    solve_busy = data[17];
  endtask

  task read_event_count(int unsigned port, int unsigned event_index, output int unsigned count);
    logic [31:0] data;
    read_ok(port_base(port) + EVENT_COUNT + APB_ADDR_W'(4 * event_index), data);
    count = data[15:0];
  endtask

  task read_irq_status(int unsigned port, output logic [15:0] status);
    logic [31:0] data;
    read_ok(port_base(port) + IRQ_STATUS, data);
    status = data[15:0];
  endtask

  task clear_irq(int unsigned port, logic [15:0] bits);
    write_ok(port_base(port) + IRQ_STATUS, {16'h0, bits});
  endtask

  // ===========================================================================
  // Error correction
  // ===========================================================================

  // A write of a global ECC register that the model takes in its completion
  // cycle. The answer is checked against the model.
  task ecc_write(logic [APB_ADDR_W-1:0] address, logic [31:0] data, string label);
    bit error;
    bit expected;
    write(address, data, error);
    expected = scoreboard.model.ecc.host_write(address, data, apb.last_edge);
    if (address == GLOBAL_IRQ && data[0]) scoreboard.model.global_irq_written(1);
    tally.check(error == expected, $sformatf(
                "%s: write of %h = %h answered %s, model expects %s",
                label,
                address,
                data,
                error ? "PSLVERR" : "OK",
                expected ? "PSLVERR" : "OK"
                ));
  endtask

  // A read of a global ECC register against the model's value
  task ecc_read(logic [APB_ADDR_W-1:0] address, string label, output logic [31:0] data);
    bit          error;
    bit          expected_error;
    logic [31:0] expected;
    bit          open;
    read(address, data, error);
    expected = scoreboard.model.ecc.host_read(address, expected_error);
    if (address == GLOBAL_IRQ) expected[0] = scoreboard.model.expected_global_irq();

    // A count that takes datapath reads of an unspecified number is a floor
    open = address >= ECC_COUNT && address < ECC_COUNT + 4 * gdb_ref_ecc::GROUPS &&
        scoreboard.model.ecc.count_open[(address-ECC_COUNT)/4];
    if (open) begin
      tally.check(!error && data[15:0] >= expected[15:0] && data[31:16] >= expected[31:16],
                  $sformatf(
                  "%s: read of %h gives %h%s, model at least %h",
                  label,
                  address,
                  data,
                  error ? " with PSLVERR" : "",
                  expected
                  ));
      return;
    end
    tally.check(error == expected_error && data == expected, $sformatf(
                "%s: read of %h gives %h%s, model %h%s",
                label,
                address,
                data,
                error ? " with PSLVERR" : "",
                expected,
                expected_error ? " with PSLVERR" : ""
                ));
  endtask

  // A read of a table word or live window word of a port, whose PSLVERR the
  // model gives from the stored errors
  task ecc_table_read(int unsigned port, logic [APB_ADDR_W-1:0] offset, string label,
                      output logic [31:0] data, output bit error);
    bit expected;
    read(port_base(port) + offset, data, error);
    expected = scoreboard.model.ecc.host_table_read(port, offset, apb.last_edge);
    tally.check(error == expected && (!error || data == 0), $sformatf(
                "%s: port %0d read of %h gives %h%s, model expects %s",
                label,
                port,
                offset,
                data,
                error ? " with PSLVERR" : "",
                expected ? "PSLVERR and 0" : "no error"
                ));
  endtask

  // Names a word and starts an injection of one or two bits
  task ecc_inject(int unsigned ram, int unsigned word, int unsigned lane, int unsigned first,
                  int second, string label);
    logic [31:0] command;
    command = INJECT_START | 32'(first & 32'h7F);
    if (second >= 0) command |= INJECT_TWO | (32'(second & 32'h7F) << 8);
    ecc_write(ECC_TARGET, scoreboard.model.ecc.target_value(ram, lane, word), label);
    ecc_write(ECC_INJECT, command, label);
  endtask

  // Polls ECC_INJECT until the command is no longer pending. Returns 0 when
  // it was still pending after the given cycles.
  task ecc_wait_injection(int unsigned cycles, output bit done);
    logic [31:0] data;
    bit          error;
    done = 0;
    for (int unsigned waited = 0; waited <= cycles; waited += 16) begin
      read(ECC_INJECT, data, error);
      if (error || !data[31]) begin
        done = !error;
        return;
      end
      repeat (16) @(posedge apb.apb.i_clk);
    end
  endtask

  task clear_activity();
    write_ok(ACTIVITY_CLEAR, 32'h1);
  endtask

  task read_activity(output longint counters[ACTIVITY_COUNTERS]);
    logic [31:0] data;
    for (int unsigned i = 0; i < ACTIVITY_COUNTERS; i++) begin
      read_ok(ACTIVITY_WINDOW + APB_ADDR_W'(4 * i), data);
      counters[i] = data;
    end
  endtask

endclass
