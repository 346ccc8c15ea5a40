# Load the synthesized netlist for slow-corner timing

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
