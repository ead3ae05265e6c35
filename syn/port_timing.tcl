# Port timing after placement

# Find the register clock pin nearest the core centre, leaving out macros
set block [ord::get_db_block]
set core [$block getCoreArea]
set center_x [expr {([$core xMin] + [$core xMax]) / 2}]
set center_y [expr {([$core yMin] + [$core yMax]) / 2}]
set reference ""
set reference_distance 0
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match */CLK [get_full_name $pin]]} {
    continue
  }
  set location [[$block findInst [get_full_name [get_cells -of_objects $pin]]] getLocation]
  set distance [expr {abs([lindex $location 0] - $center_x) + abs([lindex $location 1] - $center_y)}]
  if {$reference eq "" || $distance < $reference_distance} {
    set reference $pin
    set reference_distance $distance
  }
}
if {$reference eq ""} {
  error "port_timing.tcl: no register clock pin to refer the ports to"
}
puts "Port delays refer to [get_full_name $reference]"

# Refer the port delays to the clock at that register from the tree on, because the ports of a unit
# meet registers of its neighbours on the same tree, not the clock at i_clk
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max 900 -clock core_clk -reference_pin $reference $data_inputs
set_input_delay -min 50 -clock core_clk -reference_pin $reference $data_inputs
set_output_delay -max 900 -clock core_clk -reference_pin $reference [all_outputs]
set_output_delay -min 50 -clock core_clk -reference_pin $reference [all_outputs]
