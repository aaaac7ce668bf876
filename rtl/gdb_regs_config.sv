// =============================================================================
// gdb_regs_config.sv : shadow and active port settings and profiles
// =============================================================================

module gdb_regs_config
  import gdb_regs_pkg::*;
#(
    parameter  int unsigned ALLOCS_PER_PORT   = gdb_pkg::ALLOCS_PER_PORT,
    parameter  int unsigned PROFILES_PER_PORT = gdb_pkg::PROFILES_PER_PORT,
    localparam int unsigned WORD_W            = gdb_pkg::WORD_W,
    localparam int unsigned EQD_W             = gdb_pkg::EQD_W,
    localparam int unsigned COUNT_W           = $clog2(ALLOCS_PER_PORT) + 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_request_valid,
    // Each target decodes only the request fields of its own region.
    /* verilator lint_off UNUSEDSIGNAL */
    input  host_request_t                                   i_request,
    /* verilator lint_on UNUSEDSIGNAL */
    output host_response_t                                  o_response,
    input  logic                                            i_commit_busy,
    input  logic                                            i_placed_valid,
    input  logic                    [           WORD_W-1:0] i_serial_start,
    input  logic                    [           WORD_W-1:0] i_ranging_start,
    input  logic                    [          COUNT_W-1:0] i_assured_count,
    input  logic                                            i_swap,
    output gdb_pkg::port_cfg_t                              o_shadow_cfg,
    output gdb_pkg::profile_entry_t [PROFILES_PER_PORT-1:0] o_shadow_profiles,
    output gdb_pkg::port_cfg_t                              o_active_cfg,
    output gdb_pkg::profile_entry_t [PROFILES_PER_PORT-1:0] o_active_profiles,
    output logic                    [  ALLOCS_PER_PORT-1:0] o_alloc_enable,
    output logic                    [  ALLOCS_PER_PORT-1:0] o_alloc_assured,
    output logic                    [            EQD_W-1:0] o_eqd_limit,
    output logic                    [          COUNT_W-1:0] o_assured_allocs
);

  logic                    [                 31:0] settings_r             [   SETTINGS_WORDS];
  logic                    [                 31:0] profile_r              [PROFILES_PER_PORT];
  logic                    [           WORD_W-1:0] placed_serial_r;
  logic                    [           WORD_W-1:0] placed_ranging_r;
  logic                    [          COUNT_W-1:0] placed_assured_r;
  logic                    [          COUNT_W-1:0] active_assured_count_r;
  gdb_pkg::port_cfg_t                              active_cfg_r;
  gdb_pkg::profile_entry_t [PROFILES_PER_PORT-1:0] active_profiles_r;
  logic                    [  ALLOCS_PER_PORT-1:0] shadow_enable_r;
  logic                    [  ALLOCS_PER_PORT-1:0] shadow_assured_r;
  logic                    [  ALLOCS_PER_PORT-1:0] active_enable_r;
  logic                    [  ALLOCS_PER_PORT-1:0] active_assured_r;
  gdb_pkg::port_cfg_t                              shadow_cfg;

  logic                    [                 31:0] byte_mask;
  logic                                            settings_access;
  logic                                            profile_access;
  logic                                            sla_write;
  logic                                            write_allowed;
  logic                    [                 31:0] read_word;

  // ===========================================================================
  // Field view of the shadow words
  // ===========================================================================

  always_comb begin
    shadow_cfg                   = '0;
    shadow_cfg.enable            = settings_r[4'(PORT_ENABLE)][0];
    shadow_cfg.cutoff            = settings_r[4'(PORT_TIMING)][15:0];
    shadow_cfg.deadline          = settings_r[4'(PORT_TIMING)][31:16];
    shadow_cfg.eqd_max           = settings_r[4'(PORT_EQD_MAX)][EQD_W-1:0];
    shadow_cfg.min_grant         = settings_r[4'(PORT_GRANT_SIZES)][15:0];
    shadow_cfg.report_words      = settings_r[4'(PORT_GRANT_SIZES)][23:16];
    shadow_cfg.mgmt_words        = settings_r[4'(PORT_GRANT_SIZES)][31:24];
    shadow_cfg.poll_log2         = settings_r[4'(PORT_POLL)][3:0];
    shadow_cfg.assured_poll_log2 = settings_r[4'(PORT_POLL)][7:4];
    shadow_cfg.poll_slots        = settings_r[4'(PORT_POLL)][15:8];
    shadow_cfg.stale_frames      = settings_r[4'(PORT_POLL)][23:16];
    shadow_cfg.probe_words       = settings_r[4'(PORT_PROBE)][15:0];
    shadow_cfg.discovery_period  = settings_r[4'(PORT_DISCOVERY)][7:0];
    shadow_cfg.ranging_timeout   = settings_r[4'(PORT_DISCOVERY)][15:8];
    shadow_cfg.serial_offset     = settings_r[4'(PORT_SERIAL_WINDOW)][15:0];
    shadow_cfg.serial_size       = settings_r[4'(PORT_SERIAL_WINDOW)][31:16];
    shadow_cfg.ranging_offset    = settings_r[4'(PORT_RANGING_WINDOW)][15:0];
    shadow_cfg.ranging_size      = settings_r[4'(PORT_RANGING_WINDOW)][31:16];
    shadow_cfg.wake_threshold    = settings_r[4'(PORT_WAKE_THRESHOLD)][23:0];
    shadow_cfg.burst_tolerance   = settings_r[4'(PORT_SUPERVISION)][7:0];
  end

  for (genvar profile = 0; profile < PROFILES_PER_PORT; profile++) begin : g_shadow_profile
    assign o_shadow_profiles[profile] = gdb_pkg::profile_entry_t'(profile_r[profile]);
  end

  // ===========================================================================
  // Host access
  // ===========================================================================

  assign byte_mask = {
    {8{i_request.strobe[3]}},
    {8{i_request.strobe[2]}},
    {8{i_request.strobe[1]}},
    {8{i_request.strobe[0]}}
  };
  assign settings_access = i_request_valid && (region_e'(i_request.region) == REGION_SETTINGS);
  assign profile_access = i_request_valid && (region_e'(i_request.region) == REGION_PROFILE);
  assign sla_write       = i_request_valid && (region_e'(i_request.region) == REGION_SLA) &&
                           i_request.write && !i_commit_busy;
  assign write_allowed = i_request.write && !i_commit_busy;

  always_comb begin
    read_word = '0;
    if (settings_access) begin
      case (i_request.index[5:0])
        PORT_PLACED:    read_word = {active_cfg_r.ranging_start, active_cfg_r.serial_start};
        PORT_EQD_LIMIT: read_word = 32'(o_eqd_limit);
        default: begin
          for (int word = 0; word < SETTINGS_WORDS; word++) begin
            if (32'(i_request.index) == word) begin
              read_word = settings_r[word];
            end
          end
        end
      endcase
    end else if (profile_access) begin
      read_word = profile_r[i_request.index[$clog2(PROFILES_PER_PORT)-1:0]];
    end
  end

  always_comb begin
    o_response = '0;
    if (settings_access || profile_access) begin
      o_response.done    = 1'b1;
      o_response.error   = i_request.write && i_commit_busy;
      o_response.refused = i_request.write && i_commit_busy;
      o_response.rdata   = i_request.write ? '0 : read_word;
    end
  end

  // ===========================================================================
  // Shadow bank
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < SETTINGS_WORDS; word++) begin
        settings_r[word] <= '0;
      end
      for (int profile = 0; profile < PROFILES_PER_PORT; profile++) begin
        profile_r[profile] <= '0;
      end
    end else begin
      for (int word = 0; word < SETTINGS_WORDS; word++) begin
        if (settings_access && write_allowed && (32'(i_request.index) == word)) begin
          settings_r[word] <= ((settings_r[word] & ~byte_mask) | (i_request.wdata & byte_mask)) &
                              SETTINGS_MASK[word];
        end
      end
      if (profile_access && write_allowed) begin
        profile_r[i_request.index[$clog2(PROFILES_PER_PORT)-1:0]] <=
            ((profile_r[i_request.index[$clog2(PROFILES_PER_PORT)-1:0]] & ~byte_mask) |
             (i_request.wdata & byte_mask)) & PROFILE_MASK;
      end
    end
  end

  // Enable and assured bits mirror SLA words 0 and 2 as they are written.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_enable_r  <= '0;
      shadow_assured_r <= '0;
    end else if (sla_write) begin
      if (i_request.word == 3'd0) begin
        shadow_enable_r[i_request.index] <= i_request.wdata[31];
      end
      if (i_request.word == 3'd2) begin
        shadow_assured_r[i_request.index] <= (i_request.wdata[15:0] != '0);
      end
    end
  end

  // ===========================================================================
  // Active bank
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_serial_r  <= '0;
      placed_ranging_r <= '0;
      placed_assured_r <= '0;
    end else if (i_placed_valid) begin
      placed_serial_r  <= i_serial_start;
      placed_ranging_r <= i_ranging_start;
      placed_assured_r <= i_assured_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_cfg_r           <= '0;
      active_profiles_r      <= '0;
      active_enable_r        <= '0;
      active_assured_r       <= '0;
      active_assured_count_r <= '0;
    end else if (i_swap) begin
      active_cfg_r               <= shadow_cfg;
      active_cfg_r.serial_start  <= placed_serial_r;
      active_cfg_r.ranging_start <= placed_ranging_r;
      active_profiles_r          <= o_shadow_profiles;
      active_enable_r            <= shadow_enable_r;
      active_assured_r           <= shadow_assured_r;
      active_assured_count_r     <= placed_assured_r;
    end
  end

  // A delay written while a commit is pending must suit both banks.
  always_comb begin
    o_eqd_limit = active_cfg_r.eqd_max;
    if (i_commit_busy && (shadow_cfg.eqd_max < active_cfg_r.eqd_max)) begin
      o_eqd_limit = shadow_cfg.eqd_max;
    end
  end

  assign o_shadow_cfg      = shadow_cfg;
  assign o_active_cfg      = active_cfg_r;
  assign o_active_profiles = active_profiles_r;
  assign o_alloc_enable    = active_enable_r;
  assign o_alloc_assured   = active_assured_r;
  assign o_assured_allocs  = active_assured_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_swap_unplaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap |-> i_commit_busy)
  else $error("gdb_regs_config: swap outside a commit");

  a_no_write_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_busy && i_request_valid && i_request.write &&
      (region_e'(i_request.region) == REGION_SETTINGS) |=> $stable(
      shadow_cfg
  ))
  else $error("gdb_regs_config: shadow changed during a commit");

  a_assured_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_assured_allocs) <= ALLOCS_PER_PORT)
  else $error("gdb_regs_config: more assured allocations than allocations");
`endif

endmodule
