# =============================================================================
# layout_clocks.tcl : virtual clock of the ports follows the tree
# =============================================================================

# Runs after the floorplan. The database keeps the setting, so every later
# step of the router and its reports time the ports against the tree that
# was built, at each corner's arrival.

align_virtual_clocks -follow
