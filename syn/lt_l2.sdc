# Latur-L2 timing constraints, units of the library (ps)

set clk_period 3125.0
create_clock -name clk -period $clk_period [get_ports clk]

# Keep the hold uncertainty below the setup one. Hold compares launch and capture on the same
# edge, where cycle jitter does not apply, and the propagated clock already gives the skew.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 10.0 [get_clocks clk]

# Port delays: the block sits between registered neighbours that keep 35% of the cycle each
set in_max [expr {0.35 * $clk_period}]
set out_max [expr {0.35 * $clk_period}]
set in_min 20.0
set out_min 20.0

# Count the port delays from the clock at the reset synchronizer, not at the clock port. The
# neighbours' registers get their clock through the same tree depth as ours, so after the clock
# tree is built a port delay taken from the ideal edge would ask for some 600 ps of hold padding
# on every input at the slow corner. Before the tree exists the pin has the ideal clock.
set reference_pin [lindex [get_pins u_rst_sync*sync_q*/CLK] 0]
if {[llength $reference_pin] == 0} {
  error "no clock pin of the reset synchronizer to count the port delays from"
}
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $reference_pin -max $in_max $inputs
set_input_delay -clock clk -reference_pin $reference_pin -min $in_min $inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $out_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $out_min [all_outputs]

set_input_transition 20.0 [all_inputs]
set_load 2.0 [all_outputs]

# The external reset only feeds the reset synchronizer, which takes it asynchronously and
# releases it two clock edges later, so the port has no path to time.
set_false_path -from [get_ports rst_n]

# Time the synchronized reset on data pins only until the design is placed. Its net reaches the
# asynchronous pin of nearly every flop and is buffered only when the placed design is repaired,
# so recovery and removal checks before then are meaningless. The layout flow removes this
# exception before that repair, and every later stage times those pins.
set_false_path -to [all_registers -async_pins]
