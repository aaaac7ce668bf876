# =============================================================================
# synth.tcl : gatesyn synthesis of one top with timing reports
# =============================================================================

# Run as: gatesyn tools/synth.tcl top=T list=F.f sdc=S.sdc out=DIR
#         [libs=.. lefs=.. dont_use=.. threads=N params=.. rules=.. stages=DIR]

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

array set option {libs {} lefs {} dont_use {} threads 1 params {} rules {} stages {}}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    puts stderr "synth.tcl: word not of the form name=value: $word"
    exit 2
  }
  set option($name) $value
}
foreach name {top list sdc out} {
  if {![info exists option($name)]} {
    puts stderr "synth.tcl: $name= is missing"
    exit 2
  }
}
set top $option(top)
set out $option(out)

# File lists hold one path a line, '-f' for a nested list, '//' or '#'
# comments.
proc list_files {list_file} {
  set files {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[list_files $nested]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------

# The standard cells come first because the first library sets the time
# unit. The macro libraries count in ns and are converted on reading.
read_liberty {*}$option(libs)
if {[llength $option(lefs)] > 0} {
  read_lef {*}$option(lefs)
}
if {[llength $option(dont_use)] > 0} {
  set_dont_use -quiet $option(dont_use)
}
set_thread_count $option(threads)
set_reset_inputs i_rst_n

# Reduced builds set top parameters as NAME=VALUE words. Design rules are
# given for builds that go on to an equivalence check.
set parameters {}
foreach parameter $option(params) {
  lappend parameters -parameter $parameter
}
if {[llength $option(rules)] > 0} {
  set_design_rules {*}$option(rules)
}

read_rtl -top $top -ignore_assertions {*}$parameters {*}[list_files $option(list)]
read_sdc $option(sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# The stages guide the equivalence checker and leave the netlist as it is.
if {$option(stages) ne ""} {
  synthesize -effort medium -stages $option(stages)
} else {
  synthesize -effort medium
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

file mkdir $out
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_check_types > $out/design_rules.txt

set flops [llength [all_registers -cells]]
set macros 0
set cells 0
set area 0.0
foreach cell [get_cells *] {
  incr cells
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macros
  }
}
set slack [worst_slack -max]

# The estimate times the layout (placed wires, clock tree), the path reports
# take ideal clocks and wires by fan-out. Both slacks go into the summary.
# Modules that were built apart follow the top in the estimate with budgets
# at their own ports, which are left out here.
set estimate_slack 1e30
set section ""
set channel [open $out/estimate.txt r]
foreach line [split [read $channel] "\n"] {
  regexp {^Module (\S+):} $line -> section
  if {$section eq $top && [regexp {^Path from .*, slack (-?[0-9.]+)$} $line -> path_slack]} {
    set estimate_slack [expr {min($estimate_slack, $path_slack)}]
  }
}
close $channel

set channel [open $out/summary.txt w]
puts $channel [format "%-24s %12s %10s %8s %8s %12s %7s" \
  top estimate_ps paths_ps cells flops area_um2 macros]
puts $channel [format "%-24s %12.1f %10.1f %8d %8d %12.2f %7d" \
  $top $estimate_slack $slack $cells $flops $area $macros]
close $channel

# Worst path into each instance below the top, by the first part of the
# endpoint name. Registers and macro pins of the top itself and output
# ports count as the top.
set ends [all_registers -data_pins]
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin direction] eq "input"} {
        lappend ends $pin
      }
    }
  }
}
lappend ends {*}[all_outputs]

array set unit_slack {}
array set unit_end {}
foreach end $ends {
  set name [get_full_name $end]
  set unit $top
  regexp {^([^./]+)\.} $name -> unit
  set end_slack [get_property $end slack_max]
  if {![info exists unit_slack($unit)] || $end_slack < $unit_slack($unit)} {
    set unit_slack($unit) $end_slack
    set unit_end($unit) $end
  }
}

set channel [open $out/units.txt w]
puts $channel [format "%-28s %10s  %s" unit paths_ps endpoint]
foreach unit [lsort [array names unit_slack]] {
  puts $channel [format "%-28s %10.1f  %s" $unit $unit_slack($unit) \
    [get_full_name $unit_end($unit)]]
}
close $channel

file mkdir $out/units
foreach unit [array names unit_slack] {
  if {$unit_slack($unit) < 1e29} {
    report_checks -to $unit_end($unit) > $out/units/$unit.txt
  }
}
