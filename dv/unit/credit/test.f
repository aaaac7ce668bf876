-f dv/models/gdb_macros.f
-f rtl/gdb_credit_engine.f
dv/unit/credit/tb_credit.sv
