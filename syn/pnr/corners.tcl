# Routed slack at each corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Use the extracted parasitics of the finish step
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "corners: parasitics from 6_final.spef"
} else {
  estimate_parasitics -global_routing
  puts "corners: parasitics estimated from global routing, no 6_final.spef"
}
set_propagated_clock [all_clocks]

# Report the worst paths and slacks of each corner
foreach corner $::env(CORNERS) {
  puts "corners: $corner worst setup paths"
  report_checks -corner $corner -path_delay max -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout} -digits 1
  puts "corners: $corner worst hold paths"
  report_checks -corner $corner -path_delay min -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout} -digits 1
}
foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold [worst_slack -corner $corner -min]
  puts [format "corner: %s setup %.1f hold %.1f" $corner $setup $hold]
}
puts "corners: done"
