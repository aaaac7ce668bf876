# =============================================================================
# power.tcl : power of a routed netlist from simulated activity
# =============================================================================

# Settings come from the environment: POWER_LIBS (Liberty files, standard
# cells first), POWER_DB, POWER_SDC, POWER_SPEF, POWER_SAIF, POWER_SCOPE (the
# instance of the block in the activity file, with / between levels) and
# POWER_OUT (folder of the reports).

foreach name {POWER_LIBS POWER_DB POWER_SDC POWER_SPEF POWER_SAIF POWER_SCOPE POWER_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "power.tcl: $name is not set"
    exit 1
  }
}

# -----------------------------------------------------------------------------
# Design at the typical corner
# -----------------------------------------------------------------------------

foreach library $::env(POWER_LIBS) {
  read_liberty $library
}
read_db $::env(POWER_DB)
read_sdc $::env(POWER_SDC)
read_spef $::env(POWER_SPEF)

# The netlist holds its clock tree, so the flops see the slew of the tree
# and not the ideal clock of the constraints. The virtual clock of the port
# delays has no pin and stays ideal.
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Activity and reports
# -----------------------------------------------------------------------------

read_saif -scope $::env(POWER_SCOPE) $::env(POWER_SAIF)

set out $::env(POWER_OUT)
report_activity_annotation > $out/annotation.txt
report_activity_annotation -report_unannotated > $out/unannotated.txt
report_power -digits 6 > $out/power.txt
report_power -digits 6 -format json > $out/power.json
