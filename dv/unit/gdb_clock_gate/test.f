rtl/gdb_pkg.sv
rtl/gdb_clock_gate.sv
dv/unit/gdb_clock_gate/tb_gdb_clock_gate.sv
