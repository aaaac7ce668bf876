// =============================================================================
// tb_regs_onus.sv : register unit at 16 ONUs per port, ONU-indexed reads
// =============================================================================

module tb_regs_onus;

  import gdb_pkg::*;

  localparam int P = NUM_PORTS;
  localparam int ONUS = 16;
  localparam int LIVE_READS = 4;
  localparam int READ_CYCLES = 4000;
  localparam int COMMIT_POLLS = 2000;
  localparam int OFF_EQD_MAX = 'h008;
  localparam int EQD_MAX = 1000;
  localparam int OFF_COMMIT = 'h040;
  localparam int OFF_COMMIT_STATUS = 'h044;
  localparam int OFF_ONU = 'h400;
  localparam int OFF_LIVE = 'h800;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic clk;
  logic rst_n;

  logic psel, penable, pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready, pslverr, irq;

  logic init_sweep, init_done;
  logic [8:0] init_address;

  frame_status_t [P-1:0] frame_status;
  logic [P-1:0] solve_busy;
  logic [P-1:0] live_hold;
  logic commit_active, shadow_access;

  port_cfg_t [P-1:0] port_cfg;
  profile_entry_t [P-1:0][PROFILES_PER_PORT-1:0] profiles;
  logic [P-1:0] bank_swap, commit_busy;
  logic [P-1:0][ALLOCS_PER_PORT-1:0] alloc_enable, alloc_assured;
  logic [P-1:0][EQD_W-1:0] eqd_limit;
  logic [P-1:0][ALLOC_W:0] assured_allocs;

  logic sla_copy_valid, sla_copy_enable, sla_copy_reporting;
  logic [PORT_W-1:0] sla_copy_port, lc_copy_port;
  logic [ALLOC_W-1:0] sla_copy_alloc, lc_copy_alloc;
  logic [ONU_W-1:0] sla_copy_onu;
  logic lc_copy_valid;

  logic sla_read_valid;
  logic [PORT_W-1:0] sla_read_port;
  logic [ALLOC_W-1:0] sla_read_alloc;
  sla_entry_t sla_read_data;
  logic [1:0] onu_read_valid;
  logic [1:0][PORT_W-1:0] onu_read_port;
  logic [1:0][ONU_W-1:0] onu_read_index;
  onu_entry_t [1:0] onu_read_data;
  logic window_read_valid;
  logic [PORT_W-1:0] window_read_port;
  logic [WINDOW_W-1:0] window_read_index;
  window_entry_t window_read_data;
  logic phase_read_valid;
  logic [PORT_W-1:0] phase_read_port;
  logic [PHASE_W-1:0] phase_read_frame;
  logic [15:0] phase_read_free;
  logic [7:0] phase_read_slots;
  logic [P-1:0] fallback_read_valid;
  logic [P-1:0][ONU_W-1:0] fallback_read_onu;
  onu_entry_t [P-1:0] fallback_read_entry;

  // Uncorrectable flags of the table reads
  logic sla_read_bad;
  logic [1:0] onu_read_bad;
  logic window_read_bad;
  logic phase_read_bad;
  logic [P-1:0] fallback_read_bad;
  logic power_read_bad;

  logic [LIVE_READS-1:0] live_read_valid;
  logic [LIVE_READS-1:0][PORT_W-1:0] live_read_port;
  logic [LIVE_READS-1:0][ONU_W-1:0] live_read_onu;
  onu_live_t [LIVE_READS-1:0] live_read_data;
  logic [P-1:0] ranging_write_valid, ranging_write_ready, ranging_write_ranged;
  logic [P-1:0][ONU_W-1:0] ranging_write_onu, wake_write_onu;
  logic [P-1:0][EQD_W-1:0] ranging_write_eqd;
  logic [P-1:0] wake_write_valid, wake_write_ready, wake_write_awake;

  logic power_read_valid, power_read_ready;
  logic [PORT_W-1:0] power_read_port;
  logic [ONU_W-1:0] power_read_onu;
  onu_entry_t power_read_entry;
  onu_live_t power_read_live;

  logic [P-1:0] ranging_command_valid, ranging_command_ready;
  logic [ONU_W-1:0] ranging_command_onu;
  logic [P-1:0][31:0] ranging_result;
  logic [P-1:0][11:0] event_in;
  logic malformed_hint;

  logic host_read_valid;
  logic [2:0] host_read_target;
  logic [PORT_W-1:0] host_read_port;
  logic [8:0] host_read_index;
  logic host_read_word;
  logic [4:0] host_read_done;
  logic [4:0][31:0] host_read_data;
  logic [4:0] host_read_error;
  logic activity_clear;
  logic inject_valid;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  gdb_regs #(
      .ONUS_PER_PORT(ONUS)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_psel                 (psel),
      .i_penable              (penable),
      .i_pwrite               (pwrite),
      .i_paddr                (paddr),
      .i_pwdata               (pwdata),
      .i_pstrb                (pstrb),
      .i_pprot                (pprot),
      .o_prdata               (prdata),
      .o_pready               (pready),
      .o_pslverr              (pslverr),
      .o_irq                  (irq),
      .o_init_sweep           (init_sweep),
      .o_init_address         (init_address),
      .o_init_done            (init_done),
      .i_frame_status         (frame_status),
      .i_solve_busy           (solve_busy),
      .i_live_hold            (live_hold),
      .i_active_tables_sleep  (1'b0),
      .i_shadow_tables_sleep  (1'b0),
      .o_commit_active        (commit_active),
      .o_shadow_access        (shadow_access),
      .o_port_cfg             (port_cfg),
      .o_profiles             (profiles),
      .o_bank_swap            (bank_swap),
      .o_commit_busy          (commit_busy),
      .o_alloc_enable         (alloc_enable),
      .o_alloc_assured        (alloc_assured),
      .o_eqd_limit            (eqd_limit),
      .o_assured_allocs       (assured_allocs),
      .o_sla_copy_valid       (sla_copy_valid),
      .o_sla_copy_port        (sla_copy_port),
      .o_sla_copy_alloc       (sla_copy_alloc),
      .o_sla_copy_enable      (sla_copy_enable),
      .o_sla_copy_onu         (sla_copy_onu),
      .o_sla_copy_reporting   (sla_copy_reporting),
      .o_lc_copy_valid        (lc_copy_valid),
      .o_lc_copy_port         (lc_copy_port),
      .o_lc_copy_alloc        (lc_copy_alloc),
      .i_sla_read_valid       (sla_read_valid),
      .i_sla_read_port        (sla_read_port),
      .i_sla_read_alloc       (sla_read_alloc),
      .o_sla_read_data        (sla_read_data),
      .o_sla_read_bad         (sla_read_bad),
      .i_onu_read_valid       (onu_read_valid),
      .i_onu_read_port        (onu_read_port),
      .i_onu_read_index       (onu_read_index),
      .o_onu_read_data        (onu_read_data),
      .o_onu_read_bad         (onu_read_bad),
      .i_window_read_valid    (window_read_valid),
      .i_window_read_port     (window_read_port),
      .i_window_read_index    (window_read_index),
      .o_window_read_data     (window_read_data),
      .o_window_read_bad      (window_read_bad),
      .i_phase_read_valid     (phase_read_valid),
      .i_phase_read_port      (phase_read_port),
      .i_phase_read_frame     (phase_read_frame),
      .o_phase_read_free      (phase_read_free),
      .o_phase_read_slots     (phase_read_slots),
      .o_phase_read_bad       (phase_read_bad),
      .i_fallback_read_valid  (fallback_read_valid),
      .i_fallback_read_onu    (fallback_read_onu),
      .o_fallback_read_entry  (fallback_read_entry),
      .o_fallback_read_bad    (fallback_read_bad),
      .i_live_read_valid      (live_read_valid),
      .i_live_read_port       (live_read_port),
      .i_live_read_onu        (live_read_onu),
      .o_live_read_data       (live_read_data),
      .i_ranging_write_valid  (ranging_write_valid),
      .o_ranging_write_ready  (ranging_write_ready),
      .i_ranging_write_onu    (ranging_write_onu),
      .i_ranging_write_eqd    (ranging_write_eqd),
      .i_ranging_write_ranged (ranging_write_ranged),
      .i_wake_write_valid     (wake_write_valid),
      .o_wake_write_ready     (wake_write_ready),
      .i_wake_write_onu       (wake_write_onu),
      .i_wake_write_awake     (wake_write_awake),
      .i_power_read_valid     (power_read_valid),
      .o_power_read_ready     (power_read_ready),
      .i_power_read_port      (power_read_port),
      .i_power_read_onu       (power_read_onu),
      .o_power_read_entry     (power_read_entry),
      .o_power_read_bad       (power_read_bad),
      .o_power_read_live      (power_read_live),
      .o_ranging_command_valid(ranging_command_valid),
      .i_ranging_command_ready(ranging_command_ready),
      .o_ranging_command_onu  (ranging_command_onu),
      .i_ranging_result       (ranging_result),
      .i_event                (event_in),
      .i_malformed_hint       (malformed_hint),
      .o_host_read_valid      (host_read_valid),
      .o_host_read_target     (host_read_target),
      .o_host_read_port       (host_read_port),
      .o_host_read_index      (host_read_index),
      .o_host_read_word       (host_read_word),
      .i_host_read_done       (host_read_done),
      .i_host_read_data       (host_read_data),
      .i_host_read_error      (host_read_error),
      .o_activity_clear       (activity_clear),
      .o_inject_valid         (inject_valid),
      // No RAM of another unit reports an error here.
      .i_scrub_slot           (1'b0),
      .i_solver_inject_done           ('0),
      .i_solver_ecc_corrected         ('0),
      .i_solver_ecc_uncorrectable     ('0),
      .i_solver_ecc_first_valid       ('0),
      .i_solver_ecc_first_instance    ('0),
      .i_solver_ecc_first_word        ('0),
      .i_solver_ecc_first_lane        ('0),
      .i_solver_scrub_writes          ('0),
      .i_credit_inject_done           ('0),
      .i_credit_ecc_corrected         ('0),
      .i_credit_ecc_uncorrectable     ('0),
      .i_credit_ecc_first_valid       ('0),
      .i_credit_ecc_first_instance    ('0),
      .i_credit_ecc_first_word        ('0),
      .i_credit_ecc_first_lane        ('0),
      .i_credit_scrub_writes          ('0),
      .i_ingress_inject_done          ('0),
      .i_ingress_ecc_corrected        ('0),
      .i_ingress_ecc_uncorrectable    ('0),
      .i_ingress_ecc_first_valid      ('0),
      .i_ingress_ecc_first_instance   ('0),
      .i_ingress_ecc_first_word       ('0),
      .i_ingress_ecc_first_lane       ('0),
      .i_ingress_scrub_writes         ('0),
      .i_monitor_inject_done          ('0),
      .i_monitor_ecc_corrected        ('0),
      .i_monitor_ecc_uncorrectable    ('0),
      .i_monitor_ecc_first_valid      ('0),
      .i_monitor_ecc_first_instance   ('0),
      .i_monitor_ecc_first_word       ('0),
      .i_monitor_ecc_first_lane       ('0),
      .i_monitor_scrub_writes         ('0),
      .i_grant_inject_done            ('0),
      .i_grant_ecc_corrected          ('0),
      .i_grant_ecc_uncorrectable      ('0),
      .i_grant_ecc_first_valid        ('0),
      .i_grant_ecc_first_instance     ('0),
      .i_grant_ecc_first_word         ('0),
      .i_grant_ecc_first_lane         ('0),
      .i_grant_scrub_writes           ('0),
      .i_supervisor_inject_done       ('0),
      .i_supervisor_ecc_corrected     ('0),
      .i_supervisor_ecc_uncorrectable ('0),
      .i_supervisor_ecc_first_valid   ('0),
      .i_supervisor_ecc_first_instance('0),
      .i_supervisor_ecc_first_word    ('0),
      .i_supervisor_ecc_first_lane    ('0),
      .i_supervisor_scrub_writes      ('0)
  );

  // ===========================================================================
  // Clock and checks
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;

  initial clk = 1'b0;
  always #1 clk = !clk;

  assign host_read_done = '0;
  assign host_read_data = '0;
  assign host_read_error = '0;

  task automatic expect_equal(longint actual, longint expected, string what);
    if (actual == expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("tb_regs_onus: %s: got 0x%0h, expected 0x%0h", what, actual, expected);
    end
  endtask

  // Inputs change at the falling edge and outputs are sampled there
  task automatic step(int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // ===========================================================================
  // Host port
  // ===========================================================================

  task automatic apb(input bit write, input int address, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 20'(address);
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    step();
    penable = 1'b1;
    while (!pready) step();
    rdata = prdata;
    error = pslverr;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_word(int address, logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(1, address, data, rdata, error);
    expect_equal(error, 0, $sformatf("write 0x%05h error", address));
  endtask

  task automatic read_word(int address, output logic [31:0] data);
    bit error;
    apb(0, address, 0, data, error);
    expect_equal(error, 0, $sformatf("read 0x%05h error", address));
  endtask

  function automatic int port_base(int port);
    return 'h40000 + port * 'h10000;
  endfunction

  // An injection command at bit 0 of the named word, cancelled when taken
  task automatic check_injection(int ram, int lane, int word, bit accept, string what);
    logic [31:0] rdata;
    bit error;
    write_word('h00050, 32'((ram << 16) | (lane << 12) | word));
    apb(1, 'h00054, 32'h8000_0000, rdata, error);
    expect_equal(error, !accept, {what, ": refusal"});
    expect_equal(inject_valid, accept, {what, ": pending"});
    if (accept) write_word('h00054, 32'h4000_0000);
    expect_equal(inject_valid, 0, {what, ": nothing pending at the end"});
  endtask

  // ===========================================================================
  // Expected contents
  // ===========================================================================

  // Every ONU entry and live state differs from those of every other ONU and
  // port, so a read of the wrong index shows.
  function automatic logic [31:0] onu_value(int port, int onu);
    return {1'b1, 11'd0, 4'(onu), 8'(onu + ONUS * port), 6'd0, 2'(port)};
  endfunction

  function automatic logic [EQD_W-1:0] eqd_value(int port, int onu);
    return EQD_W'(100 * port + 7 * onu + 1);
  endfunction

  function automatic bit ranged_value(int port, int onu);
    return ((onu + port) % 2) == 1;
  endfunction

  function automatic bit awake_value(int port, int onu);
    return ((onu + 2 * port) % 3) == 0;
  endfunction

  task automatic check_live(onu_live_t live, int port, int onu, string what);
    expect_equal({live.eqd, live.ranged, live.awake},
                 {eqd_value(port, onu), ranged_value(port, onu), awake_value(port, onu)},
                 $sformatf("%s port %0d ONU %0d", what, port, onu));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int state;
    logic [31:0] data;
    int onu_port[2];
    int onu_index[2];
    int fallback_onu[P];
    int live_port[LIVE_READS];
    int live_onu[LIVE_READS];
    int power_port;
    int power_onu;
    bit power_taken;

    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = 3'b010;
    frame_status = '0;
    solve_busy = '0;
    live_hold = '0;
    sla_read_valid = 1'b0;
    sla_read_port = '0;
    sla_read_alloc = '0;
    onu_read_valid = '0;
    onu_read_port = '0;
    onu_read_index = '0;
    window_read_valid = 1'b0;
    window_read_port = '0;
    window_read_index = '0;
    phase_read_valid = 1'b0;
    phase_read_port = '0;
    phase_read_frame = '0;
    fallback_read_valid = '0;
    fallback_read_onu = '0;
    live_read_valid = '0;
    live_read_port = '0;
    live_read_onu = '0;
    ranging_write_valid = '0;
    ranging_write_onu = '0;
    ranging_write_eqd = '0;
    ranging_write_ranged = '0;
    wake_write_valid = '0;
    wake_write_onu = '0;
    wake_write_awake = '0;
    power_read_valid = 1'b0;
    power_read_port = '0;
    power_read_onu = '0;
    ranging_command_ready = '1;
    ranging_result = '0;
    event_in = '0;
    malformed_hint = 1'b0;
    step(4);
    rst_n = 1'b1;
    while (!init_done) step();

    // ONU tables of every port, made active by a commit. The ports are
    // disabled, so each commit passes without checks and swaps at the end
    // of its slot. The delay limit admits every ranging result below.
    for (int port = 0; port < P; port++) begin
      write_word(port_base(port) + OFF_EQD_MAX, EQD_MAX);
      for (int onu = 0; onu < ONUS; onu++) begin
        write_word(port_base(port) + OFF_ONU + 4 * onu, onu_value(port, onu));
      end
      write_word(port_base(port) + OFF_COMMIT, 1);
      state = 1;
      for (int poll = 0; (poll < COMMIT_POLLS) && (state == 1); poll++) begin
        step(20);
        read_word(port_base(port) + OFF_COMMIT_STATUS, data);
        state = data[1:0];
      end
      expect_equal(state, 2, $sformatf("port %0d commit state", port));
    end

    // Live states through the ranging and wake writes, every port at once.
    // An awake write is taken only by a dozing or sleeping ONU.
    for (int port = 0; port < P; port++) begin
      for (int onu = 0; onu < ONUS; onu++) begin
        write_word(port_base(port) + OFF_LIVE + 8 * onu + 4, 32'(POWER_DOZE));
      end
    end
    for (int onu = 0; onu < ONUS; onu++) begin
      for (int port = 0; port < P; port++) begin
        ranging_write_valid[port]  = 1'b1;
        ranging_write_onu[port]    = ONU_W'(onu);
        ranging_write_eqd[port]    = eqd_value(port, onu);
        ranging_write_ranged[port] = ranged_value(port, onu);
        wake_write_valid[port]     = 1'b1;
        wake_write_onu[port]       = ONU_W'(onu);
        wake_write_awake[port]     = awake_value(port, onu);
      end
      while ((ranging_write_valid != '0) || (wake_write_valid != '0)) begin
        logic [P-1:0] ranging_taken;
        logic [P-1:0] wake_taken;
        #0.1;
        ranging_taken = ranging_write_valid & ranging_write_ready;
        wake_taken    = wake_write_valid & wake_write_ready;
        step();
        ranging_write_valid &= ~ranging_taken;
        wake_write_valid &= ~wake_taken;
      end
    end
    step(4);

    // Host reads of the live states
    for (int port = 0; port < P; port++) begin
      for (int onu = 0; onu < ONUS; onu++) begin
        read_word(port_base(port) + OFF_LIVE + 8 * onu, data);
        expect_equal({data[24], data[16:0]}, {ranged_value(port, onu), 17'(eqd_value(port, onu))},
                     $sformatf("host read of the live state of port %0d ONU %0d", port, onu));
      end
    end

    // Every read port in every cycle, each with its own port and ONU
    for (int cycle = 0; cycle < READ_CYCLES; cycle++) begin
      for (int read = 0; read < 2; read++) begin
        onu_port[read]       = $urandom_range(0, P - 1);
        onu_index[read]      = $urandom_range(0, ONUS - 1);
        onu_read_valid[read] = 1'b1;
        onu_read_port[read]  = PORT_W'(onu_port[read]);
        onu_read_index[read] = ONU_W'(onu_index[read]);
      end
      for (int port = 0; port < P; port++) begin
        fallback_onu[port]        = $urandom_range(0, ONUS - 1);
        fallback_read_valid[port] = 1'b1;
        fallback_read_onu[port]   = ONU_W'(fallback_onu[port]);
      end
      for (int read = 0; read < LIVE_READS; read++) begin
        live_port[read]       = $urandom_range(0, P - 1);
        live_onu[read]        = $urandom_range(0, ONUS - 1);
        live_read_valid[read] = 1'b1;
        live_read_port[read]  = PORT_W'(live_port[read]);
        live_read_onu[read]   = ONU_W'(live_onu[read]);
      end
      power_port       = $urandom_range(0, P - 1);
      power_onu        = $urandom_range(0, ONUS - 1);
      power_read_valid = 1'b1;
      power_read_port  = PORT_W'(power_port);
      power_read_onu   = ONU_W'(power_onu);
      #0.1;
      power_taken = power_read_ready;
      step();

      for (int read = 0; read < 2; read++) begin
        expect_equal(32'(onu_read_data[read]), onu_value(onu_port[read], onu_index[read]),
                     $sformatf("ONU read %0d of port %0d ONU %0d", read, onu_port[read],
                               onu_index[read]));
      end
      for (int port = 0; port < P; port++) begin
        expect_equal(32'(fallback_read_entry[port]), onu_value(port, fallback_onu[port]),
                     $sformatf("fallback read of port %0d ONU %0d", port, fallback_onu[port]));
      end
      for (int read = 0; read < LIVE_READS; read++) begin
        check_live(live_read_data[read], live_port[read], live_onu[read],
                   $sformatf("live read %0d of", read));
      end
      if (power_taken) begin
        expect_equal(32'(power_read_entry), onu_value(power_port, power_onu),
                     $sformatf("wake sweep read of port %0d ONU %0d", power_port, power_onu));
        check_live(power_read_live, power_port, power_onu, "wake sweep live read of");
      end
    end
    onu_read_valid = '0;
    fallback_read_valid = '0;
    live_read_valid = '0;
    power_read_valid = 1'b0;
    step(4);

    // Injection targets at this size. The ONU copies (2,048 bits) and the
    // supervisor counters (768 bits) are held in flops, and the fallback
    // copies stay in register files.
    check_injection(48, 0, 0, 0, "ONU copy 0 in flops");
    check_injection(50, 3, 'hE3, 0, "shared ONU copy in flops");
    check_injection(95, 0, 15, 0, "supervisor counters in flops");
    check_injection(54, 3, 'h23, 1, "fallback copy of port 3, bank 1, last word");
    check_injection(51, 0, 'h04, 0, "fallback word past the ONUs");
    check_injection(75, 0, 511, 1, "credit RAM in a register file");

    $display("tb_regs_onus: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs_onus: %0d checks failed", failed);
    $finish;
  end

endmodule
