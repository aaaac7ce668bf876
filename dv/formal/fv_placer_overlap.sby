[tasks]
order
bad
list
reach

[options]
order: mode prove
order: depth 1
bad: mode prove
bad: depth 1
list: mode bmc
list: depth 17
# Reach the second complete list of eight entries, at step 37, and the
# spacing of starts and abandons at which a one-bit epoch failed
reach: mode cover
reach: depth 38

[engines]
# The order task is proved by 1-induction over the wrapper's
# strengthening invariants, which the bit-vector solver closes faster than
# the one of the bounded tasks. The bad task proves the spans and gaps of
# bad window words over those invariants, taken as assumptions.
order: smtbmc bitwuzla
bad: smtbmc bitwuzla
list: smtbmc --stbv yices
reach: smtbmc --stbv yices

[script]
order: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_fifo.sv gdb_placer_windows.sv gdb_placer.sv fv_placer_overlap.sv --top fv_placer_overlap -G CHECK_LIST=0 -G HELPERS=1
list: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_fifo.sv gdb_placer_windows.sv gdb_placer.sv fv_placer_overlap.sv --top fv_placer_overlap -G CHECK_ORDER=0
bad: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_fifo.sv gdb_placer_windows.sv gdb_placer.sv fv_placer_overlap.sv --top fv_placer_overlap -G CHECK_LIST=0 -G CHECK_ORDER=0 -G HELPERS=1 -G HELPERS_ASSUMED=1 -G CHECK_BAD=1
reach: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_fifo.sv gdb_placer_windows.sv gdb_placer.sv fv_placer_overlap.sv --top fv_placer_overlap -G CHECK_LIST=0 -G CHECK_ORDER=0 -G HAZARD=1
prep -top fv_placer_overlap

[files]
rtl/gdb_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_fifo.sv
rtl/gdb_placer_windows.sv
rtl/gdb_placer.sv
dv/formal/fv_placer_overlap.sv
