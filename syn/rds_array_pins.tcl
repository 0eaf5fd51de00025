# Array pin constraints

# Find the middle of the ring edge
set block [ord::get_db_block]
set die [$block getDieArea]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / [$block getDbUnitsPerMicron]}]
set span $::env(RING_PIN_SPAN)

# Put the ring ports at the middle of the bottom edge
# PE 63 drives ring_o and PE 0 reads ring_i, so the two groups sit side by
# side and both ends of the PE chain are pulled to the same edge.
set ring_out {}
set ring_in {}
foreach port [get_ports ring_o*] {
  lappend ring_out [get_full_name $port]
}
foreach port [get_ports ring_i*] {
  lappend ring_in [get_full_name $port]
}
set_io_pin_constraint -pin_names $ring_out \
  -region [format "bottom:%.3f-%.3f" [expr {$middle - 1.0 - $span}] [expr {$middle - 1.0}]]
set_io_pin_constraint -pin_names $ring_in \
  -region [format "bottom:%.3f-%.3f" [expr {$middle + 1.0}] [expr {$middle + 1.0 + $span}]]
puts "array pins: [llength $ring_out] ring outputs and [llength $ring_in] ring inputs around x = $middle um"
