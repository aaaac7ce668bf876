rtl/gdb_pkg.sv
rtl/gdb_ingress_pkg.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_fifo.sv
rtl/gdb_ingress_lists.sv
rtl/gdb_ingress_occupancy.sv
rtl/gdb_ingress_hints.sv
rtl/gdb_ingress_scrub.sv
rtl/gdb_ingress_poll.sv
rtl/gdb_ingress_port.sv
rtl/gdb_report_ingress.sv
