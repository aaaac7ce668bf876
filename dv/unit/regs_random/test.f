-f dv/models/gdb_macros.f
-f rtl/gdb_regs.f
dv/unit/regs/tb_regs.sv
dv/unit/regs_random/tb_regs_random.sv
