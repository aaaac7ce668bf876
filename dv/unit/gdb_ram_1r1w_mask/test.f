-f dv/models/gdb_macros.f
rtl/gdb_pkg.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_1r1w_mask.sv
dv/tb/gdb_ram_code_tb_pkg.sv
dv/tb/gdb_ram_code_tester.sv
dv/unit/gdb_ram_1r1w_mask/tb_gdb_ram_1r1w_mask.sv
