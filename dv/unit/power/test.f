rtl/gdb_pkg.sv
rtl/gdb_power_pkg.sv
rtl/gdb_power.sv
dv/unit/power/tb_power.sv
