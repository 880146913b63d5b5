foreach library $::env(LIB_FILES) {
  read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# rst_n reaches every flop through no buffer tree until placement, so only data pins are timed here.
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -group_path_count 2
report_worst_slack -max
report_worst_slack -min
report_tns

set setup_slack [worst_slack -max]
puts "worst setup slack [format %.1f $setup_slack] ps"
if { $setup_slack < 0 } {
  puts "FAIL negative setup slack"
  exit 1
}
puts "setup met at [format %.1f [expr { 1e6 / [get_property [get_clocks clk] period] }]] MHz"
exit 0
