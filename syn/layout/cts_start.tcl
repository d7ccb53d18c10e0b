# Clock tree stage, before the tree

# Time the reset pins, then raise the hold margin at macros and inputs for the stage's repair
source [file join [file dirname [info script]] reset_timing.tcl]
source [file join [file dirname [info script]] hold_margin.tcl]
