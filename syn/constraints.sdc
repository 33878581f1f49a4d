# 533 MHz, ASAP7 units are picoseconds
set clk_period 1876
set input_max 500
set input_min 50
set output_max 500
set output_min 50

# Port load: four INVx2 inputs (1.1 fF each at the slow corner) and about 20 um
# of signal wire at the platform's 0.17 fF/um. Port drive: a BUFx4, whose
# slow-corner transition into that load is about 40 ps.
set output_load 8
set input_driver BUFx4_ASAP7_75t_R
set reset_transition 40

create_clock -name clk -period $clk_period [get_ports clk_i]

# Port delays refer to a virtual clock of the same period. Layout aligns it with
# the arrival of clk at the registers, so the ports are timed as against
# neighbours on a tree like this one rather than against an ideal edge.
create_clock -name clk_io -period $clk_period

# Setup keeps 50 ps for jitter and margin. Hold compares two samples of one
# edge, which sees no jitter, so it keeps a 20 ps margin only; with 50 ps every
# register that holds its own value through an enable mux needed hold buffers.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]

set_input_delay -max $input_max -clock clk_io $inputs
set_input_delay -min $input_min -clock clk_io $inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]

set_load $output_load [all_outputs]
set data_inputs [lsearch -inline -all -not -exact $inputs [get_ports rst_ni]]
set_driving_cell -lib_cell $input_driver -pin Y $data_inputs

# rst_ni takes a transition instead of a driving cell. Placement removes the
# synthesized reset buffers, and only the port buffer that it adds then keeps
# a driving cell from being timed into every reset gate of the block.
set_input_transition $reset_transition [get_ports rst_ni]
