-f dv/models/gdb_macros.f
rtl/gdb_pkg.sv
rtl/gdb_fifo.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_traffic_monitor.sv
dv/unit/traffic_monitor/tb_traffic_monitor.sv
