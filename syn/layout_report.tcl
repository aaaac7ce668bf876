# =============================================================================
# layout_report.tcl : slack, skew, design rules and unrouted nets
# =============================================================================

# Runs at the end of the final report, with the extracted parasitics read.

set report_file $::env(REPORTS_DIR)/6_layout_check.rpt
set channel [open $report_file w]

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------

foreach corner $::env(LAYOUT_CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold  [worst_slack -corner $corner -min]
  puts $channel [format "slack %-4s setup %12.2f hold %12.2f" $corner $setup $hold]
}

# -----------------------------------------------------------------------------
# Clock skew by corner
# -----------------------------------------------------------------------------

# The skew is the largest between two registers joined by a path, with the
# common part of their tree taken off. The report adds the clock uncertainty
# of the constraints, which is taken back out here.
proc clock_skew {corner kind} {
  sta::redirect_string_begin
  report_clock_skew -$kind -corner $corner -clocks i_clk -digits 2
  set text [sta::redirect_string_end]
  set skew ""
  set uncertainty 0.0
  foreach line [split $text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+clock uncertainty} $line -> value]} {
      set uncertainty $value
    } elseif {[regexp {^\s*(-?[0-9.]+)\s+(setup|hold) skew} $line -> value]} {
      set skew $value
    }
  }
  if {$skew eq ""} {
    error "layout_report.tcl: no $kind skew of i_clk at corner $corner"
  }
  return [expr {$skew - $uncertainty}]
}

foreach corner $::env(LAYOUT_CORNERS) {
  puts $channel [format "skew %-4s setup %12.2f hold %12.2f" $corner \
    [clock_skew $corner setup] [clock_skew $corner hold]]
}

# -----------------------------------------------------------------------------
# Design rules
# -----------------------------------------------------------------------------

# Slew and capacitance limits come from the libraries, and a fan-out limit
# only from the constraints or the libraries, which set none today. The
# largest fan-out of a signal net is given for the record.
set fanout_limit [sta::max_fanout_check_limit]
if {$fanout_limit <= 0 || $fanout_limit >= 1e29} {
  set fanout_limit none
}
puts $channel [format "limits slew %d capacitance %d fanout %d fanout_limit %s" \
  [sta::max_slew_violation_count] [sta::max_capacitance_violation_count] \
  [sta::max_fanout_violation_count] $fanout_limit]
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/6_design_rules.rpt

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins must carry a routed wire.
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
set largest_fanout 0
set largest_net ""
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {$pins - 1 > $largest_fanout} {
    set largest_fanout [expr {$pins - 1}]
    set largest_net [$net getName]
  }
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
    puts $channel "unrouted [$net getName]"
  }
}
puts $channel [format "nets signal %d unrouted %d" $signal_nets $unrouted]
puts $channel [format "fanout largest %d net %s" $largest_fanout $largest_net]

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
