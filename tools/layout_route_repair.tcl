# =============================================================================
# layout_route_repair.tcl : timing and limit repair on the detailed routes
# =============================================================================

# Runs after detailed routing. The repairs of global routing work on
# estimated wires, and the flat gdb_top left them 6.6 ps short of hold at an
# input port and two pins just over the slew limit once it was routed. The
# router repairs hold, slew and load again on extracted parasitics, routes
# what it changed and extracts again, and takes back a round that loses.

repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
