rtl/gdb_pkg.sv
rtl/gdb_fifo.sv
dv/unit/gdb_fifo/tb_gdb_fifo.sv
