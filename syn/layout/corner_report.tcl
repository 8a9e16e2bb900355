# Timing by corner and size of the routed block

set report [open $::env(REPORTS_DIR)/6_layout_figures.rpt w]

# timing, with extracted parasitics and the propagated clock
puts $report [format "setup worst slack WC %.2f" [worst_slack -max -corner WC]]
puts $report [format "setup total negative slack WC %.2f" [total_negative_slack -max -corner WC]]
puts $report [format "hold worst slack BC %.2f" [worst_slack -min -corner BC]]
puts $report [format "setup worst slack BC %.2f" [worst_slack -max -corner BC]]
puts $report [format "hold worst slack WC %.2f" [worst_slack -min -corner WC]]

# size
# Cells are the logic, buffers and clock tree. Fillers, decaps and taps are
# left out of the cell count and the cell area.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell area %.1f" $cell_area]
puts $report [format "macro area %.1f" $macro_area]
puts $report [format "core area %.1f" $core_area]
puts $report [format "die area %.1f" $die_area]
puts $report [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
close $report
