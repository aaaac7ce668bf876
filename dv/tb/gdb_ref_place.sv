// =============================================================================
// gdb_ref_place.sv : reference placement of one port's list
// =============================================================================

class gdb_ref_place;

  typedef enum int {
    ITEM_WINDOW,
    ITEM_SERIAL,
    ITEM_RANGING,
    ITEM_GAP
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    int unsigned index;
    longint      start;
    longint      size;
    bit          reserved;
  } item_t;

  // Settings of the placement
  gdb_ref_tables tables;
  onu_live_t     live         [];
  bit            eligible     [];
  int unsigned   hint_words   [];
  int unsigned   frame_count;
  int unsigned   frame_words;
  bit            serial_open;
  bit            ranging_open;
  int unsigned   ranging_onu;
  grant_record_t records      [$ ];

  // Windows whose word reads as uncorrectable in the placer's copy, and
  // ONUs whose entry does in its ONU copy
  bit            bad_window   [];
  bit            bad_onu      [];

  // Results
  list_entry_t   entries      [$ ];
  bit            truncated;
  bit            overflow;

  // Walk state
  item_t         items        [$ ];
  int            next_item;
  longint        cursor;
  int            open_onu;

  function new(int unsigned frame_words = FRAME_WORDS);
    this.frame_words = frame_words;
  endfunction

  static function bit reserved_in(window_entry_t window, int unsigned frame_count);
    return (frame_count & ((1 << window.period_log2) - 1)) == window.phase;
  endfunction

  function int unsigned window_onu(window_entry_t window);
    return window.onu;
  endfunction

  function longint start_of(longint rx, int unsigned onu);
    return rx + longint'(tables.cfg.eqd_max) - longint'(live[onu].eqd);
  endfunction

  // ===========================================================================
  // Reserved and placeholder items
  // ===========================================================================

  function bit onu_bad(int unsigned onu);
    return onu < bad_onu.size() && bad_onu[onu];
  endfunction

  function bit any_bad_window();
    foreach (bad_window[w]) if (bad_window[w]) return 1;
    return 0;
  endfunction

  // A bad window gives no entry. The gap from the end of the readable
  // enabled window before it to the start of the one after it, or to the
  // frame's ends, is reserved around the open discovery windows in it
  // (specification, section 18.6).
  function void build_items_with_gaps(item_t discovery[$]);
    item_t  item;
    item_t  ordered   [$];
    longint gap_start;
    longint last_end;
    bit     in_gap;

    last_end = 0;
    in_gap = 0;
    gap_start = 0;
    foreach (tables.window[w]) begin
      window_entry_t window;
      window = tables.window[w];
      if (w < bad_window.size() && bad_window[w]) begin
        if (!in_gap) gap_start = last_end;
        in_gap = 1;
        continue;
      end
      if (!window.enable) continue;
      if (in_gap) add_gap(gap_start, window.start, discovery, ordered);
      in_gap = 0;
      item.kind = ITEM_WINDOW;
      item.index = w;
      item.start = window.start;
      item.size = window.size;
      item.reserved = reserved_in(window, frame_count);
      ordered.push_back(item);
      last_end = longint'(window.start) + longint'(window.size);
    end
    if (in_gap) add_gap(gap_start, frame_words, discovery, ordered);
    foreach (discovery[i]) ordered.push_back(discovery[i]);
    ordered.sort() with (item.start);
    items = ordered;
  endfunction

  // Splits a gap around the discovery windows that start in it, which keep
  // their own items. Pieces of size 0 are left out.
  function void add_gap(longint first, longint last, ref item_t discovery[$],
                        ref item_t ordered[$]);
    item_t  item;
    item_t  kept [$];
    longint from;
    from = first;
    foreach (discovery[i]) begin
      if (discovery[i].start < first || discovery[i].start >= last) begin
        kept.push_back(discovery[i]);
        continue;
      end
      if (discovery[i].start > from) begin
        item.kind = ITEM_GAP;
        item.index = 0;
        item.start = from;
        item.size = discovery[i].start - from;
        item.reserved = 1;
        ordered.push_back(item);
      end
      ordered.push_back(discovery[i]);
      from = discovery[i].start + discovery[i].size;
    end
    if (last > from) begin
      item.kind = ITEM_GAP;
      item.index = 0;
      item.start = from;
      item.size = last - from;
      item.reserved = 1;
      ordered.push_back(item);
    end
    discovery = kept;
  endfunction

  function void build_items();
    item_t discovery[$];
    item_t item;

    items.delete();
    if (serial_open) begin
      item.kind = ITEM_SERIAL;
      item.index = 0;
      item.start = tables.cfg.serial_start;
      item.size = tables.cfg.serial_size;
      item.reserved = 1;
      discovery.push_back(item);
    end
    if (ranging_open) begin
      item.kind = ITEM_RANGING;
      item.index = 0;
      item.start = tables.cfg.ranging_start;
      item.size = tables.cfg.ranging_size;
      item.reserved = 1;
      discovery.push_back(item);
    end
    discovery.sort() with (item.start);
    if (any_bad_window()) begin
      build_items_with_gaps(discovery);
      return;
    end

    foreach (tables.window[w]) begin
      window_entry_t window;
      window = tables.window[w];
      if (!window.enable) continue;
      while (discovery.size() > 0 && discovery[0].start < window.start) begin
        items.push_back(discovery.pop_front());
      end
      item.kind = ITEM_WINDOW;
      item.index = w;
      item.start = window.start;
      item.size = window.size;
      item.reserved = reserved_in(window, frame_count);
      items.push_back(item);
    end
    while (discovery.size() > 0) items.push_back(discovery.pop_front());
  endfunction

  function void write_entry(list_entry_t entry);
    if (overflow || entries.size() >= GRANTS_PER_LIST) begin
      overflow = 1;
      return;
    end
    entries.push_back(entry);
  endfunction

  function void write_item(item_t item);
    list_entry_t entry;
    if (item.kind == ITEM_GAP) return;
    entry = '0;
    entry.grant.frame_tag = TAG_W'(frame_count);
    entry.grant.first_of_burst = 1;
    case (item.kind)
      ITEM_SERIAL: begin
        entry.grant.kind  = GRANT_SERIAL;
        entry.grant.size  = WORD_W'(item.size);
        entry.grant.start = START_W'(item.start + tables.cfg.eqd_max);
        entry.rx_position = WORD_W'(item.start);
      end
      ITEM_RANGING: begin
        entry.grant.kind = GRANT_RANGING;
        entry.grant.onu = ONU_W'(ranging_onu);
        entry.grant.size = WORD_W'(item.size);
        entry.grant.start = START_W'(item.start + tables.cfg.eqd_max);
        entry.grant.profile = tables.onu[ranging_onu].profile;
        entry.rx_position = WORD_W'(item.start);
        entry.placeholder = onu_bad(ranging_onu);
      end
      default: begin
        window_entry_t window;
        int unsigned   onu;
        longint        overhead;
        longint        size;
        longint        rx;
        window = tables.window[item.index];
        onu = window_onu(window);
        overhead = tables.overhead(onu);
        size = longint'(window.size) - overhead;
        if (window.kind == WINDOW_LC && hint_words[window.alloc] < size) begin
          size = hint_words[window.alloc];
        end
        if (onu_bad(onu)) size = 0;
        rx = longint'(window.start) + overhead;
        entry.grant.kind = GRANT_WINDOW;
        entry.grant.alloc = window.alloc;
        entry.grant.onu = ONU_W'(onu);
        entry.grant.size = WORD_W'(size);
        entry.grant.start = START_W'(start_of(rx, onu));
        entry.grant.profile = tables.onu[onu].profile;
        entry.rx_position = WORD_W'(rx);
        entry.placeholder = !(item.reserved && eligible[onu] && size != 0);
        entry.window = WINDOW_W'(item.index);
        entry.period_log2 = window.period_log2;
        entry.phase = window.phase;
      end
    endcase
    write_entry(entry);
  endfunction

  // Windows not reserved in the frame follow the item before them
  function void write_free_items();
    while (next_item < items.size() && !items[next_item].reserved) begin
      write_item(items[next_item]);
      next_item++;
    end
  endfunction

  function longint reserved_start();
    return (next_item < items.size()) ? items[next_item].start : longint'(frame_words);
  endfunction

  function void carry_past();
    write_item(items[next_item]);
    cursor = items[next_item].start + items[next_item].size;
    next_item++;
    write_free_items();
  endfunction

  // ===========================================================================
  // Placement
  // ===========================================================================

  function void run();
    bit mgmt_pending;

    entries.delete();
    truncated = 0;
    overflow = 0;
    cursor = 0;
    open_onu = -1;
    next_item = 0;
    mgmt_pending = 0;
    build_items();
    write_free_items();

    foreach (records[i]) begin
      grant_record_t record;
      int unsigned   onu;
      longint        overhead;
      longint        size;
      bit            placed;
      record = records[i];
      if (record.words == 0 || truncated || onu_bad(record.onu)) continue;
      onu = record.onu;
      overhead = tables.overhead(onu);
      if (record.onu_first) mgmt_pending = record.mgmt;
      size   = record.words;
      placed = 0;
      while (!placed) begin
        longint header;
        longint rx;
        longint room;
        list_entry_t entry;
        header = (open_onu == int'(onu)) ? 0 :
                 overhead + (mgmt_pending ? longint'(tables.cfg.mgmt_words) : 0);
        rx = cursor + header;
        if (next_item >= items.size() && rx + size > longint'(frame_words)) begin
          truncated = 1;
          break;
        end
        entry = '0;
        entry.grant.kind = GRANT_DYNAMIC;
        entry.grant.alloc = record.alloc;
        entry.grant.onu = record.onu;
        entry.grant.profile = tables.onu[onu].profile;
        entry.grant.frame_tag = TAG_W'(frame_count);
        entry.grant.start = START_W'(start_of(rx, onu));
        entry.grant.first_of_burst = (header != 0);
        entry.grant.mgmt = (header != 0) && mgmt_pending;
        entry.rx_position = WORD_W'(rx);
        room = reserved_start() - rx;

        // Fit
        if (rx + size <= reserved_start()) begin
          entry.grant.size   = WORD_W'(size);
          entry.grant.report = record.report;
          write_entry(entry);
          if (header != 0) mgmt_pending = 0;
          open_onu = onu;
          cursor   = rx + size;
          placed   = 1;
          continue;
        end

        // Cut or move
        if (room >= longint'(tables.cfg.min_grant)) begin
          entry.grant.size = WORD_W'(room);
          write_entry(entry);
          if (header != 0) mgmt_pending = 0;
          size = size - room;
          if (size < longint'(tables.cfg.min_grant)) size = longint'(tables.cfg.min_grant);
        end
        open_onu = -1;
        carry_past();
      end
    end

    // Remaining reserved and placeholder items
    while (next_item < items.size()) begin
      write_item(items[next_item]);
      next_item++;
    end

    // Burst ends
    foreach (entries[i]) begin
      entries[i].grant.last_of_burst = (i == entries.size() - 1) ? 1'b1 :
                                       entries[i+1].grant.first_of_burst;
    end
  endfunction

endclass
