// =============================================================================
// gdb_ref_tables.sv : one port's committed table bank
// =============================================================================

class gdb_ref_tables;

  port_cfg_t      cfg;
  sla_entry_t     sla    [];
  onu_entry_t     onu    [];
  profile_entry_t profile[];
  window_entry_t  window [];

  function new(int unsigned allocs = ALLOCS_PER_PORT, int unsigned onus = ONUS_PER_PORT);
    cfg     = '0;
    sla     = new[allocs];
    onu     = new[onus];
    profile = new[PROFILES_PER_PORT];
    window  = new[WINDOWS_PER_PORT];
    foreach (sla[i]) sla[i] = '0;
    foreach (onu[i]) onu[i] = '0;
    foreach (profile[i]) profile[i] = '0;
    foreach (window[i]) window[i] = '0;
  endfunction

  function gdb_ref_tables copy();
    gdb_ref_tables twin;
    twin = new(sla.size(), onu.size());
    twin.cfg = cfg;
    foreach (sla[i]) twin.sla[i] = sla[i];
    foreach (onu[i]) twin.onu[i] = onu[i];
    foreach (profile[i]) twin.profile[i] = profile[i];
    foreach (window[i]) twin.window[i] = window[i];
    return twin;
  endfunction

  function int unsigned overhead(int unsigned onu_index);
    return profile_overhead(profile[onu[onu_index].profile]);
  endfunction

  // First gap at or after the preferred offset, other windows counted as taken
  function longint first_gap(longint offset, longint size, longint taken_start[$],
                             longint taken_size[$]);
    longint position;
    bit     moved;
    position = offset;
    do begin
      moved = 0;
      foreach (taken_start[i]) begin
        if (position < taken_start[i] + taken_size[i] && taken_start[i] < position + size) begin
          position = taken_start[i] + taken_size[i];
          moved = 1;
        end
      end
    end while (moved);
    return position;
  endfunction

  // Discovery windows as the commit places them, 0 when they do not fit
  function bit place_discovery(int unsigned frame_words = FRAME_WORDS);
    longint taken_start[$];
    longint taken_size [$];
    longint serial;
    longint ranging;
    cfg.serial_start  = '0;
    cfg.ranging_start = '0;
    // A commit with enable clear places nothing
    if (!cfg.enable || cfg.discovery_period == 0) return 1;
    foreach (window[w]) begin
      if (window[w].enable) begin
        taken_start.push_back(window[w].start);
        taken_size.push_back(window[w].size);
      end
    end
    serial = first_gap(cfg.serial_offset, cfg.serial_size, taken_start, taken_size);
    if (serial + longint'(cfg.serial_size) > longint'(frame_words)) return 0;
    taken_start.push_back(serial);
    taken_size.push_back(cfg.serial_size);
    ranging = first_gap(cfg.ranging_offset, cfg.ranging_size, taken_start, taken_size);
    if (ranging + longint'(cfg.ranging_size) > longint'(frame_words)) return 0;
    cfg.serial_start  = WORD_W'(serial);
    cfg.ranging_start = WORD_W'(ranging);
    return 1;
  endfunction

endclass
