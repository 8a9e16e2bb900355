# The worst path to each given endpoint of a synthesized netlist, timed again with the ideal clock

array set opt {lefs {}}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "expected name=value, got '$word'"
  }
  set opt($name) $value
}
foreach name {netlist top sdc libs ends out} {
  if {![info exists opt($name)]} {
    error "missing word $name=..."
  }
}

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
read_verilog $opt(netlist)
link_design -as_written $opt(top)
read_sdc $opt(sdc)

set channel [open $opt(ends) r]
set ends [split [string trim [read $channel]] \n]
close $channel
file delete -force $opt(out)
foreach end $ends {
  report_checks -to [list $end] -path_count 1 >> $opt(out)
}
