# Clock and port budgets of every unit and of the whole top. Inputs arrive and outputs are
# captured 20% of the period into the cycle (setup); 44 ps and 0 ps are the hold budgets.
# In layout, syn/pnr_hold.tcl references these delays to the unit's clock tree once it is built.
set clk_period 2222
set input_max [expr {$clk_period * 0.2}]
set input_min 44
set output_max [expr {$clk_period * 0.2}]
set output_min 0

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
