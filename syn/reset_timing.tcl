# Reset timing after placement

# Give the reset the same budget as the data inputs, now that its tree is buffered
set_input_delay -max 900 -clock core_clk [get_ports i_rst_n]
set_input_delay -min 50 -clock core_clk [get_ports i_rst_n]
