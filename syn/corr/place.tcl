# Place the correlator, buffer it and time it at the slow corner

set out $::env(PLACE_DIR)
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob $out/lib/*.lib] {
  read_liberty $lib
}
read_verilog $out/mrm_corr.v
link_design mrm_corr
create_clock -name clk -period 2003 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

puts "place: floorplan and global placement"
initialize_floorplan -utilization 40 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
source $::env(FLOW_HOME)/platforms/asap7/openRoad/make_tracks.tcl
place_pins -hor_layers M4 -ver_layers M5
global_placement -density 0.6 -skip_initial_place
source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
estimate_parasitics -placement

puts "place: repairing slew, capacitance and fanout"
repair_design
estimate_parasitics -placement

puts "place: timing"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -format full -fields {fanout} -digits 1
report_wns
report_tns
report_design_area
set violations [sta::endpoint_violation_count max]
puts "place: $violations setup violating endpoints"
