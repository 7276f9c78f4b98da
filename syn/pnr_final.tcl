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

# RESET
# Recovery and removal per corner, from the unit's reset stage through its buffered tree.
# check_setup does not list set and reset pins, so every one that is not tied off is looked
# up, and one that no path reaches is untimed.
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $delay -scenes $corner \
      -group_path_count 1]
    set slack none
    if {[llength $paths] > 0} {
      set slack [format %.1f [get_property [lindex $paths 0] slack]]
    }
    puts $report "$check $corner $slack"
  }
}
set reset_pins 0
set untimed 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] ne "X"} {
    continue
  }
  incr reset_pins
  if {[get_property $pin slack_max] eq "INF" || [get_property $pin slack_min] eq "INF"} {
    incr untimed
  }
}
puts $report "reset pins $reset_pins"
puts $report "reset untimed $untimed"

# UNCONSTRAINED ENDPOINTS
set check_file $::env(REPORTS_DIR)/6_okr_check.rpt
check_setup -verbose -unconstrained_endpoints > $check_file
set check [open $check_file]
set check_text [read $check]
close $check
set unconstrained 0
if {[string match "*unconstrained*" $check_text]
    && ![regexp {There (?:is|are) (\d+) unconstrained endpoint} $check_text -> unconstrained]} {
  error "unparsed unconstrained endpoint report in $check_file"
}
puts $report "unconstrained $unconstrained"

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
