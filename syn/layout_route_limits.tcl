# =============================================================================
# layout_route_limits.tcl : slew and load repair after hold repair
# =============================================================================

# Runs at the end of global routing. The flow repairs slew and load before
# its last timing repair, and the buffers of that repair then drive their
# loads unchecked. Small hold buffers far from a macro pin ended the grant
# output unit with 14 pins over the slew limit, and the setup buffers of
# gdb_top, routed around its congested channels, 73 pins with up to 446 ps
# against 320 ps after a repair here with a tenth in hand. The limits are
# therefore repaired with 40% of each slew limit and 20% of each load limit
# in hand, and hold is repaired again behind the new buffers.

set route_slew_margin        40
set route_capacitance_margin 20

estimate_parasitics -global_routing
global_route -start_incremental
repair_design -slew_margin $route_slew_margin -cap_margin $route_capacitance_margin
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN)
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
