// =============================================================================
// gdb_onu_population.svh : ONU buffers behind one port
// =============================================================================

typedef enum int {
  ONU_REPORTING,
  ONU_SILENT,
  ONU_SLEEPING,
  ONU_ROGUE
} onu_behaviour_e;

class gdb_onu_population;

  localparam longint OCCUPANCY_MAX = (64'd1 << OCC_W) - 1;

  int unsigned port;
  onu_behaviour_e behaviour[];
  bit active[];  // per allocation, traffic arrives
  longint backlog[];  // per allocation, words waiting
  int unsigned arrival_max[];  // per allocation, most words added in one frame
  int unsigned usage_pct = 100;  // share of a grant a silent ONU fills

  // Population knobs
  int unsigned reporting_pct = 100;
  int unsigned silent_pct = 0;
  int unsigned sleeping_pct = 0;
  int unsigned rogue_pct = 0;

  function new(int unsigned port_index, int unsigned onus = ONUS_PER_PORT,
               int unsigned allocs = ALLOCS_PER_PORT);
    port        = port_index;
    behaviour   = new[onus];
    active      = new[allocs];
    backlog     = new[allocs];
    arrival_max = new[allocs];
    foreach (behaviour[i]) behaviour[i] = ONU_REPORTING;
  endfunction

  // Draw each ONU's behaviour from the knobs
  function void draw_behaviours(int unsigned onus_used);
    for (int unsigned o = 0; o < onus_used; o++) begin
      int unsigned roll;
      roll = $urandom_range(99);
      if (roll < silent_pct) behaviour[o] = ONU_SILENT;
      else if (roll < silent_pct + sleeping_pct) behaviour[o] = ONU_SLEEPING;
      else if (roll < silent_pct + sleeping_pct + rogue_pct) behaviour[o] = ONU_ROGUE;
      else behaviour[o] = ONU_REPORTING;
    end
  endfunction

  function void set_load(int unsigned alloc, int unsigned words_per_frame);
    active[alloc]      = words_per_frame != 0;
    arrival_max[alloc] = words_per_frame;
  endfunction

  function void drain_all();
    foreach (backlog[a]) backlog[a] = 0;
  endfunction

  // New traffic of one frame
  function void frame_arrivals();
    foreach (active[a]) begin
      if (active[a] && arrival_max[a] != 0) begin
        backlog[a] += $urandom_range(arrival_max[a]);
      end
    end
  endfunction

  // Words sent in a grant of the given size, and the words used
  function int unsigned transmit(int unsigned alloc, int unsigned words, bit silent);
    longint used;
    used = backlog[alloc] < words ? backlog[alloc] : words;
    if (silent && usage_pct < 100) begin
      used = (used * usage_pct) / 100;
    end
    backlog[alloc] -= used;
    return int'(used);
  endfunction

  function logic [OCC_W-1:0] occupancy(int unsigned alloc);
    return backlog[alloc] > OCCUPANCY_MAX ? OCC_W'(OCCUPANCY_MAX) : OCC_W'(backlog[alloc]);
  endfunction

endclass
