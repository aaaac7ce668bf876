-f dv/models/gdb_macros.f
-f rtl/gdb_regs.f
dv/unit/regs_onus/tb_regs_onus.sv
