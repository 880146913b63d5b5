# CORNER SLACK
set figures [list]
foreach corner $::env(CORNERS) {
  lappend figures "\"setup_$corner\": [format %.1f [worst_slack -max -corner $corner]]"
  lappend figures "\"hold_$corner\": [format %.1f [worst_slack -min -corner $corner]]"
  report_clock_latency -clocks [get_clocks clk] -scenes $corner
  report_checks -path_delay max -scenes $corner -format full_clock_expanded
  report_checks -path_delay min -scenes $corner -format full_clock_expanded
}

# CELLS
# The resizer names its hold buffers hold<n>. Filler, tap and decap cells are not counted, and
# utilization is the area of the counted cells over the core less the macros.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set free_area [expr { double([$core dx]) * [$core dy] / $micron / $micron }]
set cell_area 0.0
set hold_buffers 0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $micron / $micron }]
  if { [$master isBlock] } {
    set free_area [expr { $free_area - $area }]
    continue
  }
  if { [$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]] } {
    continue
  }
  if { [string match "DECAP*" [$master getName]] } {
    continue
  }
  incr cells
  set cell_area [expr { $cell_area + $area }]
  if { [regexp {^hold[0-9]+$} [$inst getName]] } {
    incr hold_buffers
  }
}
lappend figures "\"cells\": $cells"
lappend figures "\"utilization\": [format %.1f [expr { 100.0 * $cell_area / $free_area }]]"
lappend figures "\"hold_buffers\": $hold_buffers"

# ROUTING
# A signal net with two or more terminals and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] ne "SIGNAL" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
lappend figures "\"unrouted_nets\": $unrouted"

set output [open $::env(REPORTS_DIR)/final_checks.json w]
puts $output "\{[join $figures ", "]\}"
close $output
