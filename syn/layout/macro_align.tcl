# Macro pin columns set between M5 tracks

# The register files have one column of M4 pins at an edge. When an M5 track
# lies over that column, the router reaches the pins by vias and M5 stubs on
# that one track, which short and crowd each other. Each macro is moved by
# less than half a track so that its pins sit midway between two M5 tracks,
# and the router then reaches them on M4 from outside the macro.
set block [ord::get_db_block]
set track_layer [[ord::get_db_tech] findLayer M5]
set cut_layer [[ord::get_db_tech] findLayer V4]
set tracks [lsort -integer [[$block findTrackGrid $track_layer] getGridX]]
set track_origin [lindex $tracks 0]
set track_step [expr {[lindex $tracks 1] - $track_origin}]

proc pin_column_center {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    return [expr {([$box xMin] + [$box xMax]) / 2}]
  }
  return ""
}

proc move_macro {block inst shift} {
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status

  # halo follows its macro
  foreach blockage [$block getBlockages] {
    if {[$blockage getInstance] ne $inst} {
      continue
    }
    set box [$blockage getBBox]
    set soft [$blockage isSoft]
    set moved [odb::dbBlockage_create $block [expr {[$box xMin] + $shift}] [$box yMin] \
      [expr {[$box xMax] + $shift}] [$box yMax] $inst]
    if {$soft} {
      $moved setSoft
    }
    odb::dbBlockage_destroy $blockage
  }
  puts "macro [$inst getName] moved [expr {$shift / double([$block getDbUnitsPerMicron])}] um to set its pins between M5 tracks"
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set center [pin_column_center $inst]
  if {$center eq ""} {
    continue
  }

  # shift to the nearest midpoint between tracks
  set phase [expr {($center - $track_origin) % $track_step}]
  set shift [expr {$track_step / 2 - $phase}]
  if {$shift != 0} {
    move_macro $block $inst $shift
  }

  # The register files leave M4 open between their pins and their obstruction,
  # where the power rails begin. A via dropped there from the inner M5 track
  # gets an M4 patch that shorts to a rail, so V4 is blocked along that strip.
  # It keeps 36 nm from the pins, more than the V4 spacing, so that vias on
  # the outer track stay legal.
  set box [$inst getBBox]
  set near [ord::microns_to_dbu 0.036]
  set far [ord::microns_to_dbu 0.1]
  if {$center < ([$box xMin] + [$box xMax]) / 2} {
    set left [expr {[$box xMin] + $near}]
    set right [expr {[$box xMin] + $far}]
  } else {
    set left [expr {[$box xMax] - $far}]
    set right [expr {[$box xMax] - $near}]
  }
  odb::dbObstruction_create $block $cut_layer $left [$box yMin] $right [$box yMax]
}
