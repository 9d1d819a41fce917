set clk_period 2222
create_clock -name core_clock -period $clk_period [get_ports clk_i]

# Setup keeps 100 ps for jitter and for the skew between the clock trees of two units, which
# are laid out apart. Hold keeps the 20 ps of that skew alone, because jitter does not separate
# the launch and capture edges of a hold check.
set_clock_uncertainty -setup 100 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Every input is taken as driven by a BUFx2 and every output as driving 5 fF, a buffer input
# and about 25 um of wire at the flow's 0.17 fF/um. The links unit, the write stage and the
# string buffer have no port buffers, so their inputs load their own gates and their outputs
# are driven by their last gate. The search key drives the key pins of all eight TCAM banks
# (2 fF each in the macro's timing abstract) and a run of about 200 um along them, 50 fF.
# The search valid runs along the same banks to their enable gates and gets the same load.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 5 [all_outputs]
set search_ports [get_ports -quiet {search_key_o* search_valid_o}]
if {[info exists ::env(DESIGN_NICKNAME)] && $::env(DESIGN_NICKNAME) eq "ila_key_builder"
    && [llength $search_ports] != 321} {
  error "constraints: the key builder has [llength $search_ports] search ports, not 321"
}
set_load 50 $search_ports

# an input is valid at its time, and an output must be valid at its time at the receiver
proc ila_port_budget {direction time ports extra} {
  set period [get_property [get_clocks core_clock] period]
  if {$direction eq "input"} {
    set_input_delay -max $time -clock core_clock {*}$extra $ports
  } else {
    set_output_delay -max [expr {$period - $time}] -clock core_clock {*}$extra $ports
  }
}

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

  # A unit laid out at a reduced size can have narrower buses than the full top, whose bits the
  # table names, so a bit of the same index can be another field. Such an input bus takes the
  # latest arrival of all its bits at full size. An output bit takes the earliest time of the
  # full-size bits at the same fraction of the bus, which keeps the fields of a bus of repeated
  # entries, such as the eight banks of a write pattern, in line.
  set reduced [expr {[info exists ::env(ILA_LAYOUT_REDUCED)] && $::env(ILA_LAYOUT_REDUCED)}]
  foreach direction {input output} {
    if {![dict exists $budgets $direction]} {
      continue
    }
    set times [dict create]
    dict for {time names} [dict get $budgets $direction] {
      foreach name $names {
        set bus $name
        regsub {\[[0-9]+\]$} $name {} bus
        dict lappend times $bus $name $time
      }
    }
    set unit_bits [dict create]
    foreach port [expr {$direction eq "input" ? $inputs : $outputs}] {
      set name [get_full_name $port]
      regsub {\[[0-9]+\]$} $name {} bus
      dict lappend unit_bits $bus $port
    }
    dict for {bus entries} $times {
      set bits {}
      if {[dict exists $unit_bits $bus]} {
        set bits [dict get $unit_bits $bus]
      }
      if {[llength $bits] == 0} {
        error "ila_port_delays: $unit has no port $bus of the budget table"
      }
      if {!$reduced || [llength $bits] == [llength $entries] / 2} {
        foreach {name time} $entries {
          set port [get_ports -quiet $name]
          if {[llength $port] == 0} {
            error "ila_port_delays: $unit has no port $name of the budget table"
          }
          ila_port_budget $direction $time $port $args
        }
      } elseif {$direction eq "input"} {
        set latest [lindex $entries 1]
        foreach {name time} $entries {
          if {$time > $latest} {
            set latest $time
          }
        }
        puts "ila_port_delays: input $bus has [llength $bits] bits against\
          [expr {[llength $entries] / 2}] in the table and takes $latest ps"
        ila_port_budget input $latest $bits $args
      } else {
        set full [dict create]
        set full_width 0
        foreach {name time} $entries {
          regexp {\[([0-9]+)\]$} $name -> index
          dict set full $index $time
          set full_width [expr {max($full_width, $index + 1)}]
        }
        set width 0
        foreach port $bits {
          regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
          set width [expr {max($width, $index + 1)}]
        }
        foreach port $bits {
          regexp {\[([0-9]+)\]$} [get_full_name $port] -> index
          set first [expr {$index * $full_width / $width}]
          set last [expr {max($first, ($index + 1) * $full_width / $width - 1)}]
          set earliest ""
          for {set full_index $first} {$full_index <= $last} {incr full_index} {
            if {[dict exists $full $full_index]} {
              set time [dict get $full $full_index]
              if {$earliest eq "" || $time < $earliest} {
                set earliest $time
              }
            }
          }
          if {$earliest ne ""} {
            ila_port_budget output $earliest $port $args
          }
        }
        puts "ila_port_delays: output $bus has $width bits against $full_width in the table\
          and takes the earliest time of each bit's share"
      }
    }
  }
}
ila_port_delays
