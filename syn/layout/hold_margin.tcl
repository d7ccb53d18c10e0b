# Hold margin at macros and inputs

# Ask 40 ps more hold slack of the macros' input pins and of the inputs while hold is repaired on
# estimated wires. Their slack fell by up to 39 ps from the estimate to the routed layout, where
# register-to-register paths lost a few ps at most and keep the low margin of HOLD_SLACK_MARGIN.
# hold_margin_end.tcl takes this back before the stage writes its constraints, so the layout is
# signed off against the SDC as written.
set hold_extra 40.0

# Repeat the SDC's hold uncertainty and minimum input delay, which both hooks must follow
set hold_clock_uncertainty 10.0
set hold_input_min 20.0

set hold_macro_clocks [get_pins -of_objects [get_cells -hier -filter "ref_name =~ fake*"] -filter "is_clock"]
if {[llength $hold_macro_clocks] == 0} {
  error "hold margin: no clock pin of a macro found"
}
set_clock_uncertainty -hold [expr {$hold_clock_uncertainty + $hold_extra}] $hold_macro_clocks

set hold_reference [lindex [get_pins u_rst_sync*sync_q*/CLK] 0]
set hold_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -reference_pin $hold_reference -min [expr {$hold_input_min - $hold_extra}] $hold_inputs
puts "layout: hold margin raised by $hold_extra ps at [llength $hold_macro_clocks] macro clock pins and [llength $hold_inputs] inputs"
