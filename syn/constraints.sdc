# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
