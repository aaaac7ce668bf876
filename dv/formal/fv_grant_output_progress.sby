[tasks]
build
stream
offer

[options]
build: mode prove
stream: mode prove
offer: mode bmc
offer: depth 30

[engines]
# The stream task's assertions are joined into one property, so that PDR
# takes the helper invariants as strengthening of the progress property.
build: abc pdr
stream: abc orpos; pdr
offer: smtbmc --stbv yices

[script]
build: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_STREAM=0
stream: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_BUILD=0
offer: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_BUILD=0 -G CHECK_STREAM=0 -G CHECK_OFFER=1 -G READY_GAP=1 -G DEADLINE_GAP=8
prep -top fv_grant_output_progress
offer: memory_map
offer: opt -fast

[files]
rtl/gdb_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_ram_sp.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_fifo.sv
rtl/gdb_grant_output_port.sv
rtl/gdb_grant_output.sv
dv/formal/fv_grant_output_progress.sv
