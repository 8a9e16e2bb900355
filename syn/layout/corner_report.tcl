# Timing by corner and size of the routed block

set report [open $::env(REPORTS_DIR)/6_layout_figures.rpt w]

# timing, with extracted parasitics and the propagated clock
puts $report [format "setup worst slack WC %.2f" [worst_slack -max -corner WC]]
puts $report [format "setup total negative slack WC %.2f" [total_negative_slack -max -corner WC]]
puts $report [format "hold worst slack BC %.2f" [worst_slack -min -corner BC]]
puts $report [format "setup worst slack BC %.2f" [worst_slack -max -corner BC]]
puts $report [format "hold worst slack WC %.2f" [worst_slack -min -corner WC]]

# port paths
proc port_slack {delay corner direction ports} {
  set worst ""
  foreach end [find_timing_paths $direction $ports -path_delay $delay -corner $corner -group_path_count 1] {
    set slack [get_property $end slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

proc port_figures {report name paths} {
  foreach {check delay corner} {setup max WC hold min BC} {
    set worst ""
    foreach {direction ports} $paths {
      set slack [port_slack $delay $corner $direction $ports]
      if {$slack ne "" && ($worst eq "" || $slack < $worst)} {
        set worst $slack
      }
    }
    # A group with ports but no timed path is left out, and the report
    # script fails on the missing line.
    if {$worst ne ""} {
      puts $report [format "%s %s worst slack %s %.2f" $name $check $corner $worst]
    }
  }
}

set clock_port [get_ports -quiet clk]
set inputs [lsearch -all -inline -not -exact [all_inputs] $clock_port]
set apb_ports [get_ports -quiet {s_apb_* irq}]
puts $report "APB ports [llength $apb_ports]"
port_figures $report input [list -from $inputs]
port_figures $report output [list -to [all_outputs]]
if {[llength $apb_ports] > 0} {
  port_figures $report APB [list -from $apb_ports -to $apb_ports]
}

# port reference
# Arrival of the clock at the register that the ports count from, and the
# mean over all registers, late at WC and early at BC. A block with registers
# and no record of its reference gets no arrival lines, which fails the report.
set clock_pins [all_registers -clock [get_clocks clk] -clock_pins]
puts $report "clocked registers [llength $clock_pins]"
set reference_record $::env(REPORTS_DIR)/4_port_reference.rpt
if {[llength $clock_pins] > 0 && [file exists $reference_record]} {
  set record [open $reference_record r]
  set reference [get_pins [string trim [read $record]]]
  close $record
  set late 0.0
  set early 0.0
  foreach pin $clock_pins {
    set late [expr {$late + [get_property $pin arrival_max_rise]}]
    set early [expr {$early + [get_property $pin arrival_min_rise]}]
  }
  puts $report [format "reference arrival WC %.2f" [get_property $reference arrival_max_rise]]
  puts $report [format "reference arrival BC %.2f" [get_property $reference arrival_min_rise]]
  puts $report [format "mean arrival WC %.2f" [expr {$late / [llength $clock_pins]}]]
  puts $report [format "mean arrival BC %.2f" [expr {$early / [llength $clock_pins]}]]
}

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
