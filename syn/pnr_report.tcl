# Area, timing at both corners and power of a finished layout
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  set parasitics "extracted"
} else {
  estimate_parasitics -placement
  set parasitics "estimated from placement"
}

set out [open $::env(REPORTS_DIR)/pnr_summary.txt w]
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
set design_area [expr { [rsz::design_area] * 1e12 }]
puts $out "parasitics $parasitics"
puts $out [format "clock_period_ps %.2f" [get_property [get_clocks clk] period]]
puts $out [format "core_area_um2 %.1f" $core_area]
puts $out [format "design_area_um2 %.1f" $design_area]
puts $out [format "utilization_percent %.1f" [expr { 100.0 * $design_area / $core_area }]]

# Macros, placed ones inside the core
set macros 0
set placed 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  incr macros
  set box [$inst getBBox]
  if { [$inst isPlaced] && [$box xMin] >= [$core xMin] && [$box yMin] >= [$core yMin]
    && [$box xMax] <= [$core xMax] && [$box yMax] <= [$core yMax] } {
    incr placed
  }
}
puts $out "macros $macros placed $placed"

# Slack in ps, power with the default activity of the inputs
foreach name {WC BC} {
  set scene [sta::find_scene $name]
  foreach {check min_max} {setup max hold min} {
    puts $out [format "%s %s wns_ps %.1f tns_ps %.1f" $name $check \
      [expr { [sta::worst_slack_scene $scene $min_max] * 1e12 }] \
      [expr { [sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12 }]]
  }
  # Reset release: recovery and removal of every flop that rst_n clears
  foreach {check min_max} {recovery max removal min} {
    set ends [find_timing_paths -path_group asynchronous -path_delay $min_max -scenes $name \
      -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint \
      -sort_by_slack]
    set worst ""
    set negative 0.0
    foreach path_end $ends {
      set slack [$path_end slack]
      if { $worst eq "" || $slack < $worst } {
        set worst $slack
      }
      if { $slack < 0 } {
        set negative [expr { $negative + $slack }]
      }
    }
    if { $worst eq "" } {
      puts $out [format "%s %s endpoints 0" $name $check]
    } else {
      puts $out [format "%s %s wns_ps %.1f tns_ps %.1f endpoints %d" $name $check \
        [expr { $worst * 1e12 }] [expr { $negative * 1e12 }] [llength $ends]]
    }
  }
  sta::redirect_string_begin
  report_power -scene $name -digits 6
  set power [sta::redirect_string_end]
  foreach line [split $power "\n"] {
    if { [lindex $line 0] eq "Total" && [string is double -strict [lindex $line 4]] } {
      puts $out [format "%s power_mw %.3f" $name [expr { [lindex $line 4] * 1e3 }]]
    }
  }
}
close $out
