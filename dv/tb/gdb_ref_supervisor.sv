// =============================================================================
// gdb_ref_supervisor.sv : expected burst matching of one port
// =============================================================================

class gdb_ref_supervisor;

  localparam int unsigned COUNT_MASK = (1 << SFC_W) - 1;

  // Frame being checked and its bursts
  bit          started;
  int unsigned check_frame;
  gdb_ref_list list;
  int unsigned burst_onu   [$];
  longint      burst_start [$];
  int unsigned cursor;
  longint      tolerance;

  // Burst opened by the last start, kept from frame to frame
  bit          open_valid;
  int unsigned open_onu;

  // Outcomes since the model last collected them (ONU -1: idle energy)
  int unsigned lost_onus   [$];
  int unsigned late_onus   [$];
  int          rogue_onus  [$];
  int unsigned errors;

  function new();
    stop();
    lost_onus.delete();
    late_onus.delete();
    rogue_onus.delete();
    errors = 0;
  endfunction

  // Reset, disable or sync loss: nothing of the frames being checked counts
  function void stop();
    started = 0;
    check_frame = 0;
    list = null;
    burst_onu.delete();
    burst_start.delete();
    cursor = 0;
    open_valid = 0;
    open_onu = 0;
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  // Bursts of the governing list, with the settings of the bank that
  // published it, or the given ones for a list that does not carry them
  function void load(int unsigned frame, gdb_ref_list governing, gdb_ref_tables active);
    gdb_ref_tables tables;
    check_frame = frame;
    list = governing;
    burst_onu.delete();
    burst_start.delete();
    cursor = 0;
    if (list == null) return;
    tables = (list.settings != null) ? list.settings : active;
    tolerance = tables.cfg.burst_tolerance;
    foreach (list.grants[i]) begin
      grant_t         grant;
      profile_entry_t profile;
      longint         header;
      grant = list.grants[i];
      if (grant.kind != GRANT_DYNAMIC && grant.kind != GRANT_WINDOW) continue;
      if (!grant.first_of_burst) continue;
      profile = tables.profile[grant.profile];
      header = longint'(profile.preamble) + longint'(profile.delimiter) +
          (grant.mgmt ? longint'(tables.cfg.mgmt_words) : 0);
      burst_onu.push_back(grant.onu);
      burst_start.push_back(list.view.rx_position(grant) - header);
    end
  endfunction

  function void close();
    if (list != null) begin
      while (cursor < burst_onu.size()) begin
        lost_onus.push_back(burst_onu[cursor]);
        cursor++;
      end
    end
    list = null;
    burst_onu.delete();
    burst_start.delete();
    cursor = 0;
  endfunction

  // Frame the tag names: the current one, the one before, or -1 when stale
  function longint tagged_frame(int unsigned tag, int unsigned count);
    int unsigned previous;
    previous = (count - 1) & COUNT_MASK;
    if (tag == (count & ((1 << TAG_W) - 1))) return count;
    if (tag == (previous & ((1 << TAG_W) - 1)) && !(started && check_frame == count)) begin
      return previous;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Matching
  // ===========================================================================

  static function bit inside_window(longint position, longint start, longint size);
    return position >= start && position <= start + size - 1;
  endfunction

  function bit in_discovery(longint position);
    if (list == null || list.fallback) return 0;
    if (list.view.serial_open && inside_window(
            position, list.view.tables.cfg.serial_start, list.view.tables.cfg.serial_size
        ))
      return 1;
    if (list.view.ranging_onu >= 0 && inside_window(
            position, list.view.tables.cfg.ranging_start, list.view.tables.cfg.ranging_size
        )) begin
      return 1;
    end
    return 0;
  endfunction

  function bit can_be(int unsigned index, int unsigned onu, longint position, longint tolerance);
    if (burst_onu[index] != onu) return 0;
    if (index + 1 == burst_onu.size()) return 1;
    return position < burst_start[index+1] - tolerance;
  endfunction

  function void skip(int unsigned onu, longint position, longint tolerance);
    while (cursor < burst_onu.size() && burst_start[cursor] + tolerance < position && !can_be(
        cursor, onu, position, tolerance
    )) begin
      lost_onus.push_back(burst_onu[cursor]);
      cursor++;
    end
  endfunction

  static function longint distance(longint a, longint b);
    return (a > b) ? a - b : b - a;
  endfunction

  // One event of the frame being checked, which has a governing list
  function void take(burst_event_t word, longint tolerance);
    longint      position;
    int unsigned onu;
    bit          here;
    position = word.value_a;
    onu = word.onu;
    if (in_discovery(position)) return;
    here = cursor < burst_onu.size() && burst_onu[cursor] == onu;
    case (word.kind)
      EVENT_START: begin
        skip(onu, position, tolerance);
        here = cursor < burst_onu.size() && burst_onu[cursor] == onu;
        if (here && distance(position, burst_start[cursor]) <= tolerance) begin
          cursor++;
        end else if (here && position > burst_start[cursor] + tolerance) begin
          late_onus.push_back(onu);
          cursor++;
        end else begin
          rogue_onus.push_back(onu);
        end
        open_valid = 1;
        open_onu   = onu;
      end
      EVENT_LOSS: begin
        skip(onu, position, tolerance);
        here = cursor < burst_onu.size() && burst_onu[cursor] == onu;
        if (here && distance(position, burst_start[cursor]) <= tolerance) begin
          lost_onus.push_back(onu);
          cursor++;
        end else begin
          errors++;
        end
      end
      EVENT_END: begin
        if (open_valid && open_onu == onu) open_valid = 0;
        else rogue_onus.push_back(onu);
      end
      EVENT_IDLE_ENERGY: rogue_onus.push_back(-1);
      default: ;
    endcase
  endfunction

endclass
