foreach library $::env(LIB_FILES) {
  read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 2
report_worst_slack -max
report_worst_slack -min
report_tns

# INPUT TO OUTPUT
# A path from an input straight to an output has no budget under the port contract.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set through_paths [find_timing_paths -from $inputs -to [all_outputs] -path_delay max \
  -group_path_count 1000 -endpoint_path_count 1]
puts "input-to-output paths: [llength $through_paths] endpoints"
foreach path [lrange $through_paths 0 9] {
  puts [format "input-to-output path %s to %s slack %.1f ps" \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] \
    [get_property $path slack]]
}
if { [llength $through_paths] > 0 } {
  report_checks -from $inputs -to [all_outputs] -path_delay max -format full_clock_expanded
}

# RESULT
set setup_slack [worst_slack -max]
set hold_slack [worst_slack -min]
puts "worst hold slack [format %.1f $hold_slack] ps with ideal clocks"
puts "worst setup slack [format %.1f $setup_slack] ps"
if { $setup_slack < 0 } {
  puts "FAIL negative setup slack"
  exit 1
}
puts "setup met at [format %.1f [expr { 1e6 / [get_property [get_clocks clk] period] }]] MHz"
exit 0
