# Synthesis and timing of one block, started by tools/synth.mk

# options, given as name=value words
array set opt {
  threads 1 effort medium paths 50 lefs {} dont_use {} files {} memory_limit 4096
  stages {} blackboxes {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "expected name=value, got '$word'"
  }
  set opt($name) $value
}
foreach name {top sdc out libs} {
  if {![info exists opt($name)]} {
    error "missing word $name=..."
  }
}

# file list
# Takes the usual simulator words: -f, +incdir+, -I, +define+, -D and -G.
set sources {}
set include_dirs {}
set defines {}
set parameters {}

proc read_file_list {path} {
  global sources include_dirs defines parameters
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all -line {(//|#).*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    switch -glob -- $word {
      -f - -F {
        incr i
        read_file_list [lindex $words $i]
      }
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} {lappend include_dirs $dir}
        }
      }
      -I {
        incr i
        lappend include_dirs [lindex $words $i]
      }
      -I* {lappend include_dirs [string range $word 2 end]}
      +define+* {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} {lappend defines $define}
        }
      }
      -D* {lappend defines [string range $word 2 end]}
      -G {
        incr i
        lappend parameters [lindex $words $i]
      }
      -G* {lappend parameters [string range $word 2 end]}
      default {lappend sources $word}
    }
  }
}

foreach list $opt(files) {
  read_file_list $list
}
if {[llength $sources] == 0} {
  error "no source files in '$opt(files)'"
}

# libraries
# Standard cells come first because the first library sets the units, ps for
# ASAP7, while the macro libraries are in ns.
foreach lib $opt(libs) {
  read_liberty $lib
}
foreach lef $opt(lefs) {
  if {[string match *tech* [file tail $lef]]} {
    read_lef -tech $lef
  } else {
    read_lef -library $lef
  }
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}
set_thread_count $opt(threads)
set_memory_limit $opt(memory_limit)

# design
set read_options [list -top $opt(top)]
foreach dir $include_dirs {lappend read_options -include $dir}
foreach define $defines {lappend read_options -define $define}
foreach parameter $parameters {lappend read_options -parameter $parameter}
# Boxes are named by their parameters, because eqcheck takes no parameters on
# an instance.
foreach module $opt(blackboxes) {lappend read_options -blackbox $module}
if {[llength $opt(blackboxes)] > 0} {lappend read_options -boxes_by_parameters}
read_rtl {*}$read_options {*}$sources
set_reset_inputs rst_n

# A register must hold its value, not its complement, so that the
# equivalence check can pair it with the RTL.
set_design_rules -same_polarity

read_sdc $opt(sdc)

# inner stages, which guide the equivalence checker
set synth_options [list -effort $opt(effort)]
if {$opt(stages) ne ""} {
  lappend synth_options -stages $opt(stages)
}
synthesize {*}$synth_options

# netlist and reports
file mkdir $opt(out)
write_netlist $opt(out)/$opt(top).v
report_results > $opt(out)/results.rpt
report_cell_usage > $opt(out)/cells.rpt
report_memories > $opt(out)/memories.rpt
report_estimate -path_count 4 > $opt(out)/estimate.rpt
report_check_types > $opt(out)/design_rules.rpt
report_checks -path_count $opt(paths) > $opt(out)/timing.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $opt(out)/failing.rpt

# summary
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

set results [read_text $opt(out)/results.rpt]
foreach name {cells registers area} {
  regexp -line "^$name (\\S+)" $results -> figure($name)
}

# The estimate adds the clock tree, the buffers that layout will build and
# placed wires, so its worst path is the one to compare with layout. The
# ideal-clock report leaves wide nets unbuffered and reads pessimistic.
set worst_slack none
set start none
set end none
set depth 0
set estimate [split [read_text $opt(out)/estimate.rpt] \n]
for {set i 0} {$i < [llength $estimate]} {incr i} {
  set line [lindex $estimate $i]
  if {![regexp {^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)} $line -> from to slack]} {
    continue
  }
  if {$worst_slack ne "none" && $slack >= $worst_slack} {
    continue
  }
  set worst_slack $slack
  set start $from
  set end $to

  # rows after the heading, less the launching register or port driver
  set depth -1
  for {set j [expr {$i + 2}]} {$j < [llength $estimate]} {incr j} {
    if {[string trim [lindex $estimate $j]] eq ""} {
      break
    }
    incr depth
  }
}
set ideal_worst [worst_slack]
set ideal_total [total_negative_slack]
set ideal_failing [regexp -all -line {^Endpoint} [read_text $opt(out)/failing.rpt]]

set channel [open $opt(out)/summary.txt w]
puts $channel [format "%-34s %s" top $opt(top)]
puts $channel [format "%-34s %s" cells $figure(cells)]
puts $channel [format "%-34s %s" registers $figure(registers)]
puts $channel [format "%-34s %s um2" area $figure(area)]
puts $channel [format "%-34s %s ps" "worst setup slack" $worst_slack]
puts $channel [format "%-34s %s" "worst path start" $start]
puts $channel [format "%-34s %s" "worst path end" $end]
puts $channel [format "%-34s %d" "worst path depth (cells)" $depth]
puts $channel [format "%-34s %.1f ps" "ideal clock, unbuffered: worst" $ideal_worst]
puts $channel [format "%-34s %.1f ps" "ideal clock, unbuffered: total" $ideal_total]
puts $channel [format "%-34s %d" "ideal clock, unbuffered: failing" $ideal_failing]
close $channel
puts [read_text $opt(out)/summary.txt]
