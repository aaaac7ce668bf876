rtl/gdb_pkg.sv
rtl/gdb_divider.sv
dv/unit/gdb_divider/tb_gdb_divider.sv
