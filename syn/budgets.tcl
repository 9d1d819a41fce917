# Every net that crosses between units, to or from the glue of the top, a TCAM bank or an output
# of the block gets 200 ps on top of its synthesized delay. That is the 100 ps of setup
# uncertainty that each side's run holds back and 100 ps for the wires and buffers of layout.
# The latest arrival of a crossing net at its loads is then the budget of both units, so a unit
# that passes a signal through keeps 200 ps beyond its own delay.
set crossing_delay 200

foreach library $::env(BUDGET_LIBS) {
  read_liberty $library
}
read_verilog $::env(BUDGET_NETLIST)
link_design ila_top
set ::env(ILA_PORT_BUDGETS) ""
read_sdc [file join [file dirname [file normalize [info script]]] constraints.sdc]
set period [get_property [get_clocks core_clock] period]

# The synchronized reset is buffered only in placement. Its driver is given the delay of a
# five-level tree of 50 ps stages, as in syn/sta.tcl, which stands in for its crossing, and every
# reset port takes the time at which it arrives.
set reset_net [get_nets -quiet rst_n]
if {$reset_net eq ""} {
  error "budgets: no reset net rst_n"
}
set reset_drivers [sta::net_driver_pins $reset_net]
foreach driver $reset_drivers {
  set cell [get_cells -of_objects $driver]
  foreach input [get_pins -of_objects $cell -filter "direction == input"] {
    catch {set_assigned_delay -cell -from $input -to $driver 250}
  }
  set_assigned_transition 40 $driver
}

# unit of make pnr and its instance in the top
set units {}
foreach pair $::env(BUDGET_UNITS) {
  lassign [split $pair =] unit instance
  if {[get_cells -quiet $instance] eq ""} {
    # a parent that synthesis kept as a module is a level of hierarchy, not part of the name
    set instance [string map {. /} $instance]
  }
  if {[get_cells -quiet $instance] eq ""} {
    error "budgets: no instance $instance of $unit in the netlist"
  }
  lappend units $unit $instance
}

proc region_of {pin} {
  set name [get_full_name $pin]
  foreach {unit instance} $::units {
    if {[string first "$instance/" $name] == 0} {
      return $unit
    }
  }
  if {[string match {g_bank\[*\].u_tcam_bank*} $name]} {
    return tcam
  }
  return glue
}

proc leaf_pins {net} {
  set pins {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {![get_property $pin is_hierarchical]} {
      lappend pins $pin
    }
  }
  $iterator finish
  return $pins
}

# an output of the block takes the arrival at its driver, as the wires are ideal
proc port_arrival {port} {
  set time ""
  foreach driver [sta::net_driver_pins [get_nets [get_full_name $port]]] {
    set value [arrival $driver]
    if {$value ne "" && ($time eq "" || $value > $time)} {
      set time $value
    }
  }
  return $time
}

# the later edge, or nothing for a constant
proc arrival {pin} {
  set rise [get_property $pin arrival_max_rise]
  set fall [get_property $pin arrival_max_fall]
  set time [expr {max($rise, $fall)}]
  if {$time < -1e9 || $time > 1e9} {
    return ""
  }
  return $time
}

