[tasks]
bound
reach

[options]
bound: mode prove
bound: depth 4
# Reach a sweep that meets the link of the word in stage B at its start
# and still links another allocation
reach: mode cover
reach: depth 12

[engines]
# The bound task is closed by k-induction over the wrapper's invariants of
# the search state and of stage B.
bound: smtbmc --stbv yices
reach: smtbmc --stbv yices

[script]
bound: read_slang -D SYNTHESIS gdb_pkg.sv gdb_ingress_poll.sv fv_ingress_poll_sweep.sv --top fv_ingress_poll_sweep
reach: read_slang -D SYNTHESIS gdb_pkg.sv gdb_ingress_poll.sv fv_ingress_poll_sweep.sv --top fv_ingress_poll_sweep -G CHECK=0 -G REACH=1
prep -top fv_ingress_poll_sweep

[files]
rtl/gdb_pkg.sv
rtl/gdb_ingress_poll.sv
dv/formal/fv_ingress_poll_sweep.sv
