-f dv/models/gdb_macros.f
rtl/gdb_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_fifo.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_ram_scrub.sv
rtl/gdb_burst_port.sv
rtl/gdb_burst_supervisor.sv
dv/unit/burst_supervisor/tb_burst_supervisor.sv
