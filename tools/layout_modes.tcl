# =============================================================================
# layout_modes.tcl : one timing mode for each corner
# =============================================================================

# Runs after the design is loaded in every step from global routing on. The
# flow loads the slow corner alone, and this hook times each corner of
# LAYOUT_CORNERS in a mode of its own, with the constraints as loaded. In one
# mode the virtual clock of the ports takes one latency for both corners, the
# soonest arrival of the fast tree and the last of the slow one, and every port
# then pays the gap between the two trees as hold. With a mode for each corner
# the virtual clock follows the tree of that corner alone.

if {[llength [get_modes]] == 1} {
  set layout_constraints [file join $::env(OBJECTS_DIR) layout_modes.sdc]
  write_sdc $layout_constraints

  # Libraries of each corner
  set layout_loaded $::env(LIB_FILES)
  foreach corner $::env(LAYOUT_CORNERS) {
    set layout_libraries($corner) {}
    foreach library $::env(${corner}_LIB_FILES) {
      if {[lsearch -exact $layout_loaded $library] < 0} {
        read_liberty $library
        lappend layout_loaded $library
      }
      lappend layout_libraries($corner) $library
    }
  }

  # Modes and scenes
  foreach corner $::env(LAYOUT_CORNERS) {
    set_mode $corner
    read_sdc $layout_constraints
    define_scene $corner -mode $corner -liberty $layout_libraries($corner)
  }

  if {[env_var_exists_and_non_empty LAYER_PARASITICS_FILE]} {
    source $::env(LAYER_PARASITICS_FILE)
  } else {
    source $::env(PLATFORM_DIR)/setRC.tcl
  }

  foreach corner $::env(LAYOUT_CORNERS) {
    set_mode $corner
    set_propagated_clock [all_clocks]
    align_virtual_clocks -follow
  }

  # The flow's reports name a scene for each corner of CORNERS.
  set ::env(CORNERS) $::env(LAYOUT_CORNERS)
}
