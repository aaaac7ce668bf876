rtl/gdb_pkg.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_regs_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_sp.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_ram_1r1w_mask.sv
rtl/gdb_regs_apb.sv
rtl/gdb_regs_config.sv
rtl/gdb_regs_tables.sv
rtl/gdb_regs_live.sv
rtl/gdb_regs_events.sv
rtl/gdb_regs_ecc.sv
rtl/gdb_regs_capacity.sv
rtl/gdb_regs_place.sv
rtl/gdb_regs_walk_window.sv
rtl/gdb_regs_walk.sv
rtl/gdb_regs_phases.sv
rtl/gdb_regs_commit.sv
rtl/gdb_regs_copy.sv
rtl/gdb_regs_local.sv
rtl/gdb_regs_table_scrub.sv
rtl/gdb_regs_table_report.sv
rtl/gdb_regs_store_copy.sv
rtl/gdb_regs_store_rams.sv
rtl/gdb_regs_store_scrub.sv
rtl/gdb_regs_store.sv
rtl/gdb_regs_reads.sv
rtl/gdb_regs.sv
