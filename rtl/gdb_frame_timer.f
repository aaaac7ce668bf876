rtl/gdb_pkg.sv
rtl/gdb_frame_timer.sv
