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

# Read the port budgets, drive and load from the block's constraints, so they are set in one place
set budgets [dict create]
set channel [open $::env(PORT_TIMING_SDC) r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^set\s+(input_max|input_min|output_max|output_min|input_drive_cell|output_load)\s+(\S+)\s*$} $line -> name value]} {
    dict set budgets $name $value
  }
}
close $channel
foreach name {input_max input_min output_max output_min input_drive_cell output_load} {
  if {![dict exists $budgets $name]} {
    error "port_timing.tcl: $::env(PORT_TIMING_SDC) sets no $name"
  }
}
puts "Port budgets from $::env(PORT_TIMING_SDC): $budgets"

# Refer the port delays to the clock at that register from the tree on, because the ports of a unit
# meet registers of its neighbours on the same tree, not the clock at i_clk. The delays at i_clk are
# removed first, so that only the referred ones count.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports i_clk]]
unset_input_delay -clock core_clk $data_inputs
unset_output_delay -clock core_clk [all_outputs]
set_input_delay -max [dict get $budgets input_max] -clock core_clk -reference_pin $reference $data_inputs
set_input_delay -min [dict get $budgets input_min] -clock core_clk -reference_pin $reference $data_inputs
set_output_delay -max [dict get $budgets output_max] -clock core_clk -reference_pin $reference [all_outputs]
set_output_delay -min [dict get $budgets output_min] -clock core_clk -reference_pin $reference [all_outputs]

# Drive the reset like the data inputs, now that it is timed
set_driving_cell -lib_cell [dict get $budgets input_drive_cell] -pin Y $data_inputs
set_load [dict get $budgets output_load] [all_outputs]
