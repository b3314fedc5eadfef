# Setup timing of the listed unit paths through the linked unit netlists.
# Slow corner, ideal clock, no wires, as in synth_timing.tcl.

source $::env(SCRIPTS_DIR)/util.tcl

set joint $::env(DR_JOINT_DIR)
set report_file $joint/joint_timing.txt
set endpoint_limit 1000000
file delete -force $report_file

# Libraries, netlists and constraints as load_design reads them for a unit
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
set netlists [open $joint/netlists.txt]
foreach netlist [split [string trim [read $netlists]] "\n"] {
  if { ![file exists $netlist] } {
    error "joint: missing netlist $netlist"
  }
  read_verilog $netlist
}
close $netlists
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
# Only the listed data paths are timed here, and the reset tree is not
# buffered in a synthesized netlist. The layout runs time the reset release.
set sta_recovery_removal_checks_enabled 0

# Leaf pins of the given top nets that sit inside one instance, the loads
# for the input of a listed path and the drivers for its output
proc unit_pins { nets instance role } {
  set pins {}
  foreach name $nets {
    set net [get_nets -quiet $name]
    if { $net eq "" } {
      error "joint: no net $name"
    }
    foreach pin [get_pins -quiet -of_objects $net] {
      if { ![string match "$instance/*" [get_full_name $pin]] } {
        continue
      }
      set direction [get_property $pin direction]
      if { ($role eq "load" && $direction eq "input")
           || ($role eq "driver" && $direction eq "output") } {
        lappend pins $pin
      }
    }
  }
  if { [llength $pins] == 0 } {
    error "joint: no $role pin of $instance on $nets"
  }
  return $pins
}

# Start and end are judged against the pins of the registers
array set register_pin {}
foreach pin [concat [all_registers -clock_pins] [all_registers -output_pins] \
  [all_registers -data_pins]] {
  set register_pin([get_full_name $pin]) 1
}

proc pin_kind { pin } {
  global register_pin
  if { [sta::Pin_is_top_level_port $pin] } {
    return port
  }
  if { [info exists register_pin([get_full_name $pin])] } {
    return flop
  }
  return other
}

# Latest arrival at any of the pins from any start, and that start
proc latest_arrival { pins } {
  set latest ""
  set from ""
  foreach pin $pins {
    foreach vertex [$pin vertices] {
      set path [sta::vertex_worst_arrival_path $vertex max]
      if { $path eq "NULL" } {
        continue
      }
      set arrival [$path arrival]
      if { $latest eq "" || $arrival > $latest } {
        set latest $arrival
        set from [get_full_name [[$path start_path] pin]]
      }
    }
  }
  if { $latest eq "" } {
    error "joint: no arrival at [get_full_name [lindex $pins 0]]"
  }
  return [list $latest $from]
}

set chains {}
set table [open $joint/chains.tsv]
foreach line [split [string trim [read $table]] "\n"] {
  set fields [split $line "\t"]
  if { [llength $fields] != 7 } {
    error "joint: cannot parse chains line '$line'"
  }
  lappend chains $fields
}
close $table

set results {}
set reports {}
foreach chain $chains {
  lassign $chain number unit source sink instance source_nets sink_nets
  set through_source [unit_pins $source_nets $instance load]
  set through_sink [unit_pins $sink_nets $instance driver]
  set path_ends [find_timing_paths -path_delay max -through $through_source \
    -through $through_sink -group_path_count $endpoint_limit -endpoint_path_count 1 \
    -unique_paths_to_endpoint -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    error "joint: no path through $instance $source and $sink"
  }
  set path_end [lindex $path_ends 0]

  # The worst path into each unit that loads the output
  set receivers {}
  foreach pin [get_pins -of_objects [get_nets $sink_nets]] {
    set receiver [lindex [split [get_full_name $pin] /] 0]
    if { $receiver ne $instance && [get_property $pin direction] eq "input"
         && [lsearch -exact $receivers $receiver] < 0 } {
      lappend receivers $receiver
    }
  }
  foreach receiver [lsort $receivers] {
    set found 0
    foreach receiver_end $path_ends {
      set receiver_pin [get_property $receiver_end endpoint]
      if { [string match "$receiver/*" [get_full_name $receiver_pin]] } {
        lappend results [format "into %d %s slack %s start %s %s end %s %s" $number $receiver \
          [sta::format_time [$receiver_end slack] 1] \
          [get_full_name [get_property $receiver_end startpoint]] \
          [pin_kind [get_property $receiver_end startpoint]] \
          [get_full_name $receiver_pin] [pin_kind $receiver_pin]]
        set found 1
        break
      }
    }
    if { !$found } {
      error "joint: no path of chain $number ends in $receiver"
    }
  }
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set end_kind [pin_kind $end]
  if { $end_kind eq "flop" && (![$path_end is_check] || [$path_end is_output_delay]) } {
    set end_kind other
  }

  # Arrivals count from the clock edge at the launching flop, without the
  # ideal tree latency of the constraints
  set latency [$path_end source_clk_latency]
  set port_arrival ""
  foreach point [get_property $path_end points] {
    if { [lsearch -exact $through_sink [get_property $point pin]] >= 0 } {
      # Point properties are in user units (ps), path end times in seconds
      set port_arrival [expr { [get_property $point arrival] - [sta::format_time $latency 3] }]
    }
  }
  if { $port_arrival eq "" } {
    error "joint: path of chain $number does not pass $instance $sink"
  }
  lassign [latest_arrival $through_sink] latest latest_start
  lappend results [format "chain %d %s %s %s %s slack %s arrival %s required %s port %s start %s %s end %s %s latest %s from %s" \
    $number $unit $source $sink $instance [sta::format_time [$path_end slack] 1] \
    [sta::format_time [expr { [[$path_end path] arrival] - $latency }] 1] \
    [sta::format_time [expr { [$path_end data_required_time] - $latency }] 1] \
    [format %.1f $port_arrival] [get_full_name $start] [pin_kind $start] \
    [get_full_name $end] $end_kind [sta::format_time [expr { $latest - $latency }] 1] \
    $latest_start]
  lappend reports [list $number $unit $source $sink $through_source $through_sink]
}

set out [open $report_file w]
puts $out "chains [llength $chains]"
foreach result $results {
  puts $out $result
}
puts $out ""
close $out
foreach item $reports {
  lassign $item number unit source sink through_source through_sink
  set out [open $report_file a]
  puts $out "Chain $number $unit $source -> $sink"
  close $out
  report_checks -path_delay max -through $through_source -through $through_sink \
    -fields {fanout cap slew} -digits 1 >> $report_file
}
