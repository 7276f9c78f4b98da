set mode $env(OKR_STA_MODE)
set out_dir $env(OKR_REPORT_DIR)
set prefix $out_dir/sta_$mode
set tile_model $out_dir/okr_tile_model.lib
file mkdir $out_dir
file delete {*}[glob -nocomplain $prefix.*]
if {$mode eq "tile"} {
  file delete $tile_model
}

# LIBRARIES
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*]
if {[llength $cell_libs] != 5} {
  error "expected 5 slow-corner cell libraries, found [llength $cell_libs]"
}
suppress_msg 1212
foreach lib [concat $cell_libs [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty $lib
}

# NETLISTS
# One tile netlist takes about 1 GB in OpenSTA, so 64 of them do not fit. The tile
# run writes an extracted timing model of the tile (its port-to-register and
# register-to-port arcs), and the router run links one instance of that model per
# tile. Paths inside a tile are timed by the tile run.
if {$mode eq "router"} {
  read_liberty $tile_model

  # The glue netlist keeps the tile's parameters on each instance, which the
  # Verilog reader does not accept. The model was built for those parameters.
  set netlist_file [open $env(OKR_TOP_NETLIST)]
  set netlist [read $netlist_file]
  close $netlist_file
  set stripped [regsub -all {okr_tile\s+#\((\s*\.\w+\([^()]*\),?)*\s*\)} $netlist okr_tile netlist]
  puts "tile parameter lists removed: $stripped"
  set netlist_file [open $out_dir/okr_router_glue.v w]
  puts -nonewline $netlist_file $netlist
  close $netlist_file
  unset netlist
  read_verilog $out_dir/okr_router_glue.v
  link_design okr_router
  set tiles [get_cells -quiet *u_tile]
  puts "tile instances: [llength $tiles]"
  if {[llength $tiles] == 0} {
    error "no tile instance linked"
  }
} else {
  read_verilog $env(OKR_TILE_NETLIST)
  link_design okr_tile
}
read_sdc $env(OKR_SDC)

# RESET
# Release passes one flop per level (syn/okr.sdc, RESET), so every segment between two
# stages is timed here like a data path. The tree from a unit's own stage to its registers
# is one unbuffered net before layout. make pnr lays out every block that holds such a
# stage and times that tree after buffering, so its paths go into a group of their own
# that is reported here and judged by layout.
set registers {}
foreach cell [all_registers -cells] {
  dict set registers [get_full_name $cell] 1
}
set block_stages {}
foreach cell [get_cells -hierarchical -quiet *u_reset_stage.*] {
  if {[dict exists $registers [get_full_name $cell]]} {
    lappend block_stages $cell
  }
}
if {[llength $block_stages] == 0} {
  error "no reset stage of a laid-out block found"
}
group_path -name block_reset -from $block_stages

# CONSTRAINT CHECK
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints \
  -multiple_clock -loops > $prefix.check.rpt

# SLACK
# Setup and hold of the clock group, recovery and removal of the other reset segments, and
# the block reset trees on their own.
proc group_slack {group delay} {
  set paths [find_timing_paths -path_group $group -path_delay $delay -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

proc group_tns {group} {
  set total 0.0
  foreach path [find_timing_paths -path_group $group -path_delay max -slack_max 0 \
      -group_path_count 1000000 -endpoint_path_count 1] {
    set total [expr {$total + [get_property $path slack]}]
  }
  return [format %.1f $total]
}

set summary [open $prefix.summary.rpt w]
puts $summary "setup worst [group_slack clk_i max]"
puts $summary "setup total [group_tns clk_i]"
puts $summary "hold worst [group_slack clk_i min]"
puts $summary "recovery worst [group_slack asynchronous max]"
puts $summary "removal worst [group_slack asynchronous min]"
puts $summary "block reset recovery worst [group_slack block_reset max]"
puts $summary "block reset removal worst [group_slack block_reset min]"
close $summary

# RESET PINS
# check_setup does not list set and reset pins, so every one that is not tied off is looked
# up here, with the reset pin of each tile model in the router. A pin that no path reaches
# is untimed. The only exception is rst_ni into the synchronizer, whose loads syn/okr.sdc
# checks.
set async_input {}
foreach pin [get_pins -quiet -of_objects [get_nets -quiet rst_ni]] {
  dict set async_input [get_full_name $pin] 1
}
set reset_pins [all_registers -async_pins]
if {$mode eq "router"} {
  set tile_resets [get_pins -quiet *u_tile/rst_ni]
  if {[llength $tile_resets] == 0} {
    error "no tile reset pin found"
  }
  set reset_pins [concat $reset_pins $tile_resets]
}
set counted 0
set excepted 0
set untimed {}
foreach pin $reset_pins {
  if {[sta::pin_sim_logic_value $pin] ne "X"} {
    continue
  }
  incr counted
  set name [get_full_name $pin]
  set max_slack [get_property $pin slack_max]
  set min_slack [get_property $pin slack_min]
  if {$max_slack ne "INF" && $min_slack ne "INF"} {
    continue
  }
  if {$mode eq "router" && [dict exists $async_input $name]} {
    incr excepted
  } else {
    lappend untimed $name
  }
}
if {$counted == 0} {
  error "no set or reset pin found"
}
set reset_report [open $prefix.reset.rpt w]
puts $reset_report "reset pins $counted"
puts $reset_report "reset pins from rst_ni $excepted"
puts $reset_report "reset pins untimed [llength $untimed]"
foreach name [lrange $untimed 0 19] {
  puts $reset_report "untimed $name"
}
puts $reset_report "block reset stages [llength $block_stages]"
if {$mode eq "router"} {
  foreach {label property} {setup slack_max hold slack_min} {
    set worst {}
    foreach pin $tile_resets {
      set slack [get_property $pin $property]
      if {$slack ne "INF" && ($worst eq {} || $slack < $worst)} {
        set worst $slack
      }
    }
    if {$worst ne {}} {
      set worst [format %.1f $worst]
    }
    puts $reset_report "tile reset $label worst [expr {$worst eq {} ? "none" : $worst}]"
  }
}
close $reset_report
foreach delay {max min} {
  report_checks -path_group asynchronous -path_delay $delay -fields {slew cap fanout} \
    -digits 1 >> $prefix.reset_paths.rpt
  report_checks -path_group block_reset -path_delay $delay -fields {slew cap fanout} \
    -digits 1 >> $prefix.reset_paths.rpt
}
if {$mode eq "router"} {
  report_checks -path_delay min_max -to $tile_resets -digits 1 >> $prefix.reset_paths.rpt
}

# WORST PATHS
# Many endpoints are bits of one bus, and in the router every tile repeats the same
# paths, so the list is long enough for the report to find distinct ones. The full
# report shows the worst path of each of the first classes, with indices folded. Only
# the clock group is listed, because the reset paths have a report of their own.
proc fold {name} {
  regsub -all {\[[0-9]+\]} [regsub -all {\$_\w+_(?=/|$)} $name ""] {[*]}
}

proc report_paths {file_name through} {
  set options [list -path_group clk_i -path_delay max -group_path_count 20000 \
    -endpoint_path_count 1]
  if {[llength $through] > 0} {
    lappend options -through $through
  }
  report_checks {*}$options -format summary > $file_name.txt

  # Path objects do not survive another search, so names are collected first.
  set classes {}
  foreach path [find_timing_paths {*}$options] {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set class "[fold $start] [fold $end]"
    if {![dict exists $classes $class]} {
      dict set classes $class [list $start $end]
    }
    if {[dict size $classes] == 10} {
      break
    }
  }
  foreach {class ends} $classes {
    lassign $ends start end
    set from [expr {[llength [get_ports -quiet $start]] > 0 ? "-from" : "-through"}]
    report_checks -path_delay max $from [list $start] -to [list $end] -fields {fanout} \
      -digits 1 >> $file_name.rpt
  }
}

report_paths $prefix.paths {}

# PATHS BETWEEN TILES
if {$mode eq "router"} {
  set tile_outputs [get_pins -quiet [list \
    *u_tile/row_o* *u_tile/row_credit_o* *u_tile/col_o* *u_tile/col_credit_o* \
    *u_tile/level_o* *u_tile/col_vec_o*]]
  if {[llength $tile_outputs] == 0} {
    error "no tile output pins found"
  }
  report_paths $prefix.inter $tile_outputs
}

# TILE MODEL
if {$mode eq "tile"} {
  write_timing_model -library_name okr_tile_model -cell_name okr_tile $tile_model
}
