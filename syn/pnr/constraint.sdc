# Timing constraints, one clock at the chip rate

set clock_period 2003
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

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

# Budget a share of the cycle to the logic outside the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.40 * $clock_period}] -clock clk -reference_pin $reference $inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk -reference_pin $reference $inputs
set_output_delay -max [expr {0.40 * $clock_period}] -clock clk -reference_pin $reference $outputs
set_output_delay -min [expr {0.02 * $clock_period}] -clock clk -reference_pin $reference $outputs
