# Slow-corner timing of the synthesized correlator
foreach lib [glob build/corr/syn/lib/*.lib] {
  read_liberty $lib
}
read_verilog build/corr/syn/mrm_corr.v
link_design mrm_corr
create_clock -name clk -period 2003 [get_ports clk]
set_input_delay 0 -clock clk [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay 0 -clock clk [all_outputs]
report_checks -path_delay max -group_path_count 5 -format full -digits 1
report_wns
report_tns
