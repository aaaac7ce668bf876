// =============================================================================
// gdb_tb_coverage.svh : cover points seen at the ports
// =============================================================================

typedef enum int {
  PHASE_BEFORE_CUTOFF  = 0,
  PHASE_SOLVING        = 1,
  PHASE_AFTER_DEADLINE = 2
} frame_phase_e;

typedef enum int {
  STREAM_REPORT = 0,
  STREAM_EVENT  = 1,
  STREAM_GRANT  = 2,
  STREAM_HINT   = 3
} stream_e;

class gdb_tb_coverage;

  int unsigned port;
  int unsigned phase;
  int unsigned distance;
  int unsigned stream;
  int unsigned side;
  int unsigned run;
  int unsigned kind;
  bit          fallback;
  bit          first_cycle_access;

  // Report timing in the frame and tag distance to the last published list
  covergroup report_cg;
    cp_port: coverpoint port {bins each[] = {[0 : NUM_PORTS - 1]};}
    cp_phase: coverpoint phase {bins each[] = {[PHASE_BEFORE_CUTOFF : PHASE_AFTER_DEADLINE]};}
    cp_distance: coverpoint distance {bins each[] = {[0 : 15]};}
    phase_x_port: cross cp_phase, cp_port;
  endgroup

  covergroup stall_cg;
    cp_stream: coverpoint stream {bins each[] = {[STREAM_REPORT : STREAM_HINT]};}
  endgroup

  // Hints within four cycles of a cutoff, before (0) or after (1) it
  covergroup hint_cg;
    cp_side: coverpoint side {bins ahead = {0}; bins behind = {1};}
  endgroup

  covergroup fallback_cg;
    cp_run: coverpoint run {bins one = {1}; bins two = {2}; bins more = {[3 : $]};}
  endgroup

  covergroup grant_cg;
    cp_kind: coverpoint kind {bins each[] = {[0 : 3]};}
    cp_fallback: coverpoint fallback;
    kind_x_fallback: cross cp_kind, cp_fallback;
  endgroup

  covergroup reset_cg;
    cp_phase: coverpoint phase {bins each[] = {[PHASE_BEFORE_CUTOFF : PHASE_AFTER_DEADLINE]};}
    cp_access: coverpoint first_cycle_access;
  endgroup

  function new();
    report_cg   = new();
    stall_cg    = new();
    hint_cg     = new();
    fallback_cg = new();
    grant_cg    = new();
    reset_cg    = new();
  endfunction

  function void report(int unsigned port_index, int unsigned frame_phase,
                       int unsigned tag_distance);
    port     = port_index;
    phase    = frame_phase;
    distance = tag_distance;
    report_cg.sample();
  endfunction

  function void stall(stream_e stalled);
    stream = stalled;
    stall_cg.sample();
  endfunction

  function void hint_near_cutoff(bit after);
    side = after;
    hint_cg.sample();
  endfunction

  function void fallback_run(int unsigned length);
    run = length;
    fallback_cg.sample();
  endfunction

  function void grant(grant_t word);
    kind     = word.kind;
    fallback = word.fallback;
    grant_cg.sample();
  endfunction

  function void reset_seen(int unsigned frame_phase, bit access);
    phase              = frame_phase;
    first_cycle_access = access;
    reset_cg.sample();
  endfunction

endclass
