--timescale 1ps/1ps
-f dv/models/gdb_macros.f
-f rtl/gdb_top.f
-f dv/tests/tests_tb.f
