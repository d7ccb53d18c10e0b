# Latur-L2 timing constraints, units of the library (ps)

set clk_period 3125.0
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50.0 [get_clocks clk]

# Port delays: the block sits between registered neighbours that keep 35% of the cycle each
set in_max [expr {0.35 * $clk_period}]
set out_max [expr {0.35 * $clk_period}]
set in_min 20.0
set out_min 20.0

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_input_transition 20.0 [all_inputs]
set_load 2.0 [all_outputs]

# The external reset only feeds the reset synchronizer, which takes it asynchronously and
# releases it two clock edges later, so the port has no path to time.
set_false_path -from [get_ports rst_n]
