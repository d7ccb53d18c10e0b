# Reset timing after placement

# Remove the pre-placement exception of the SDC, so that recovery and removal are timed
set async_pins [all_registers -async_pins]
unset_path_exceptions -to $async_pins
puts "layout: recovery and removal timed on [llength $async_pins] asynchronous pins"
