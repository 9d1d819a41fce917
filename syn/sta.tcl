foreach library $::env(SYNTH_LIBS) {
  read_liberty $library
}
read_verilog $::env(SYNTH_NETLIST)
link_design $::env(SYNTH_TOP)
read_sdc [file join [file dirname [info script]] constraints.sdc]

# cells and macros
set cells [get_cells *]
set macros {}
set black_boxes {}
foreach cell $cells {
  set master [get_property $cell ref_name]
  if {[string match fakeram* $master]} {
    lappend macros $cell
  } elseif {[get_lib_cells -quiet */$master] eq ""} {
    lappend black_boxes $cell
  }
}
puts "cells: [llength $cells]"
puts "RAM macros: [llength $macros]"
puts "black boxes: [llength $black_boxes]"

# Resets are not buffered before placement, so only data pins are timed here.
set endpoints {}
foreach pin [all_registers -edge_triggered -data_pins] {
  if {[get_property $pin lib_pin_name] eq "D"} {
    lappend endpoints $pin
  }
}
foreach macro $macros {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {[get_property $pin lib_pin_name] ne "clk"} {
      lappend endpoints $pin
    }
  }
}
set endpoints [concat $endpoints [all_outputs]]
puts "data endpoints: [llength $endpoints]"

puts "\nworst setup paths at the slow corner"
report_checks -path_delay max -to $endpoints -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1

# worst path of each unit, by instance name
foreach unit $::env(SYNTH_UNITS) {
  set unit_endpoints {}
  foreach pin $endpoints {
    if {[string match "${unit}.*" [get_full_name $pin]] ||
        [string match "${unit}\\\[*" [get_full_name $pin]]} {
      lappend unit_endpoints $pin
    }
  }
  puts "\nunit $unit: [llength $unit_endpoints] data endpoints"
  if {[llength $unit_endpoints] > 0} {
    report_checks -path_delay max -to $unit_endpoints -format full -digits 1
  }
}

puts "\nworst path overall"
report_checks -path_delay max -to $endpoints -format full_clock_expanded -digits 1
report_worst_slack -max -digits 1
