# Layout figures for the report

set figures_file $::env(REPORTS_DIR)/6_figures.rpt
set figures [open $figures_file w]

# Write slack per corner in ps
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set tns [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $figures [format "slack %s %s %.1f" $corner $check $slack]
    puts $figures [format "tns %s %s %.1f" $corner $check $tns]
  }
}

# Count cells, macros and area
set block [ord::get_db_block]
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set macro_area 0.0
set dbu [expr {double([$block getDbUnitsPerMicron])}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [$master isEndCap] || [$master getType] eq "CORE_WELLTAP"} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / ($dbu * $dbu)}]
set die [$block getDieArea]
set die_area [expr {[$die dx] * [$die dy] / ($dbu * $dbu)}]
puts $figures "cells $cells"
puts $figures "macros $macros"
puts $figures "physical_cells $physical"
puts $figures [format "cell_area_um2 %.1f" $cell_area]
puts $figures [format "macro_area_um2 %.1f" $macro_area]
puts $figures [format "core_area_um2 %.1f" $core_area]
puts $figures [format "die_area_um2 %.1f" $die_area]
if {$core_area > 0} {
  puts $figures [format "utilization_pct %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
}

# Count signal nets with two or more pins and no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets $unrouted"
close $figures

# Report the worst paths through the ring links
# RING_FROM_CELLS and RING_TO_CELLS are patterns of the registers on either
# side of the links, and RING_IN_PORTS and RING_OUT_PORTS the ports that
# reach the same links. A design without ring links leaves them unset.
if {[info exists ::env(RING_FROM_CELLS)]} {
  set ring_file $::env(REPORTS_DIR)/6_ring.rpt
  set from_cells {}
  set to_cells {}
  foreach inst [all_registers -cells] {
    set name [get_full_name $inst]
    if {[regexp $::env(RING_FROM_CELLS) $name]} {
      lappend from_cells $inst
    }
    if {[regexp $::env(RING_TO_CELLS) $name]} {
      lappend to_cells $inst
    }
  }
  set handle [open $ring_file w]
  puts $handle "ring registers: [llength $from_cells] before the links, [llength $to_cells] after"
  close $handle
  set in_ports [get_ports -quiet $::env(RING_IN_PORTS)]
  set out_ports [get_ports -quiet $::env(RING_OUT_PORTS)]
  foreach corner $::env(CORNERS) {
    if {[llength $from_cells] > 0 && [llength $to_cells] > 0} {
      report_checks -path_delay max -scenes $corner -from $from_cells -to $to_cells \
        -fields {slew cap fanout} -format full_clock_expanded >> $ring_file
    }
    if {[llength $in_ports] > 0 && [llength $to_cells] > 0} {
      report_checks -path_delay max -scenes $corner -from $in_ports -to $to_cells \
        -format full_clock_expanded >> $ring_file
    }
    if {[llength $from_cells] > 0 && [llength $out_ports] > 0} {
      report_checks -path_delay max -scenes $corner -from $from_cells -to $out_ports \
        -format full_clock_expanded >> $ring_file
    }
  }
  if {[llength $from_cells] > 0 && [llength $to_cells] > 0} {
    report_checks -path_delay min -scenes BC -from $from_cells -to $to_cells \
      -format full_clock_expanded >> $ring_file
  }
}

# Report where each unit of a folded block landed
# FOLD_CELLS is a pattern of the unit's cells whose first group is the unit's
# number, and the report gives the centre of each unit and its distance from
# the bottom edge, the edge with the ring ports.
if {[info exists ::env(FOLD_CELLS)]} {
  set fold_file $::env(REPORTS_DIR)/6_fold.rpt
  set die [$block getDieArea]
  set sums {}
  foreach inst [$block getInsts] {
    if {[regexp $::env(FOLD_CELLS) [$inst getName] -> unit]} {
      set box [$inst getBBox]
      set x [expr {([$box xMin] + [$box xMax]) / 2.0}]
      set y [expr {([$box yMin] + [$box yMax]) / 2.0}]
      if {[dict exists $sums $unit]} {
        lassign [dict get $sums $unit] count sum_x sum_y
        dict set sums $unit [list [incr count] [expr {$sum_x + $x}] [expr {$sum_y + $y}]]
      } else {
        dict set sums $unit [list 1 $x $y]
      }
    }
  }
  set handle [open $fold_file w]
  puts $handle [format "die_um %.1f %.1f %.1f %.1f" [expr {[$die xMin] / $dbu}] [expr {[$die yMin] / $dbu}] \
    [expr {[$die xMax] / $dbu}] [expr {[$die yMax] / $dbu}]]
  puts $handle "ring_edge bottom"
  foreach unit [lsort -integer [dict keys $sums]] {
    lassign [dict get $sums $unit] count sum_x sum_y
    set x [expr {$sum_x / $count / $dbu}]
    set y [expr {$sum_y / $count / $dbu}]
    puts $handle [format "unit %d cells %d centre_um %.1f %.1f edge_distance_um %.1f" $unit $count $x $y \
      [expr {$y - [$die yMin] / $dbu}]]
  }
  close $handle
}

# Find the pins of each hardened tile
# TILE_CELLS is a pattern of the tile instances whose first group is the
# tile's number in the ring. A design without tiles leaves it unset.
set tile_inputs {}
set tile_outputs {}
set ring_outputs {}
set ring_inputs {}
if {[info exists ::env(TILE_CELLS)]} {
  foreach cell [get_cells -filter "ref_name == $::env(TILE_MASTER)" *] {
    if {![regexp $::env(TILE_CELLS) [get_full_name $cell] -> index]} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      set name [get_full_name $pin]
      set direction [get_property $pin direction]
      if {[regexp {/ring_o\\?\[} $name]} {
        dict lappend ring_outputs $index $pin
      } elseif {[regexp {/ring_i\\?\[} $name]} {
        dict lappend ring_inputs $index $pin
      }
      if {[regexp {/(clk|rst_n)$} $name]} {
        continue
      }
      if {$direction eq "input"} {
        dict lappend tile_inputs $index $pin
      } elseif {$direction eq "output"} {
        dict lappend tile_outputs $index $pin
      }
    }
  }
}

# Report the ring crossings between the tiles
# Each tile's ring outputs reach the next tile's ring inputs through the link
# multiplexers of the chain switch. The tiles are timed by their models.
if {[info exists ::env(TILE_CELLS)]} {
  set crossing_file $::env(REPORTS_DIR)/6_crossing.rpt
  set handle [open $crossing_file w]
  set tiles [lsort -integer [dict keys $ring_outputs]]
  puts $handle "tiles [llength $tiles]"
  foreach index $tiles {
    puts $handle "tile $index ring_o [llength [dict get $ring_outputs $index]]\
      ring_i [llength [dict get $ring_inputs $index]]"
  }
  close $handle
  foreach corner $::env(CORNERS) {
    foreach index $tiles {
      set next [expr {($index + 1) % [llength $tiles]}]
      foreach min_max {max min} {
        set handle [open $crossing_file a]
        puts $handle "crossing $index $next $corner $min_max"
        close $handle
        report_checks -path_delay $min_max -scenes $corner -through [dict get $ring_outputs $index] \
          -to [dict get $ring_inputs $next] -format full_clock_expanded >> $crossing_file
      }
    }
  }
}

# Report the worst paths across each tile edge
# In the block these run through the pins of each tile, and in the tile itself
# from its input ports and to its output ports.
proc report_edge {handle_file name direction corner min_max args} {
  set handle [open $handle_file a]
  puts $handle "edge $name $direction $corner $min_max"
  close $handle
  report_checks -path_delay $min_max -scenes $corner {*}$args -format full_clock_expanded >> $handle_file
}

if {[info exists ::env(TILE_CELLS)] || [info exists ::env(EDGE_PORTS)]} {
  set edge_file $::env(REPORTS_DIR)/6_edge.rpt
  set handle [open $edge_file w]
  if {[info exists ::env(TILE_CELLS)]} {
    set edges [lsort -integer [dict keys $tile_inputs]]
  } else {
    set edges {ports}
  }
  puts $handle "edges [llength $edges]"
  close $handle
  foreach corner $::env(CORNERS) {
    foreach min_max {max min} {
      foreach name $edges {
        if {$name eq "ports"} {
          report_edge $edge_file $name in $corner $min_max -from [all_inputs -no_clocks]
          report_edge $edge_file $name out $corner $min_max -to [all_outputs]
        } else {
          report_edge $edge_file $name in $corner $min_max -through [dict get $tile_inputs $name]
          report_edge $edge_file $name out $corner $min_max -through [dict get $tile_outputs $name]
        }
      }
    }
  }
}
