# Buffer the synthesized correlator and time it at the slow corner.
# No placement is done, so wires count as zero length.
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib [glob build/corr/syn/lib/*.lib] {
  read_liberty $lib
}
read_verilog build/corr/syn/mrm_corr.v
link_design mrm_corr
create_clock -name clk -period 2003 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 32 [current_design]

puts "repair: buffering high-fanout nets"
repair_design
puts "repair: timing"
report_checks -path_delay max -group_path_count 3 -format full -digits 1
report_wns
report_tns
report_design_area
