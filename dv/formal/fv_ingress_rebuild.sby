[tasks]
bound
reach

[options]
bound: mode prove
bound: depth 4
# Reach a rebuild that links allocations of both groups of 32 and ends
reach: mode cover
reach: depth 8

[engines]
# The bound task is closed by k-induction over the wrapper's invariants of
# the find state, the visited set and the cycle count.
bound: smtbmc --stbv yices
reach: smtbmc --stbv yices

[script]
bound: read_slang -D SYNTHESIS gdb_pkg.sv gdb_ingress_poll.sv fv_ingress_rebuild.sv --top fv_ingress_rebuild
reach: read_slang -D SYNTHESIS gdb_pkg.sv gdb_ingress_poll.sv fv_ingress_rebuild.sv --top fv_ingress_rebuild -G CHECK=0 -G REACH=1
prep -top fv_ingress_rebuild

[files]
rtl/gdb_pkg.sv
rtl/gdb_ingress_poll.sv
dv/formal/fv_ingress_rebuild.sv
