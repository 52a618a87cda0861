# Sign-off figures of a finished unit, one section each, read by pnr/check_reports.py
set report [open $::env(REPORTS_DIR)/fj_signoff.rpt w]

puts $report "== cells"
set cells 0
set macros 0
set area 0.0
set block [ord::get_db_block]
set to_um [expr {1.0 / [$block getDbUnitsPerMicron]}]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [$master getWidth] * $to_um * [$master getHeight] * $to_um}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# worst slack of each path group at each corner, setup and hold
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts $report "== $check $corner"
    with_output_to_variable slacks {
      report_checks -path_delay $delay -corner $corner -format slack_only -digits 1
    }
    puts $report [string trim $slacks]
  }
}

# signal nets that have pins to join but no wire
puts $report "== routing"
set unrouted 0
set routed 0
foreach net [$block getNets] {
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
puts $report "routed $routed"
puts $report "unrouted $unrouted"

close $report
