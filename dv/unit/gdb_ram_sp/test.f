-f dv/models/gdb_macros.f
rtl/gdb_pkg.sv
rtl/gdb_ram_sp.sv
dv/unit/gdb_ram_sp/tb_gdb_ram_sp.sv
