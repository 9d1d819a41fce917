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
