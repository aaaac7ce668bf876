// =============================================================================
// gdb_check_invariants.sv : invariant checks on published grant lists
// =============================================================================

class gdb_check_invariants;

  localparam int unsigned ASSURED_FRAMES = 8;

  int unsigned num_ports;
  int unsigned frame_words;
  int unsigned errors;
  string       messages           [$];
  bit          verbose;

  // Lowest assured margins per port and allocation (key port * allocs + alloc)
  longint      lowest_margins[int]    [$];
  int unsigned margin_port[int];

  function new(int unsigned num_ports = NUM_PORTS, int unsigned frame_words = FRAME_WORDS);
    this.num_ports   = num_ports;
    this.frame_words = frame_words;
    reset();
  endfunction

  function void reset();
    errors = 0;
    messages.delete();
    lowest_margins.delete();
    margin_port.delete();
  endfunction

  // A commit changes rates and windows, so the assured history restarts
  function void reconfigured(int port);
    int keys[$];
    foreach (lowest_margins[key]) keys.push_back(key);
    foreach (keys[i]) begin
      if (margin_port[keys[i]] == port) begin
        lowest_margins.delete(keys[i]);
        margin_port.delete(keys[i]);
      end
    end
  endfunction

  function void fail(gdb_ref_view view, string text);
    string line;
    line = $sformatf("port %0d frame %0d: %s", view.port, view.frame_count, text);
    errors++;
    messages.push_back(line);
    if (verbose) $display("gdb_check_invariants: %s", line);
  endfunction

  function int check_list(grant_t grants[$], gdb_ref_view view);
    int unsigned errors_at_entry;
    errors_at_entry = errors;
    check_bursts(grants, view);
    check_eligibility(grants, view);
    check_windows(grants, view);
    check_assured(grants, view);
    return int'(errors - errors_at_entry);
  endfunction

  // ===========================================================================
  // Overlap and frame bounds
  // ===========================================================================

  function void add_burst(ref longint low[$], ref longint high[$], ref string name[$],
                          ref bit dynamic[$], input longint burst_low, input longint burst_high,
                          input string burst_name, input bit burst_dynamic);
    low.push_back(burst_low);
    high.push_back(burst_high);
    name.push_back(burst_name);
    dynamic.push_back(burst_dynamic);
  endfunction

  function void check_bursts(grant_t grants[$], gdb_ref_view view);
    longint low         [$];
    longint high        [$];
    string  name        [$];
    bit     dynamic     [$];
    longint burst_low;
    longint burst_next;
    int     burst_onu;
    int     burst_entry;
    bit     open;
    longint total;
    int     order       [$];

    open = 0;
    burst_low = 0;
    burst_next = 0;
    burst_onu = 0;
    burst_entry = 0;
    foreach (grants[i]) begin
      grant_t grant;
      longint rx;
      grant = grants[i];
      rx = view.rx_position(grant);

      // Window and discovery grants are bursts of their own
      if (grant.kind != GRANT_DYNAMIC) begin
        if (open) fail(view, $sformatf("entry %0d: burst of entry %0d not closed", i, burst_entry));
        open = 0;
        if (!grant.first_of_burst || !grant.last_of_burst) begin
          fail(view, $sformatf("entry %0d: window or discovery entry without both burst marks", i));
        end
        add_burst(low, high, name, dynamic, rx - view.header_words(grant), rx + grant.size,
                  $sformatf("entry %0d (kind %0d)", i, grant.kind), 0);
        continue;
      end

      // ONU bursts
      if (grant.first_of_burst) begin
        if (open) fail(view, $sformatf("entry %0d: burst of entry %0d not closed", i, burst_entry));
        open = 1;
        burst_onu = grant.onu;
        burst_entry = i;
        burst_low = rx - view.header_words(grant);
        burst_next = rx;
      end else if (!open) begin
        fail(view, $sformatf("entry %0d: grant outside a burst", i));
        open = 1;
        burst_onu = grant.onu;
        burst_entry = i;
        burst_low = rx;
        burst_next = rx;
      end
      if (grant.onu != burst_onu) begin
        fail(view, $sformatf("entry %0d: ONU %0d inside a burst of ONU %0d", i, grant.onu, burst_onu
             ));
      end
      if (rx != burst_next) begin
        fail(view, $sformatf("entry %0d: received at %0d, burst continues at %0d", i, rx, burst_next
             ));
      end
      burst_next = rx + grant.size;
      if (grant.last_of_burst) begin
        add_burst(low, high, name, dynamic, burst_low, burst_next, $sformatf(
                  "burst at entry %0d (ONU %0d)", burst_entry, burst_onu), 1);
        open = 0;
      end
    end
    if (open) begin
      fail(view, "list ends inside a burst");
      add_burst(low, high, name, dynamic, burst_low, burst_next, "last burst", 1);
    end

    // Bounds
    total = 0;
    foreach (low[i]) begin
      if (low[i] < 0 || high[i] > longint'(frame_words)) begin
        fail(view, $sformatf("%s occupies [%0d, %0d), outside the frame", name[i], low[i], high[i]
             ));
      end
      total += high[i] - low[i];
      order.push_back(i);
    end
    if (total > longint'(frame_words)) begin
      fail(view, $sformatf("grants and overhead take %0d words, frame has %0d", total, frame_words
           ));
    end

    // Overlap
    order.sort() with (low[item]);
    for (int i = 1; i < order.size(); i++) begin
      if (low[order[i]] < high[order[i-1]]) begin
        fail(view, $sformatf(
             "%s [%0d, %0d) overlaps %s [%0d, %0d)",
             name[order[i]],
             low[order[i]],
             high[order[i]],
             name[order[i-1]],
             low[order[i-1]],
             high[order[i-1]]
             ));
      end
    end

    // ONU bursts stay off reserved windows, granted or not
    foreach (low[i]) begin
      if (!dynamic[i]) continue;
      foreach (view.tables.window[w]) begin
        window_entry_t window;
        window = view.tables.window[w];
        if (!window.enable || !reserved_in(window, view.frame_count)) continue;
        if (low[i] < longint'(window.start) + longint'(window.size) &&
            longint'(window.start) < high[i]) begin
          fail(view, $sformatf(
               "%s [%0d, %0d) overlaps reserved window %0d", name[i], low[i], high[i], w));
        end
      end
      if (view.serial_open && overlaps(
              low[i], high[i], view.tables.cfg.serial_start, view.tables.cfg.serial_size
          )) begin
        fail(view, $sformatf("%s overlaps the serial-number window", name[i]));
      end
      if (view.ranging_onu >= 0 && overlaps(
              low[i], high[i], view.tables.cfg.ranging_start, view.tables.cfg.ranging_size
          )) begin
        fail(view, $sformatf("%s overlaps the ranging window", name[i]));
      end
    end
  endfunction

  static function bit overlaps(longint low, longint high, longint start, longint size);
    return low < start + size && start < high;
  endfunction

  static function bit reserved_in(window_entry_t window, int unsigned frame_count);
    return (frame_count & ((1 << window.period_log2) - 1)) == window.phase;
  endfunction

  // ===========================================================================
  // Sleeping, deactivated and unranged ONUs
  // ===========================================================================

  function void check_eligibility(grant_t grants[$], gdb_ref_view view);
    foreach (grants[i]) begin
      grant_t     grant;
      sla_entry_t sla;
      grant = grants[i];
      if (grant.kind == GRANT_SERIAL) begin
        if (!view.serial_open) fail(view, $sformatf("entry %0d: serial-number grant not due", i));
        continue;
      end
      if (grant.kind == GRANT_RANGING) begin
        if (view.ranging_onu != int'(grant.onu)) begin
          fail(view, $sformatf("entry %0d: ranging grant to ONU %0d, none due", i, grant.onu));
        end
        continue;
      end
      sla = view.tables.sla[grant.alloc];
      if (!view.onu_eligible[grant.onu]) begin
        fail(view, $sformatf(
             "entry %0d: allocation %0d of ineligible ONU %0d granted", i, grant.alloc, grant.onu));
      end
      if (!sla.enable || sla.onu != grant.onu) begin
        fail(view, $sformatf(
             "entry %0d: allocation %0d is not an enabled allocation of ONU %0d",
             i,
             grant.alloc,
             grant.onu
             ));
      end
    end
  endfunction

  // ===========================================================================
  // Fixed and latency-critical windows, not missed or moved
  // ===========================================================================

  function void check_windows(grant_t grants[$], gdb_ref_view view);
    foreach (view.tables.window[w]) begin
      window_entry_t window;
      int unsigned   onu;
      longint        overhead;
      longint        payload;
      bit            due;
      int            found;
      longint        rx;
      window = view.tables.window[w];
      if (!window.enable) continue;
      onu = window.onu;
      overhead = view.tables.overhead(onu);
      payload = longint'(window.size) - overhead;
      if (window.kind == WINDOW_LC) payload = view.lc_words[window.alloc];
      due = reserved_in(window, view.frame_count) && view.onu_eligible[onu] && payload > 0;
      rx = longint'(window.start) + overhead;

      found = 0;
      foreach (grants[i]) begin
        if (grants[i].kind != GRANT_WINDOW || grants[i].alloc != window.alloc) continue;
        found++;
        if (!due) begin
          fail(view, $sformatf("entry %0d: window %0d granted in a frame it is not due", i, w));
        end else if (view.rx_position(grants[i]) != rx) begin
          fail(view, $sformatf(
               "entry %0d: window %0d received at %0d, not at %0d",
               i,
               w,
               view.rx_position(
                   grants[i]
               ),
               rx
               ));
        end else if (grants[i].size != payload) begin
          fail(view, $sformatf(
               "entry %0d: window %0d granted %0d words, due %0d", i, w, grants[i].size, payload));
        end
      end
      if (due && found == 0) begin
        fail(view, $sformatf("window %0d of allocation %0d missed", w, window.alloc));
      end else if (found > 1) begin
        fail(view, $sformatf(
             "window %0d of allocation %0d granted %0d times", w, window.alloc, found));
      end
    end
  endfunction

  // ===========================================================================
  // Assured rate over eight frames
  // ===========================================================================

  // Every set of 8 frames in which an allocation is backlogged and the list is
  // complete must carry 8 times its rate. The frames need not be consecutive,
  // so the 8 lowest margins (granted less due) are kept and their sum checked.
  function void check_assured(grant_t grants[$], gdb_ref_view view);
    longint granted  [];
    bit     fallback;

    granted  = new[view.backlogged.size()];
    fallback = 0;
    foreach (grants[i]) begin
      if (grants[i].fallback) fallback = 1;
      if (grants[i].kind == GRANT_DYNAMIC && grants[i].alloc < granted.size()) begin
        granted[grants[i].alloc] += grants[i].size;
      end
    end
    if (fallback) return;

    foreach (view.backlogged[a]) begin
      int     key;
      longint margin;
      longint sum;
      int     place;
      longint lows   [$];
      if (!view.backlogged[a]) continue;
      key = int'(view.port) * view.backlogged.size() + a;
      margin = granted[a] - longint'(view.assured_due[a]);
      if (lowest_margins.exists(key)) lows = lowest_margins[key];
      if (lows.size() == ASSURED_FRAMES && margin >= lows[ASSURED_FRAMES-1]) continue;

      // Sorted insert, ascending
      place = lows.size();
      while (place > 0 && lows[place-1] > margin) place--;
      lows.insert(place, margin);
      if (lows.size() > ASSURED_FRAMES) void'(lows.pop_back());
      lowest_margins[key] = lows;
      margin_port[key] = view.port;
      if (lows.size() < ASSURED_FRAMES) continue;

      sum = 0;
      foreach (lows[k]) sum += lows[k];
      if (sum < 0) begin
        fail(view, $sformatf(
             "allocation %0d got %0d words less than owed over %0d backlogged frames",
             a,
             -sum,
             ASSURED_FRAMES
             ));
      end
    end
  endfunction

endclass
