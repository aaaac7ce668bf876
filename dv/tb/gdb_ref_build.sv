// =============================================================================
// gdb_ref_build.sv : one solve of a port from cutoff to publication
// =============================================================================

class gdb_ref_build;

  int unsigned     port;
  int unsigned     frame_count;
  longint unsigned cutoff_cycle;
  bit              has_solve;
  bit              deadline_seen;
  bit              resolved;

  gdb_ref_tables   tables;
  gdb_ref_solve    solver;
  gdb_ref_place    place;
  gdb_ref_view     view;

  // ONUs of the walk in walk order, head first
  int              walk_onus          [$];

  // Discovery of the scheduled frame
  bit              serial_open;
  bit              ranging_taken;
  int unsigned     ranging_onu;

  // Estimated walk start, ends of the Gather phase and of the write-back,
  // and whether the write-back was applied or the solve abandoned. The
  // earliest start and the length without held records let a queued solve
  // move up when the one ahead of it is dropped.
  longint          walk_start;
  longint          gather_end;
  longint          writeback_end;
  longint          earliest_start;
  longint          solve_cycles;
  bit              written_back;

  // A bad link ended the walk early, so the lists are rebuilt and the
  // rotation is not applied
  bit              rebuild;
  bit              abandoned;

  // Candidate lists, decided by the publication
  gdb_ref_list     complete_list;
  gdb_ref_list     fallback_list;
  bit              published_fallback;

  // ONUs whose power state the host wrote after the cutoff
  bit              power_written[int];

endclass
