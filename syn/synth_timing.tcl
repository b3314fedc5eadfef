# Area and setup timing of the synthesized netlist, per unit. Slow corner,
# ideal clock, no wires.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset tree is not buffered before placement, so recovery and removal
# of the asynchronous reset pins are left to the layout runs, which time them
# at both corners. Only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

set report_file $::env(REPORTS_DIR)/synth_timing.txt
set endpoint_limit 1000000

# A unit is named by the first two levels of a register's instance path. Kept
# modules of a hierarchical run join their levels with a slash, flattened ones
# with a dot.
proc unit_of_name { name } {
  set parts [split [string map {\\ "" / .} $name] .]
  if { [llength $parts] > 2 } {
    return [join [lrange $parts 0 1] .]
  } elseif { [llength $parts] == 2 } {
    return [lindex $parts 0]
  }
  return ""
}

# Mapped gates of a flattened module lose their names, so a gate counts for
# the unit of the nearest register or macro that it drives. The walk goes back
# from those cells breadth first and not by recursion, because gate chains run
# deeper than Tcl's nesting limit.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
array set gate_unit {}
set queue {}
foreach inst [$block getInsts] {
  set unit [unit_of_name [$inst getName]]
  set master [$inst getMaster]
  if { $unit eq "" && ([$master isSequential] || [$master isBlock]) } {
    set unit "(top)"
  }
  if { $unit ne "" } {
    set gate_unit($inst) $unit
    lappend queue $inst
  }
}
for { set index 0 } { $index < [llength $queue] } { incr index } {
  set inst [lindex $queue $index]
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { ![$iterm isInputSignal] || $net eq "NULL" } {
      continue
    }
    set driver [$net getFirstOutput]
    if { $driver eq "NULL" } {
      continue
    }
    set source [$driver getInst]
    if { ![info exists gate_unit($source)] } {
      set gate_unit($source) $gate_unit($inst)
      lappend queue $source
    }
  }
}

set units {}
foreach inst [$block getInsts] {
  set unit "(top)"
  if { [info exists gate_unit($inst)] } {
    set unit $gate_unit($inst)
  }
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { ![dict exists $units $unit] } {
    dict set units $unit [list 0 0.0 "" 0 0 ""]
  }
  lassign [dict get $units $unit] cells unit_area worst failing endpoints worst_pin
  dict set units $unit [list [expr { $cells + 1 }] [expr { $unit_area + $area }] \
    $worst $failing $endpoints $worst_pin]
}

# Worst slack and failing endpoints per unit
set path_ends [find_timing_paths -path_delay max -group_path_count $endpoint_limit \
  -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]

foreach path_end $path_ends {
  set pin [$path_end pin]
  set unit [unit_of_name [join [lrange [split [get_full_name $pin] /] 0 end-1] /]]
  if { $unit eq "" } {
    set unit "(top)"
  }
  set slack [$path_end slack]
  if { ![dict exists $units $unit] } {
    dict set units $unit [list 0 0.0 "" 0 0 ""]
  }
  lassign [dict get $units $unit] cells unit_area worst failing endpoints worst_pin
  if { $worst eq "" } {
    set worst $slack
    set worst_pin $pin
  }
  if { $slack < 0 } {
    incr failing
  }
  incr endpoints
  dict set units $unit [list $cells $unit_area $worst $failing $endpoints $worst_pin]
}

set failing_total 0
foreach path_end $path_ends {
  if { [$path_end slack] < 0 } {
    incr failing_total
  }
}
# Latest arrival at an output port. A receiving unit is timed with an input
# delay of 800 ps, so a later arrival needs the two units timed together.
# The arrival counts from the clock edge at the launching flop, so the ideal
# tree latency of the constraints is taken out.
set output_arrival "-"
set output_pin ""
set output_ends [find_timing_paths -path_delay max -to [all_outputs] -sort_by_slack]
if { [llength $output_ends] > 0 } {
  set output_end [lindex $output_ends 0]
  set output_arrival [sta::format_time \
    [expr { [[$output_end path] arrival] - [$output_end source_clk_latency] }] 1]
  set output_pin [get_full_name [$output_end pin]]
}

set out [open $report_file w]
puts $out "endpoints [llength $path_ends]"
puts $out "failing $failing_total"
puts $out "output_arrival $output_arrival $output_pin"
puts $out [format "%-36s %8s %12s %12s %8s %10s" unit cells area_um2 worst_ps failing endpoints]
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] cells unit_area worst failing endpoints worst_pin
  set worst_text "-"
  if { $worst ne "" } {
    set worst_text [sta::format_time $worst 1]
  }
  puts $out [format "%-36s %8d %12.1f %12s %8d %10d" $unit $cells $unit_area $worst_text \
    $failing $endpoints]
}
puts $out ""
close $out

# The worst paths overall, then the worst path of every unit
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report_file
foreach unit [lsort [dict keys $units]] {
  lassign [dict get $units $unit] cells unit_area worst failing endpoints worst_pin
  if { $worst_pin eq "" } {
    continue
  }
  set out [open $report_file a]
  puts $out "\nWorst path of $unit"
  close $out
  report_checks -path_delay max -to $worst_pin -fields {fanout} -digits 1 >> $report_file
}

report_worst_slack -max -digits 1
