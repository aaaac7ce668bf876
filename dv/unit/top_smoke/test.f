-f dv/models/gdb_macros.f
-f rtl/gdb_top.f
dv/unit/top_smoke/tb_top_smoke.sv
