rtl/gdb_pkg.sv
+incdir+dv/tb
dv/tb/gdb_ref_pkg.sv
dv/unit/ref_model/tb_ref_model.sv
