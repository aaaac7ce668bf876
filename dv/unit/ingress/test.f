-f dv/models/gdb_macros.f
-f rtl/gdb_report_ingress.f
dv/unit/ingress/tb_ingress_ecc.sv
dv/unit/ingress/tb_ingress_hints.sv
dv/unit/ingress/tb_ingress.sv
