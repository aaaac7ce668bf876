rtl/gdb_pkg.sv
rtl/gdb_fifo.sv
rtl/gdb_discovery.sv
