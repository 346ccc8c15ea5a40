# Timing constraints, one clock at the chip rate

set clock_period 2003
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Leave room for the skew between two units' clock trees and the wire
# between them. A path that crosses a boundary is timed in both units, so
# it gets this margin twice. The margin goes into the port delays below,
# because clock uncertainty would also take it from every path inside the
# unit, whose skew the propagated clock already gives.
set boundary_setup 60
set boundary_hold 20

# The flops that drive and take a unit's ports sit in the neighbouring
# units, on the same clock tree as the unit's own. Port delays are therefore
# referenced to the clock arrival at one of the unit's own flops (the first
# by name), which follows the built tree at each corner. A virtual clock's
# fixed latency cannot, and at 250 ps it put a hold buffer chain on every
# output at BC, where the unit's own tree is about 120 ps long.
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend register_clocks $name
  }
}
set reference [get_pins [lindex [lsort $register_clocks] 0]]

# Split the cycle at every boundary. The driving unit keeps its output
# logic within half a cycle and the taking unit its input logic within the
# other half, so a path through both fits one period.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set port_max [expr {0.50 * $clock_period + $boundary_setup}]
set_input_delay -max $port_max -clock clk -reference_pin $reference $inputs
set_output_delay -max $port_max -clock clk -reference_pin $reference $outputs

# Hold every output until the edge, which is the earliest change that
# every input assumes, each with its margin. A port driven straight from a
# flop is then repaired in the driving unit when its clock-to-output time
# is too short.
set_input_delay -min [expr {-$boundary_hold}] -clock clk -reference_pin $reference $inputs
set_output_delay -min [expr {-$boundary_hold}] -clock clk -reference_pin $reference $outputs
