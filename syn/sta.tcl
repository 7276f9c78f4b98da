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
# Before placement the reset tree is one unbuffered net, so it is excluded and only
# data pins are timed. Layout times recovery and removal once the tree is buffered.
set_false_path -from [get_ports rst_ni]
if {$mode eq "router"} {
  set reset_net [get_nets -quiet rst_n]
  if {[llength $reset_net] == 0} {
    error "synchronized reset net rst_n not found"
  }
  set_false_path -through $reset_net
}

# CONSTRAINT CHECK
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints \
  -multiple_clock -loops > $prefix.check.rpt

# SLACK
report_worst_slack -max -digits 1 > $prefix.summary.rpt
report_tns -max -digits 1 >> $prefix.summary.rpt
report_worst_slack -min -digits 1 >> $prefix.summary.rpt

# WORST PATHS
# Many endpoints are bits of one bus, and in the router every tile repeats the same
# paths, so the list is long enough for the report to find distinct ones. The full
# report shows the worst path of each of the first classes, with indices folded.
proc fold {name} {
  regsub -all {\[[0-9]+\]} [regsub -all {\$_\w+_(?=/|$)} $name ""] {[*]}
}

proc report_paths {file_name through} {
  set options [list -path_delay max -group_path_count 20000 -endpoint_path_count 1]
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
