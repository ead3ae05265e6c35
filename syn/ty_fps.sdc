# Tychy-FPS timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 libraries
set clock_port i_clk
set reset_port i_rst_n
set clock_period 2604

# Port budgets, which syn/port_timing.tcl reads from this file after placement
# A receiving unit assumes its inputs settle 1,302 ps after the edge, half the period.
set input_max 1302
# A driving unit must settle its outputs 1,302 ps before the next edge, so with the 50 ps setup
# uncertainty it has 1,252 ps to its port, and the two halves leave 50 ps for the wires between units.
set output_max 1302
# A receiving unit assumes its inputs change no sooner than 50 ps after the edge.
set input_min 50
# A driving unit must hold its outputs for 50 ps plus the 20 ps hold uncertainty, 20 ps past what the
# receiving unit assumes.
set output_min -50
# Every input is driven by the port buffer that layout puts on a neighbour's output.
set input_drive_cell BUFx2_ASAP7_75t_R
# Every output drives a neighbour's port buffer (0.5 fF) over about 20 um of wire (3.5 fF), as between
# facing pins of adjacent units.
set output_load 4.0

# Core clock
create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Hold is checked on one edge, where period jitter cancels, so it keeps only a margin for skew
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Collect the data inputs
set clock_object [get_ports $clock_port]
set reset_object [get_ports $reset_port]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clock_object]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_object]

# Time every data port, with the reset left untimed until placement buffers it
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# Drive and load the ports
set_driving_cell -lib_cell $input_drive_cell -pin Y $data_inputs
set_load $output_load [all_outputs]
