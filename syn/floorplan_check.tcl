source $::env(SCRIPTS_DIR)/load.tcl
if { [file exists $::env(RESULTS_DIR)/3_2_place_iop.odb] } {
  load_design 3_2_place_iop.odb 2_floorplan.sdc
} else {
  load_design 2_floorplan.odb 2_floorplan.sdc
}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set core [$block getCoreArea]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set rows_halo [expr { round($::env(MACRO_ROWS_HALO_X) * $dbu) }]

proc microns { value } {
  return [format "%.1f" [expr { double($value) / $::dbu }]]
}

# SIZE
set cells 0
set cell_area 0.0
set macros {}
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    lappend macros $inst
    set macro_area [expr { $macro_area + $area }]
  } elseif { ![$master isEndCap] && [$master getType] != "CORE_WELLTAP" } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts "die [microns [$die dx]] x [microns [$die dy]] um, core [microns [$core dx]] x [microns [$core dy]] um"
puts "cells $cells, macros [llength $macros], utilization\
  [format "%.1f" [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]%"

# PINS
set pins 0
set placed 0
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] == "POWER" || [$bterm getSigType] == "GROUND" } {
    continue
  }
  incr pins
  foreach bpin [$bterm getBPins] {
    if { [$bpin getPlacementStatus] != "NONE" } {
      incr placed
      break
    }
  }
}
puts "pins $pins, placed $placed"

# MACRO PIN FACES
# The side of a macro that holds most of its signal pins must face at least
# one cell row, or the buffers that CTS and repair put at those pins have no
# site within reach.
set blocked 0
foreach inst $macros {
  set box [$inst getBBox]
  set sides [dict create left 0 right 0 bottom 0 top 0]
  foreach iterm [$inst getITerms] {
    if { [$iterm getSigType] == "POWER" || [$iterm getSigType] == "GROUND" } {
      continue
    }
    set pin [$iterm getBBox]
    set distances [dict create \
      left [expr { [$pin xMin] - [$box xMin] }] right [expr { [$box xMax] - [$pin xMax] }] \
      bottom [expr { [$pin yMin] - [$box yMin] }] top [expr { [$box yMax] - [$pin yMax] }]]
    set nearest [lindex [lsort -integer -stride 2 -index 1 $distances] 0]
    dict incr sides $nearest
  }
  set side [lindex [lsort -integer -decreasing -stride 2 -index 1 $sides] 0]

  # Free space beyond that side, to the core edge or the nearest macro facing it
  switch $side {
    left { set free [expr { [$box xMin] - [$core xMin] }] }
    right { set free [expr { [$core xMax] - [$box xMax] }] }
    bottom { set free [expr { [$box yMin] - [$core yMin] }] }
    top { set free [expr { [$core yMax] - [$box yMax] }] }
  }
  set free [expr { $free - $rows_halo }]
  foreach other $macros {
    if { $other == $inst } {
      continue
    }
    set facing [$other getBBox]
    set overlap_y [expr { min([$box yMax], [$facing yMax]) - max([$box yMin], [$facing yMin]) }]
    set overlap_x [expr { min([$box xMax], [$facing xMax]) - max([$box xMin], [$facing xMin]) }]
    if { $side == "left" && $overlap_y > 0 && [$facing xMax] <= [$box xMin] } {
      set free [expr { min($free, [$box xMin] - [$facing xMax] - 2 * $rows_halo) }]
    } elseif { $side == "right" && $overlap_y > 0 && [$facing xMin] >= [$box xMax] } {
      set free [expr { min($free, [$facing xMin] - [$box xMax] - 2 * $rows_halo) }]
    } elseif { $side == "bottom" && $overlap_x > 0 && [$facing yMax] <= [$box yMin] } {
      set free [expr { min($free, [$box yMin] - [$facing yMax] - 2 * $rows_halo) }]
    } elseif { $side == "top" && $overlap_x > 0 && [$facing yMin] >= [$box yMax] } {
      set free [expr { min($free, [$facing yMin] - [$box yMax] - 2 * $rows_halo) }]
    }
  }
  if { $free < $row_height } {
    incr blocked
    puts "no row beside the $side pins of [$inst getName] ([microns $free] um)"
  }
}
puts "macros with no row beside their pins: $blocked of [llength $macros]"

if { $placed < $pins || $blocked > 0 } {
  error "floorplan check of [$block getName] failed"
}
puts "floorplan check of [$block getName] passed"
