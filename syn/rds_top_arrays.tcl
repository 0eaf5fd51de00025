# Array placement of the whole block

# Find the four arrays
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set arrays {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq $::env(CROSSING_CELLS)
      && [regexp {g_array\\?\[(\d)\\?\]} [$inst getName] -> index]} {
    dict set arrays $index $inst
  }
}
if {[lsort [dict keys $arrays]] ne {0 1 2 3}} {
  error "array placement: found arrays [lsort [dict keys $arrays]], not 0 to 3"
}

# Snap a place in microns to the row grid in database units
proc snap {microns origin grid} {
  global dbu
  return [expr {$origin + int(round(($microns * $dbu - $origin) / $grid)) * $grid}]
}

# Take the grid from the rows
set row [lindex [$block getRows] 0]
set site [$row getSite]
set site_width [$site getWidth]
set row_height [$site getHeight]
lassign [$row getOrigin] row_x row_y

# Centre the ring on the core
# Arrays 0 and 1 sit above the channel and arrays 3 and 2 below it, so the
# ring runs 0, 1, 2, 3 clockwise. The right arrays are mirrored left to right
# and the lower ones top to bottom, which turns every ring edge to the channel.
# The array's other ports lie near one end of its ring edge, so this also
# sends the traceback data of every array out at the nearer side of the core,
# clear of the gap between the arrays.
set core [$block getCoreArea]
set centre_x [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu}]
set centre_y [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu}]
set master [[dict get $arrays 0] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]
set gap [expr {$::env(ARRAY_GAP) / 2.0}]
set channel [expr {$::env(ARRAY_CHANNEL) / 2.0}]
set places [list \
  0 [list [expr {$centre_x - $gap - $width}] [expr {$centre_y + $channel}] R0] \
  1 [list [expr {$centre_x + $gap}] [expr {$centre_y + $channel}] MY] \
  2 [list [expr {$centre_x + $gap}] [expr {$centre_y - $channel - $height}] R180] \
  3 [list [expr {$centre_x - $gap - $width}] [expr {$centre_y - $channel - $height}] MX]]

# Place and fix the arrays
foreach {index place} $places {
  lassign $place x y orient
  set inst [dict get $arrays $index]
  $inst setOrient $orient
  $inst setLocation [snap $x $row_x $site_width] [snap $y $row_y $row_height]
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  puts [format "array placement: %s at %.3f %.3f to %.3f %.3f, %s" [$inst getName] \
    [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}] $orient]
}

# Stack each array's traceback store at the side of the core next to it
# The macro placer mixed the stores of all four arrays along the top edge, and
# the read multiplexers of one store then crossed the core several times. Each
# store is stacked in one column beside its array, its pins facing the array,
# starting at the channel, where the traceback ports of the array are.
set stores {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock] && [regexp $::env(STORE_CELLS) [$inst getName] -> index]} {
    dict lappend stores $index [list [$inst getName] $inst]
  }
}
if {[lsort [dict keys $stores]] ne {0 1 2 3}} {
  error "array placement: found stores of arrays [lsort [dict keys $stores]], not 0 to 3"
}
set margin $::env(STORE_MARGIN)
set spacing 4.0
foreach index {0 1 2 3} {
  set column {}
  foreach pair [lsort -dictionary -index 0 [dict get $stores $index]] {
    lappend column [lindex $pair 1]
  }
  set store_master [[lindex $column 0] getMaster]
  set store_width [expr {[$store_master getWidth] / double($dbu)}]
  set store_height [expr {[$store_master getHeight] / double($dbu)}]
  if {$index == 0 || $index == 3} {
    set x [expr {[$core xMin] / double($dbu) + $margin}]
    set orient MY
  } else {
    set x [expr {[$core xMax] / double($dbu) - $margin - $store_width}]
    set orient R0
  }
  set step 0
  foreach inst $column {
    if {$index <= 1} {
      set y [expr {$centre_y + $channel + $step * ($store_height + $spacing)}]
    } else {
      set y [expr {$centre_y - $channel - $store_height - $step * ($store_height + $spacing)}]
    }
    $inst setOrient $orient
    $inst setLocation [snap $x $row_x $site_width] [snap $y $row_y $row_height]
    $inst setPlacementStatus FIRM
    incr step
  }
  puts [format "array placement: store of array %d, %d macros at x = %.3f, %s" $index [llength $column] $x $orient]
}
