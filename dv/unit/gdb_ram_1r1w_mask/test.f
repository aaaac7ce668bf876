-f dv/models/gdb_macros.f
rtl/gdb_pkg.sv
rtl/gdb_ram_1r1w_mask.sv
dv/unit/gdb_ram_1r1w_mask/tb_gdb_ram_1r1w_mask.sv
