# Reset timing after placement

# Add the recovery and removal checks back now that the reset net is buffered
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  puts "reset_timing: timing [llength $async_pins] asynchronous reset and set pins"
  unset_path_exceptions -to $async_pins
}