# crossings: every net on a unit port or a TCAM pin, annotated from its driver to the loads
# that lie in another region
set boundary {}
foreach {unit instance} $units {
  foreach port [get_pins $instance/*] {
    if {[get_property $port lib_pin_name] eq "clk_i"} {
      continue
    }
    lappend boundary $unit $port
  }
}
set crossing_nets {}
foreach {unit port} $boundary {
  dict set crossing_nets [get_full_name [get_nets -of_objects $port]] 1
}
foreach tcam_pin [get_pins -quiet {g_bank[*].u_tcam_bank.u_macro/*}] {
  if {[get_property $tcam_pin lib_pin_name] ne "clk_i"} {
    dict set crossing_nets [get_full_name [get_nets -of_objects $tcam_pin]] 1
  }
}
set annotated 0
set failures {}
set net_loads {}
set reset_names {}
foreach name [dict keys $crossing_nets] {
  set net [get_nets $name]
  set drivers [sta::net_driver_pins $net]
  if {[lindex $drivers 0] in $reset_drivers} {
    dict set reset_names $name 1
    continue
  }
  set loads {}
  foreach pin [leaf_pins $net] {
    if {$pin ni $drivers && [get_property $pin direction] ne "output"} {
      lappend loads $pin
    }
  }
  set outputs [get_ports -quiet -of_objects $net -filter "direction == output"]
  dict set net_loads $name [list $loads $outputs]
  foreach driver $drivers {
    set from [region_of $driver]
    foreach load $loads {
      if {[region_of $load] ne $from} {
        if {[catch {set_assigned_delay -net -from $driver -to $load $crossing_delay} message]} {
          lappend failures "[get_full_name $driver] -> [get_full_name $load]: $message"
        } else {
          incr annotated
        }
      }
    }
  }
}
puts "crossing nets: [dict size $crossing_nets], annotated arcs: $annotated"
if {[llength $failures] > 0} {
  puts "arcs that could not be annotated: [llength $failures]"
  foreach failure [lrange $failures 0 19] {
    puts "  $failure"
  }
  exit 1
}

# a crossing's time: the latest arrival at its loads in another region, or at an output
# A constant crossing, which only a tie cell drives, is taken to settle by the hold budget.
proc crossing_time {net_name unit inside} {
  if {[dict exists $::reset_names $net_name]} {
    return [arrival [lindex $::reset_drivers 0]]
  }
  lassign [dict get $::net_loads $net_name] loads outputs
  set time ""
  set reached 0
  foreach load $loads {
    set here [expr {[region_of $load] eq $unit}]
    if {$here == $inside} {
      set reached 1
      set value [arrival $load]
      if {$value ne "" && ($time eq "" || $value > $time)} {
        set time $value
      }
    }
  }
  if {!$inside} {
    foreach output $outputs {
      set reached 1
      set value [port_arrival $output]
      if {$value eq ""} {
        continue
      }
      set value [expr {$value + $::crossing_delay}]
      if {$time eq "" || $value > $time} {
        set time $value
      }
    }
  }
  if {$time eq "" && $reached} {
    set time 44.0
  }
  return $time
}

# the table: per unit and direction, the ports of each budget time
set table {}
foreach {unit port} $boundary {
  set instance [dict get $units $unit]
  set port_name [string range [get_full_name $port] [string length "$instance/"] end]
  set net_name [get_full_name [get_nets -of_objects $port]]
  set direction [get_property $port direction]
  set time [crossing_time $net_name $unit [expr {$direction eq "input"}]]
  if {$time ne ""} {
    dict lappend table [list $unit $direction [format %.1f $time]] $port_name
  }
}
foreach output [get_ports -quiet * -filter "direction == output"] {
  set time [port_arrival $output]
  if {$time eq ""} {
    continue
  }
  set time [expr {$time + $crossing_delay}]
  dict lappend table [list ila_top output [format %.1f $time]] [get_full_name $output]
}

set handle [open $::env(BUDGET_OUT) w]
puts $handle "# Generated by syn/budgets.tcl from the netlist of make synth (make budgets). Do not edit."
puts $handle "# Time in ps after the clock edge at which each crossing net is valid at the unit's port."
puts $handle "set ila_port_budgets \[dict create\]"
foreach unit [lsort -unique [lmap key [dict keys $table] {lindex $key 0}]] {
  foreach direction {input output} {
    set times [lsort -real -unique [lmap key [dict keys $table] {
      expr {[lindex $key 0] eq $unit && [lindex $key 1] eq $direction ? [lindex $key 2] : [continue]}
    }]]
    if {[llength $times] == 0} {
      continue
    }
    puts $handle "dict set ila_port_budgets $unit $direction \{"
    foreach time $times {
      set ports [lsort -dictionary [dict get $table [list $unit $direction $time]]]
      puts $handle "  $time \{$ports\}"
    }
    puts $handle "\}"
  }
}
close $handle

# data endpoints that the allowances leave short of time (the reset is buffered only in placement)
set endpoints [all_registers -data_pins]
set short [find_timing_paths -path_delay max -group_path_count 1000 -endpoint_path_count 1 \
  -slack_max 0 -to $endpoints]
puts "endpoints short of time with the crossing allowances: [llength $short]"
if {[llength $short] > 0} {
  report_checks -path_delay max -to $endpoints -group_path_count 60 -endpoint_path_count 1 \
    -slack_max 0 -format end -digits 1
  exit 1
}
