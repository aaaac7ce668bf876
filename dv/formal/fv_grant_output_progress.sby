[tasks]
build
stream0
stream1
offer

[options]
build: mode prove
stream0: mode prove
stream1: mode prove
offer: mode prove

[engines]
# The assertions of the stream and offer tasks are each joined into one
# property, so that PDR takes every assertion as strengthening of the others.
# Their -l turns off the anytime schedule that the engine sets, which only
# restarts PDR on a single property. The stream proof is split by port, both
# ports present in each task.
build: abc pdr
stream0: abc orpos; pdr -l
stream1: abc orpos; pdr -l
offer: abc orpos; pdr -l

[script]
build: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_secded_pkg.sv gdb_ram_code_pkg.sv gdb_secded_encode.sv gdb_secded_decode.sv gdb_ram_code_merge.sv gdb_ram_code_encode.sv gdb_ram_code_decode.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_ram_scrub.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_STREAM=0
stream0: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_secded_pkg.sv gdb_ram_code_pkg.sv gdb_secded_encode.sv gdb_secded_decode.sv gdb_ram_code_merge.sv gdb_ram_code_encode.sv gdb_ram_code_decode.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_ram_scrub.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_BUILD=0 -G PROOF_PORT=0
stream1: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_secded_pkg.sv gdb_ram_code_pkg.sv gdb_secded_encode.sv gdb_secded_decode.sv gdb_ram_code_merge.sv gdb_ram_code_encode.sv gdb_ram_code_decode.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_ram_scrub.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_BUILD=0 -G PROOF_PORT=1
offer: read_slang -D SYNTHESIS gdb_pkg.sv gdb_placement_pkg.sv gdb_secded_pkg.sv gdb_ram_code_pkg.sv gdb_secded_encode.sv gdb_secded_decode.sv gdb_ram_code_merge.sv gdb_ram_code_encode.sv gdb_ram_code_decode.sv gdb_ram_sp.sv gdb_ram_1r1w.sv gdb_ram_scrub.sv gdb_fifo.sv gdb_grant_output_port.sv gdb_grant_output.sv fv_grant_output_progress.sv --top fv_grant_output_progress -G CHECK_BUILD=0 -G CHECK_STREAM=0 -G CHECK_OFFER=1 -G READY_GAP=1 -G DEADLINE_GAP=8
prep -top fv_grant_output_progress
offer: memory_map
offer: opt -fast

[files]
rtl/gdb_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_sp.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_ram_scrub.sv
rtl/gdb_fifo.sv
rtl/gdb_grant_output_port.sv
rtl/gdb_grant_output.sv
dv/formal/fv_grant_output_progress.sv
