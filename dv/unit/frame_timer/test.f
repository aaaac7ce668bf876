rtl/gdb_pkg.sv
rtl/gdb_frame_timer.sv
dv/unit/frame_timer/tb_frame_timer.sv
