# Slow-corner timing of the synthesized netlist

set design $::env(DESIGN)
set results $::env(RESULTS)/results/asap7/$design/base
set libraries $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set project [file normalize [file dirname [info script]]/..]

# Read the slow-corner cells and the RAM macros
foreach library [lsort [glob $libraries/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] {
  read_liberty $library
}
foreach library [lsort [glob $libraries/fakeram7_*.lib $libraries/fakeregfile_*.lib]] {
  read_liberty $library
}
read_verilog $results/1_2_yosys.v
link_design $design
read_sdc $project/syn/pnr/constraint.sdc

# Reset nets have no buffer tree before placement, so time data pins only
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports rst_n]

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
