# figures of the finished layout, read by pnr_report.py
set physical [find_physical_only_masters]

set handle [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack] 0]
    if {$path eq ""} {
      error "no $check path at corner $corner"
    }
    puts $handle "slack $corner $check [sta::format_time [[$path path] slack] 2]"
  }
}

# a net with two or more pins and no wire is unrouted
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted $unrouted"

set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  }
}
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "area %.1f" $area]
close $handle
