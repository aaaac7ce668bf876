# =============================================================================
# timing.tcl : OpenSTA check of a synthesized netlist
# =============================================================================

# Run as: sta -no_splash -exit syn/timing.tcl with TIMING_TOP, TIMING_NETLIST,
# TIMING_SDC, TIMING_LIBS and TIMING_OUT in the environment.

foreach name {TIMING_TOP TIMING_NETLIST TIMING_SDC TIMING_LIBS TIMING_OUT} {
  if {![info exists ::env($name)]} {
    puts stderr "timing.tcl: $name is not set"
    exit 2
  }
}
set top $::env(TIMING_TOP)
set out $::env(TIMING_OUT)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

foreach library $::env(TIMING_LIBS) {
  read_liberty $library
}
read_verilog $::env(TIMING_NETLIST)
link_design $top
read_sdc $::env(TIMING_SDC)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# Clocks are ideal and wires carry no load, so setup comes out optimistic.
# The check is for hold at the ports and for a constraint file that this
# timer reads as the synthesis did.
report_checks -path_delay max -group_path_count 10 -digits 1 > $out/sta_setup.txt
report_checks -path_delay min -group_path_count 10 -digits 1 > $out/sta_hold.txt

set channel [open $out/sta_summary.txt w]
puts $channel [format "%-24s %12s %12s" top sta_setup_ps sta_hold_ps]
puts $channel [format "%-24s %12.1f %12.1f" $top [worst_slack -max] [worst_slack -min]]
close $channel
