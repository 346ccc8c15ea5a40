# Timing constraints, one clock at the chip rate

set clock_period 2003
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# The ports of a unit connect to flops of the neighbouring units, which sit
# on the same clock tree as the unit's own flops. The port delays are
# therefore referenced to a virtual clock that carries the tree's insertion
# delay as source latency (250 ps unless MRM_IO_LATENCY gives another value
# in ps), so that an input launched by a neighbour's flop is not timed as if
# its clock arrived before the unit's own. A source latency stays in force
# after clock tree synthesis sets the clocks propagated.
set io_latency 250
if {[info exists ::env(MRM_IO_LATENCY)]} {
  set io_latency $::env(MRM_IO_LATENCY)
}
create_clock -name io_clk -period $clock_period
set_clock_latency -source $io_latency [get_clocks io_clk]

# Budget a share of the cycle to the logic outside the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.40 * $clock_period}] -clock io_clk $inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock io_clk $inputs
set_output_delay -max [expr {0.40 * $clock_period}] -clock io_clk $outputs
set_output_delay -min [expr {0.02 * $clock_period}] -clock io_clk $outputs
