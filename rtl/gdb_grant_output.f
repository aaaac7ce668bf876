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
