rtl/gdb_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_fifo.sv
rtl/gdb_placer_windows.sv
rtl/gdb_placer.sv
dv/unit/placer/tb_placer.sv
dv/formal/gdb_placer_sva.sv
