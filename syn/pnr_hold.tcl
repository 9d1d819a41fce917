# Timing repair after the clock tree is built, sourced before CTS and before global route.
#
# Port delays are budgets against the flops of the neighbouring units, which hang off the same
# balanced clock tree as this unit's own. Before the tree exists every clock pin is ideal, so
# the delays of constraints.sdc are taken from the clock edge itself. Once the tree is built,
# they are referenced to the clock pin of this unit's earliest-clocked flop, RAM macros aside
# because a neighbour launches from a flop. An input then launches no earlier than the earliest
# flop here, instead of a whole insertion delay before every capturing flop, and an output is
# captured at the same point. Taking the earliest flop keeps the input hold check and the output
# setup check at their harder side. The budgets themselves do not change.

# The flow clears SDC_FILE after floorplan, so the budgets are read from beside this script.
set ::ila_budget_file [file join [file dirname [file normalize [info script]]] constraints.sdc]

proc ila_reference_port_delays {} {
  # the budgets, read from the one place that sets them
  set budgets [interp create]
  set handle [open $::ila_budget_file r]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^set (clk_period|input_max|input_min|output_max|output_min) } $line]} {
      $budgets eval $line
    }
  }
  close $handle
  foreach name {input_max input_min output_max output_min} {
    set $name [$budgets eval [list set $name]]
  }
  interp delete $budgets

  set reference ""
  set earliest 0.0
  foreach pin [all_registers -clock_pins] {
    if {[get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] is_memory]} {
      continue
    }
    set arrival [get_property $pin arrival_min_rise]
    if {$reference eq "" || $arrival < $earliest} {
      set reference $pin
      set earliest $arrival
    }
  }
  if {$reference eq ""} {
    error "ila_reference_port_delays: the unit has no flop"
  }
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set_input_delay -max $input_max -clock core_clock -reference_pin $reference $inputs
  set_input_delay -min $input_min -clock core_clock -reference_pin $reference $inputs
  set_output_delay -max $output_max -clock core_clock -reference_pin $reference $outputs
  set_output_delay -min $output_min -clock core_clock -reference_pin $reference $outputs
  puts [format "port delays referenced to %s, earliest clock arrival %.1f ps" \
    [get_full_name $reference] $earliest]
}

# Inputs that go straight to a flop can still need a hold buffer or two against the skew of the
# tree, more than the resizer's default of 20% of the cells allows on a small unit with wide
# ports, so the allowance is raised for every timing repair after CTS.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    ila_reference_port_delays
    orfs_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
