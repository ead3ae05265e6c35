# Tychy-FPS timing constraints

# Times are in ps, the unit of the ASAP7 libraries
set clock_port i_clk
set reset_port i_rst_n
set clock_period 2604
set input_max 900
set input_min 50
set output_max 900
set output_min 50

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
