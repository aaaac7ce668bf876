+incdir+dv/tb
+incdir+dv/tests
dv/tb/gdb_ref_pkg.sv
dv/tb/gdb_tb_pkg.sv
dv/tests/gdb_tests_pkg.sv
dv/tb/gdb_sys_if.sv
dv/tb/gdb_apb_if.sv
dv/tb/gdb_port_if.sv
dv/tb/gdb_hint_if.sv
dv/tb/tb_top.sv
