rtl/gdb_pkg.sv
rtl/gdb_secded_pkg.sv
rtl/gdb_regs_pkg.sv
rtl/gdb_power_pkg.sv
rtl/gdb_placement_pkg.sv
rtl/gdb_solver_pkg.sv
rtl/gdb_ingress_pkg.sv
rtl/gdb_ram_code_pkg.sv
rtl/gdb_secded_encode.sv
rtl/gdb_secded_decode.sv
rtl/gdb_ram_code_merge.sv
rtl/gdb_ram_code_encode.sv
rtl/gdb_ram_code_decode.sv
rtl/gdb_ram_sp.sv
rtl/gdb_ram_1r1w_mask.sv
rtl/gdb_ram_1r1w.sv
rtl/gdb_ram_scrub.sv
rtl/gdb_ecc_report.sv
rtl/gdb_fifo.sv
rtl/gdb_divider.sv
rtl/gdb_frame_timer.sv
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
rtl/gdb_ingress_lists.sv
rtl/gdb_ingress_occupancy.sv
rtl/gdb_ingress_hints.sv
rtl/gdb_ingress_scrub.sv
rtl/gdb_ingress_poll.sv
rtl/gdb_ingress_port.sv
rtl/gdb_report_ingress.sv
rtl/gdb_credit_engine.sv
rtl/gdb_solver_capacity.sv
rtl/gdb_solver_gather.sv
rtl/gdb_solver_level.sv
rtl/gdb_solver_grant.sv
rtl/gdb_solver_writeback.sv
rtl/gdb_solver.sv
rtl/gdb_placer_windows.sv
rtl/gdb_placer.sv
rtl/gdb_grant_output_port.sv
rtl/gdb_grant_output.sv
rtl/gdb_discovery.sv
rtl/gdb_power.sv
rtl/gdb_traffic_monitor.sv
rtl/gdb_burst_port.sv
rtl/gdb_burst_supervisor.sv
rtl/gdb_top.sv
