rtl/gdb_pkg.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_credit_engine.sv
