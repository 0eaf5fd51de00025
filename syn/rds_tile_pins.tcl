# Tile pin constraints

# Find the middle of the ring edge
set block [ord::get_db_block]
set die [$block getDieArea]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / [$block getDbUnitsPerMicron]}]
set span $::env(RING_PIN_SPAN)

# Sort the ports into ring, store and switch groups
# PE 63 drives ring_o and PE 0 reads ring_i, so the two ring groups sit side by
# side and both ends of the PE chain are pulled to the same edge.
set ring_out {}
set ring_in {}
set store_ports {}
set switch_ports {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in {clk rst_n}} {
    continue
  }
  if {[string match ring_o* $name]} {
    lappend ring_out $name
  } elseif {[string match ring_i* $name]} {
    lappend ring_in $name
  } elseif {[regexp $::env(STORE_PORTS) $name]} {
    lappend store_ports $name
  } else {
    lappend switch_ports $name
  }
}

# Put the ring ports at the middle of the bottom edge
set_io_pin_constraint -pin_names $ring_out \
  -region [format "bottom:%.3f-%.3f" [expr {$middle - 1.0 - $span}] [expr {$middle - 1.0}]]
set_io_pin_constraint -pin_names $ring_in \
  -region [format "bottom:%.3f-%.3f" [expr {$middle + 1.0}] [expr {$middle + 1.0 + $span}]]

# Keep the other switch ports on the bottom edge, and the store's in the middle
# of the top edge, between the store macros. The top edge faces the outer side
# of the block in every orientation of the ring, where the traceback engines
# are, so the read window stays out of the channel between the tiles.
set_io_pin_constraint -pin_names $switch_ports -region bottom:*
set store_margin $::env(STORE_PIN_MARGIN)
set die_width [expr {([$die xMax] - [$die xMin]) / double([$block getDbUnitsPerMicron])}]
set_io_pin_constraint -pin_names $store_ports \
  -region [format "top:%.3f-%.3f" $store_margin [expr {$die_width - $store_margin}]]
puts "tile pins: [llength $ring_out] ring outputs and [llength $ring_in] ring inputs around x = $middle um,\
  [llength $switch_ports] more on the bottom edge, [llength $store_ports] store ports on the top edge"
