# Slow-corner timing of the synthesized netlist

source [file dirname [info script]]/sta_load.tcl

report_checks -path_delay max -format full_clock_expanded -digits 1
report_checks -path_delay min -digits 1
report_tns -digits 1
report_wns -digits 1

set setup_slack [expr {[sta::worst_slack_cmd max] * 1e12}]
puts [format "timing: worst setup slack %.1f ps against a 2003 ps clock" $setup_slack]
if {$setup_slack < 0} {
  puts "timing: FAIL"
} else {
  puts "timing: PASS"
}
