# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk_i]

# Port delays refer to a virtual clock of the same period, which layout can
# align with the arrival of clk at the registers.
create_clock -name clk_io -period $clk_period

# Hold compares two samples of one edge and sees no jitter, so it keeps the
# smaller margin.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_max -clock clk_io $inputs
set_input_delay -min $input_min -clock clk_io $inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]
