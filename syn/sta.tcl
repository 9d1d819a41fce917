foreach library $::env(SYNTH_LIBS) {
  read_liberty $library
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(SYNTH_TOP)
read_sdc [file join [file dirname [info script]] constraints.sdc]

# The synchronized reset reaches about 50,000 pins and gets its buffer tree only in placement.
# Before placement its driving gate is given the delay of a five-level tree of 50 ps stages and
# the output slew of one stage, instead of one small gate driving the whole net.
set reset_tree_delay 250
set reset_tree_slew 40
foreach driver [get_pins -quiet -of_objects [get_nets -quiet rst_n] -filter "direction == output"] {
  set cell [get_cells -of_objects $driver]
  foreach input [get_pins -of_objects $cell -filter "direction == input"] {
    set_assigned_delay -cell -from $input -to $driver $reset_tree_delay
  }
  set_assigned_transition $reset_tree_slew $driver
  puts "reset tree modelled at [get_full_name $driver]: $reset_tree_delay ps, slew $reset_tree_slew ps"
}

# leaf cells, RAM and TCAM macros
set cells {}
set macros {}
set tcams {}
set black_boxes {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  lappend cells $cell
  set master [get_property $cell ref_name]
  if {[string match fakeram* $master]} {
    lappend macros $cell
  } elseif {$master eq "ila_tcam_macro"} {
    lappend tcams $cell
  } elseif {[get_lib_cells -quiet */$master] eq ""} {
    lappend black_boxes $cell
  }
}
puts "cells: [llength $cells]"
puts "RAM macros: [llength $macros]"
puts "TCAM macros: [llength $tcams]"
puts "black boxes: [llength $black_boxes]"

# Resets are not buffered before placement, so only data pins are timed here.
set endpoints {}
foreach pin [all_registers -edge_triggered -data_pins] {
  if {[get_property $pin lib_pin_name] eq "D"} {
    lappend endpoints $pin
  }
}
set macro_pins {}
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {[get_property $pin lib_pin_name] ne "clk"} {
      lappend macro_pins $pin
    }
  }
}
set tcam_inputs {}
set tcam_hits {}
foreach tcam $tcams {
  foreach pin [get_pins -of_objects $tcam] {
    set name [get_property $pin lib_pin_name]
    if {[string match hit_o* $name]} {
      lappend tcam_hits $pin
    } elseif {$name ne "clk_i"} {
      lappend tcam_inputs $pin
    }
  }
}
set endpoints [concat $endpoints $macro_pins $tcam_inputs [all_outputs]]
puts "data endpoints: [llength $endpoints], of them [llength $tcam_inputs] TCAM inputs"

puts "\nworst setup paths at the slow corner"
report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1

# worst path of each unit, by instance name in a flat or a hierarchical netlist
foreach unit $::env(SYNTH_UNITS) {
  set unit_endpoints {}
  foreach pin $endpoints {
    set name [get_full_name $pin]
    if {[string match "${unit}/*" $name] || [string match "${unit}.*" $name] ||
        [string match "${unit}\\\[*" $name]} {
      lappend unit_endpoints $pin
    }
  }
  puts "\nunit $unit: [llength $unit_endpoints] data endpoints"
  if {[llength $unit_endpoints] > 0} {
    report_checks -path_delay max -to $unit_endpoints -format full -digits 1
  }
}

if {[llength $tcams] > 0} {
  puts "\nworst path into a TCAM search or write pin"
  report_checks -path_delay max -to $tcam_inputs -format full -digits 1
  puts "\nworst path from a TCAM hit vector"
  report_checks -path_delay max -through $tcam_hits -to $endpoints -format full -digits 1
  puts "\nshortest path into a TCAM pin, ideal clock"
  report_checks -path_delay min -to $tcam_inputs -format full -digits 1
}

set reset_nets [get_nets -quiet rst_n]
if {$reset_nets ne ""} {
  puts "\nworst path through the synchronized reset into a data pin"
  report_checks -path_delay max -through $reset_nets -to $endpoints -format full -digits 1
}

puts "\nworst path overall"
report_checks -path_delay max -to $endpoints -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
