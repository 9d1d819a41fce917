# Clock and port budgets of every unit and of the whole top.
#
# A unit's outputs leave its flops with little logic after them, so a path between two units
# gives 20% of the period to the driving unit and 80% to the receiving one. An input may change
# until 444.4 ps after the clock edge (input_max) and an output must be valid 1,777.6 ps before
# the next edge (output_max), so the two budgets of one path add up to the period. For hold, an
# output must not change until 44 ps after the edge (output_min -44) and an input is taken to
# change no earlier than that (input_min 44). The TCAM hit vector is the one input launched by
# a macro rather than by a neighbour's flop, so it gets the macro's 550 ps clock-to-hit and 50 ps
# of wire. syn/pnr_hold.tcl sets the same budgets again against the clock tree after CTS.
set clk_period 2222
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Setup keeps 100 ps for jitter and for the skew between the clock trees of two units, which
# are laid out apart. Hold keeps the 20 ps of that skew alone, because jitter does not separate
# the launch and capture edges of a hold check.
set_clock_uncertainty -setup 100 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Every input is driven by a flop or a buffer of the neighbouring unit, taken as a BUFx2.
# An output drives the buffer input of the next unit and about 25 um of wire at the flow's
# 0.17 fF/um, 5 fF in all. The search key drives the key pins of all eight TCAM banks
# (2 fF each in the macro's timing abstract) and a run of about 200 um along them, 50 fF.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 5 [all_outputs]
set_load 50 [get_ports -quiet search_key_o*]

# port delays, against the ideal clock edge or, with -reference_pin, against a clock pin
proc ila_port_delays {args} {
  set period [get_property [get_clocks core_clock] period]
  set input_max [expr {$period * 0.2}]
  set input_min 44
  set output_max [expr {$period * 0.8}]
  set output_min -44
  set hits_input_max 600

  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set_input_delay -max $input_max -clock core_clock {*}$args $inputs
  set_input_delay -min $input_min -clock core_clock {*}$args $inputs
  set_output_delay -max $output_max -clock core_clock {*}$args $outputs
  set_output_delay -min $output_min -clock core_clock {*}$args $outputs
  set hits [get_ports -quiet hits_i*]
  if {[llength $hits] > 0} {
    set_input_delay -max $hits_input_max -clock core_clock {*}$args $hits
  }
}
ila_port_delays
