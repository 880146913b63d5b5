set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr { double([$core xMin]) / $micron }]
set core_ly [expr { double([$core yMin]) / $micron }]
set core_ux [expr { double([$core xMax]) / $micron }]
set core_uy [expr { double([$core yMax]) / $micron }]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Locations snap to the placement site (0.054 um) and the row height (0.27 um).
proc snap { value origin step } {
  return [format %.3f [expr { $origin + floor(($value - $origin) / $step) * $step }]]
}

proc macro_size { inst micron } {
  set master [$inst getMaster]
  return [list [expr { double([$master getWidth]) / $micron }] \
    [expr { double([$master getHeight]) / $micron }]]
}

# MACROS
set buffer_macros [list]
set link_macros [list]
foreach inst [$block getInsts] {
  switch -- [[$inst getMaster] getName] {
    fakeram7_2048x39 { lappend buffer_macros $inst }
    fakeram7_256x32 { lappend link_macros $inst }
  }
}
if { [llength $buffer_macros] != 2 || [llength $link_macros] != 2 } {
  error "queue floorplan expects two fakeram7_2048x39 and two fakeram7_256x32 macros"
}
set buffer_macros [lsort -command { apply {{a b} { string compare [$a getName] [$b getName] }} } \
  $buffer_macros]
set link_macros [lsort -command { apply {{a b} { string compare [$a getName] [$b getName] }} } \
  $link_macros]

# BUFFER MACROS
# A fakeram7 macro has all its pins on one long edge, so each buffer macro stands at a side of the
# core with that edge facing inward.
lassign [macro_size [lindex $buffer_macros 0] $micron] width height
set y [snap [expr { ($core_ly + $core_uy - $height) / 2 }] $core_ly 0.27]
set x_left [snap [expr { $core_lx + $halo_x }] $core_lx 0.054]
set x_right [snap [expr { $core_ux - $halo_x - $width }] $core_lx 0.054]
place_macro -macro_name [[lindex $buffer_macros 0] getName] -location [list $x_left $y] -orientation MY
place_macro -macro_name [[lindex $buffer_macros 1] getName] -location [list $x_right $y] -orientation R0

# LINK MACROS
# Back to back in the middle, pins facing the buffer macros.
lassign [macro_size [lindex $link_macros 0] $micron] width height
set center [expr { ($core_lx + $core_ux) / 2 }]
set y [snap [expr { ($core_ly + $core_uy - $height) / 2 }] $core_ly 0.27]
set x_left [snap [expr { $center - $halo_x - $width }] $core_lx 0.054]
set x_right [snap [expr { $center + $halo_x }] $core_lx 0.054]
place_macro -macro_name [[lindex $link_macros 0] getName] -location [list $x_left $y] -orientation R0
place_macro -macro_name [[lindex $link_macros 1] getName] -location [list $x_right $y] -orientation MY
