# Macro pin columns set between M5 tracks

# The register files have one column of M4 pins at an edge. When an M5 track
# lies over that column, the router reaches the pins by vias and M5 stubs on
# that one track, which short and crowd each other. Each macro is moved by
# less than half a track so that its pins sit midway between two M5 tracks,
# and the router then reaches them on M4 from outside the macro.
set block [ord::get_db_block]
set track_layer [[ord::get_db_tech] findLayer M5]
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
  if {$shift == 0} {
    continue
  }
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
