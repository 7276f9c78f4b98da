set report [open $::env(REPORTS_DIR)/6_okr.rpt w]

# SLACK PER CORNER
# The flow's own summary gives the worst corner only. Slacks are in ps.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $report "slack $corner $check [sta::format_time $slack 1]"
  }
}

# CELLS AND AREA
# Fill, tap and other physical-only cells are left out. Area is in square microns.
set block [ord::get_db_block]
set units [[$block getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || [string match CORE_WELLTAP $type] || [string match ENDCAP* $type]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report
