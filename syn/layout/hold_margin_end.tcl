# End of the hold margin at macros and inputs

# Restore the SDC's hold uncertainty and minimum input delay, repeated from syn/lt_l2.sdc
set hold_clock_uncertainty 10.0
set hold_input_min 20.0

set hold_macro_clocks [get_pins -of_objects [get_cells -hier -filter "ref_name =~ fake*"] -filter "is_clock"]
unset_clock_uncertainty -hold $hold_macro_clocks

set hold_reference [lindex [get_pins u_rst_sync*sync_q*/CLK] 0]
set hold_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $hold_reference -min $hold_input_min $hold_inputs
puts "layout: hold margin of the SDC restored"
