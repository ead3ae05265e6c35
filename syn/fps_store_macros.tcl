# Tychy-FPS store macro arrangement

# Collect the bank macros in bank order
set block [ord::get_db_block]
set banks {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> bank]} {
    error "fps_store_macros.tcl: macro [$inst getName] belongs to no bank"
  }
  lappend banks [list $bank $inst]
}
set banks [lsort -integer -index 0 $banks]
set columns 8
set rows 4
if {[llength $banks] != $columns * $rows} {
  error "fps_store_macros.tcl: [llength $banks] bank macros, expected [expr {$columns * $rows}]"
}

# Measure the core and one macro in microns
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set master [[lindex $banks 0 1] getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# Place the macros in pairs of columns that face each other across a channel. The pins lie on the
# left edge of the macro, so the left column of each pair is mirrored to bring its pins to the
# channel, and the backs of neighbouring pairs meet with only the edge gap between them.
set pair_width [expr {$core_width / ($columns / 2)}]
set edge_gap 4.0
set row_pitch [expr {$core_height / $rows}]
set row_gap [expr {($row_pitch - $macro_height) / 2}]
for {set index 0} {$index < [llength $banks]} {incr index} {
  set inst [lindex $banks $index 1]
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set pair_left [expr {$core_left + ($column / 2) * $pair_width}]
  if {$column % 2 == 0} {
    set x [expr {$pair_left + $edge_gap}]
    set orientation MY
  } else {
    set x [expr {$pair_left + $pair_width - $edge_gap - $macro_width}]
    set orientation R0
  }
  set y [expr {$core_bottom + $row * $row_pitch + $row_gap}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  $inst setPlacementStatus FIRM
}
puts "fps_store_macros.tcl: placed [llength $banks] bank macros in $columns columns of $rows"
