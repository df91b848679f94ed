# =============================================================================
# signoff.tcl : slack per corner and routed nets of the final layout
# =============================================================================
set ::signoff_report $::env(REPORTS_DIR)/6_signoff.rpt
close [open $::signoff_report w]

proc signoff_line {text} {
  set channel [open $::signoff_report a]
  puts $channel $text
  close $channel
}

# Worst path of each check at each corner, then the worst over both
foreach corner $::env(CORNERS) {
  foreach path {max min} {
    signoff_line "corner $corner path_delay $path"
    report_checks -path_delay $path -corner $corner -format end -digits 1 >> $::signoff_report
  }
}
foreach path {max min} {
  signoff_line "all corners path_delay $path"
  report_worst_slack -$path -digits 1 >> $::signoff_report
  report_tns -$path -digits 1 >> $::signoff_report
}

# Signal nets with two or more pins, and those among them with no wire
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
signoff_line [format "nets routed %d unrouted %d" $routed $unrouted]

# Cells and area
set cells 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
signoff_line [format "cells %d area %.1f" $cells [expr {$area / $dbu / $dbu}]]

# Clock latency at each corner, and at the register the port budgets count from
set latency_report $::env(REPORTS_DIR)/6_clock_latency.rpt
close [open $latency_report w]
set reference_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[regexp {/CLK$} $name]} {
    lappend reference_names $name
  }
}
set reference_name [lindex [lsort $reference_names] 0]
foreach corner $::env(CORNERS) {
  report_clock_latency -scenes $corner -digits 1 >> $latency_report
  report_checks -from [get_pins $reference_name] -path_delay max -corner $corner \
    -format full_clock -digits 1 >> $latency_report
}
