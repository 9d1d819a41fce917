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

# Port delays, against the ideal clock edge or, with -reference_pin, against a clock pin. A
# crossing net is valid at its time in syn/port_budgets.tcl, which is the receiving unit's input
# delay, and the driving unit's output delay is the rest of the period, so the two budgets of a
# path add up to the period. A port that the table leaves out, and every input of the block, gets
# the 20% and 80% split of a flop-to-flop path. For hold, an output must not change until 44 ps
# after the edge and an input is taken to change no earlier.
proc ila_port_delays {args} {
  set period [get_property [get_clocks core_clock] period]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set_input_delay -max [expr {$period * 0.2}] -clock core_clock {*}$args $inputs
  set_input_delay -min 44 -clock core_clock {*}$args $inputs
  set_output_delay -max [expr {$period * 0.8}] -clock core_clock {*}$args $outputs
  set_output_delay -min -44 -clock core_clock {*}$args $outputs

  # crossing budgets, left out only while make budgets derives them
  if {$::env(ILA_PORT_BUDGETS) eq ""} {
    return
  }
  source $::env(ILA_PORT_BUDGETS)
  set unit ila_top
  if {[info exists ::env(DESIGN_NICKNAME)]} {
    set unit $::env(DESIGN_NICKNAME)
  }
  if {![dict exists $ila_port_budgets $unit]} {
    error "ila_port_delays: no budgets for $unit in $::env(ILA_PORT_BUDGETS)"
  }
  set budgets [dict get $ila_port_budgets $unit]
  if {[dict exists $budgets input]} {
    dict for {time names} [dict get $budgets input] {
      set ports [get_ports -quiet $names]
      if {[llength $ports] > 0} {
        set_input_delay -max $time -clock core_clock {*}$args $ports
      }
    }
  }
  if {[dict exists $budgets output]} {
    dict for {time names} [dict get $budgets output] {
      set ports [get_ports -quiet $names]
      if {[llength $ports] > 0} {
        set_output_delay -max [expr {$period - $time}] -clock core_clock {*}$args $ports
      }
    }
  }
}
ila_port_delays
