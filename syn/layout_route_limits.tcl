# =============================================================================
# layout_route_limits.tcl : slew and load repair after hold repair
# =============================================================================

# Runs at the end of global routing. The flow repairs slew and load before
# its last timing repair, and the hold buffers of that repair then drive
# their loads unchecked. Small hold buffers far from a macro pin ended the
# grant output unit with 14 pins over the slew limit, so the limits are
# repaired once more on the global routes, with a tenth of each limit kept
# in hand for the longer detailed routes.

set route_slew_margin        10
set route_capacitance_margin 10

estimate_parasitics -global_routing
global_route -start_incremental
repair_design -slew_margin $route_slew_margin -cap_margin $route_capacitance_margin
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
