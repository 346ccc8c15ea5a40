# Timing constraints of a hard block, one clock at the chip rate

set clock_period 2003
set clock_port [get_ports clk]
create_clock -name clk -period $clock_period $clock_port

# Leave room for the skew between the block's tree and the unit's in the
# port delays, as the unit SDC does
set boundary_setup 60
set boundary_hold 20

# Reference the ports to the clock arrival at the block's first flop by
# name, as the unit SDC does. The timing model of the block then gives its
# port arcs from the clock pin, and the unit's layout times them against
# the unit's own tree.
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} {
    lappend register_clocks $name
  }
}
set reference [get_pins [lindex [lsort $register_clocks] 0]]

# Budget half of the cycle to the unit's logic on each side, as the unit
# SDC does
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set port_max [expr {0.50 * $clock_period + $boundary_setup}]
set_input_delay -max $port_max -clock clk -reference_pin $reference $inputs
set_output_delay -max $port_max -clock clk -reference_pin $reference $outputs

# Hold every output until the edge, the earliest change that every input
# assumes, each with its margin, as the unit SDC does
set_input_delay -min [expr {-$boundary_hold}] -clock clk -reference_pin $reference $inputs
set_output_delay -min [expr {-$boundary_hold}] -clock clk -reference_pin $reference $outputs

# Give feed-through ports their own budgets. A port that reaches an output
# port through the block's logic alone shares one cycle with the unit on
# both sides, so half a cycle on each side leaves that path nothing. The
# budgets follow the unit's flops: in mrm_corr the issue block's run is
# driven straight from the run_q flop, and its ev_ready leaves the unit as
# sch_c_ready, which the unit SDC gives half of the cycle outside, so it
# gets 5% more for the unit's gates. The lane's shift is no feed-through,
# but it comes straight from the matched filter's seq_desc port, so it gets
# that port's half cycle and 2% for the wire to the lane.
set feed_through {
  mrm_corr_issue {
    input run 0.10
    output ev_ready 0.55
  }
  mrm_mf_lane {
    input shift 0.52
  }
}
if {[dict exists $feed_through $::env(DESIGN_NAME)]} {
  foreach {direction port share} [dict get $feed_through $::env(DESIGN_NAME)] {
    set_${direction}_delay -max [expr {$share * $clock_period + $boundary_setup}] -clock clk \
      -reference_pin $reference [get_ports $port]
  }
}
