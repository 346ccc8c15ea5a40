# Timing constraints, one clock at the chip rate

set clock_period 2003
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Budget a share of the cycle to the logic outside the block
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set_input_delay -max [expr {0.40 * $clock_period}] -clock clk $inputs
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk $inputs
set_output_delay -max [expr {0.40 * $clock_period}] -clock clk $outputs
set_output_delay -min [expr {0.02 * $clock_period}] -clock clk $outputs
