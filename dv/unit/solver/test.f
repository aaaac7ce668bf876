-f dv/models/gdb_macros.f
rtl/gdb_pkg.sv
rtl/gdb_solver_pkg.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_ram_scrub.sv
rtl/gdb_ecc_report.sv
rtl/gdb_fifo.sv
rtl/gdb_divider.sv
rtl/gdb_solver_capacity.sv
rtl/gdb_solver_gather.sv
rtl/gdb_solver_level.sv
rtl/gdb_solver_grant.sv
rtl/gdb_solver_writeback.sv
rtl/gdb_solver.sv
dv/unit/solver/tb_solver.sv
