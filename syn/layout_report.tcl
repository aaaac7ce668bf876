# =============================================================================
# layout_report.tcl : slack by corner and unrouted nets of a layout
# =============================================================================

# Runs at the end of the final report, with the extracted parasitics read.

set report_file $::env(REPORTS_DIR)/6_layout_check.rpt
set channel [open $report_file w]

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold  [worst_slack -corner $corner -min]
  puts $channel [format "slack %-4s setup %12.2f hold %12.2f" $corner $setup $hold]
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins must carry a routed wire.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
    puts $channel "unrouted [$net getName]"
  }
}
puts $channel [format "nets signal %d unrouted %d" $signal_nets $unrouted]

# -----------------------------------------------------------------------------
# Port constraints
# -----------------------------------------------------------------------------

# Every data port needs its own minimum and maximum delay. A port that no
# path reaches at all is listed as unused and is not counted.
set missing 0
set unused 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  set direction [get_property $port direction]
  if {[llength [find_timing_paths -through $port -path_delay min_max -unconstrained]] == 0} {
    puts $channel "unused $direction $name"
    incr unused
    continue
  }
  foreach kind {min max} {
    set paths [find_timing_paths -through $port -path_delay $kind -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $channel "unconstrained $kind $direction $name"
      incr missing
    }
  }
}
puts $channel [format "ports %d unused %d unconstrained %d" \
  [llength [concat [all_inputs -no_clocks] [all_outputs]]] $unused $missing]

close $channel
