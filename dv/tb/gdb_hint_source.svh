// =============================================================================
// gdb_hint_source.svh : radio unit latency-critical hint source
// =============================================================================

class gdb_hint_item;
  longint tick;
  hint_t  word;
endclass

class gdb_hint_source;

  virtual gdb_hint_if hint;
  virtual gdb_sys_if sys;
  gdb_framer framers[NUM_PORTS];
  gdb_port_setup setups[NUM_PORTS];

  // Knobs
  bit hints_on = 0;
  int unsigned hint_pct = 100;  // chance an LC allocation is hinted in a frame
  int unsigned before_cycles_max = 3;  // hint lands this far ahead of the cutoff
  int unsigned after_cycles_max = 3;  // second hint this far behind it
  int unsigned early_cycles = 2000;  // first, ordinary hint ahead of the cutoff
  bit near_cutoff = 1;
  int unsigned words_min = 1;

  gdb_hint_item queue[$];
  longint hints_sent;
  longint stall_cycles;
  longint last_frame_seen[NUM_PORTS];

  function new(virtual gdb_hint_if hint_bus, virtual gdb_sys_if sys_bus);
    hint = hint_bus;
    sys  = sys_bus;
    foreach (last_frame_seen[p]) last_frame_seen[p] = -1;
  endfunction

  function void add(longint at_tick, int unsigned port, int unsigned alloc, int unsigned words);
    hint_t word;
    word       = '0;
    word.port  = PORT_W'(port);
    word.alloc = ALLOC_W'(alloc);
    word.words = WORD_W'(words);
    add_word(at_tick, word);
  endfunction

  // Any word, malformed ones included
  function void add_word(longint at_tick, hint_t word);
    gdb_hint_item item;
    int           index;
    item      = new();
    item.tick = at_tick;
    item.word = word;
    index     = queue.size();
    while (index > 0 && queue[index-1].tick > at_tick) index--;
    queue.insert(index, item);
  endfunction

  // Three hints per LC allocation and frame: an early one, one just before
  // the cutoff and one just after it, each with its own size.
  function void plan_frame(int unsigned port, longint frame_tick);
    int unsigned allocs      [$];
    int unsigned sizes       [$];
    longint      cutoff_tick;
    int unsigned overhead;

    // Position 0 is sampled one edge after the frame sync
    cutoff_tick = frame_tick + 1 + setups[port].active.cfg.cutoff;
    void'(setups[port].lc_windows(allocs, sizes));
    foreach (allocs[i]) begin
      int unsigned most;
      overhead = setups[port].overhead(setups[port].active.sla[allocs[i]].onu);
      most = sizes[i] > overhead ? sizes[i] - overhead : 0;
      if ($urandom_range(99) >= hint_pct) continue;
      add(cutoff_tick - early_cycles, port, allocs[i], $urandom_range(most, words_min));
      if (near_cutoff) begin
        add(cutoff_tick - 1 - $urandom_range(before_cycles_max), port, allocs[i], $urandom_range(
            most, words_min));
        add(cutoff_tick + $urandom_range(after_cycles_max), port, allocs[i], $urandom_range(
            most, words_min));
      end
    end
  endfunction

  task run();
    forever begin
      @(posedge hint.i_clk);

      if (hints_on) begin
        foreach (framers[p]) begin
          if (framers[p].frame_start_tick != last_frame_seen[p] &&
              framers[p].frame_start_tick >= sys.edges_total) begin
            last_frame_seen[p] = framers[p].frame_start_tick;
            plan_frame(p, framers[p].frame_start_tick);
          end
        end
      end

      if (hint.valid && !hint.ready && sys.rst_n) stall_cycles++;
      if (hint.valid && hint.ready && sys.rst_n) begin
        void'(queue.pop_front());
        hints_sent++;
        hint.valid <= 1'b0;
      end
      if (!hint.valid || (hint.ready && sys.rst_n)) begin
        if (queue.size() != 0 && queue[0].tick <= sys.edges_total + 1) begin
          hint.valid <= 1'b1;
          hint.data  <= queue[0].word;
        end else begin
          hint.valid <= 1'b0;
        end
      end
    end
  endtask

endclass
