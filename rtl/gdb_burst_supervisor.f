rtl/gdb_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_fifo.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_burst_port.sv
rtl/gdb_burst_supervisor.sv
