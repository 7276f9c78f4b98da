# CLOCK
set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The same file serves the router, the tile and each unit laid out alone, so each
# group is applied to the ports of that group that exist in the block being read.
# Delays are in ps. Every minimum input delay is a sending register's fastest
# clock-to-output with no wire credited, and every minimum output delay of -10 makes
# the path inside the block cover a receiving register's hold time.
#
# The sending register's clock arrives through a tree like this block's own, so its
# insertion delay is added to every minimum input delay. Without it, hold repair pads
# each input by the whole tree latency of the receiving block. The shortest insertion
# delay at the fast corner is about 88 ps in the smallest block, so 80 ps is credited.
set tree_latency 80
set input_min [expr {$tree_latency + 20}]
array unset okr_constrained

proc okr_delay {direction min max names} {
  global okr_constrained
  set ports [get_ports -quiet $names]
  if {[llength $ports] > 0} {
    set_${direction}_delay -clock clk_i -min $min $ports
    set_${direction}_delay -clock clk_i -max $max $ports
    foreach port $ports {
      set okr_constrained([get_full_name $port]) 1
    }
  }
}

# LINK PORTS
# The link layer registers both directions at its side of the pins, so its
# clock-to-output and the wire to the port take a fifth of the cycle each way.
# Every link output, tx valid included, leaves a register, so no path runs from
# a link input to a link output.
okr_delay input $input_min 500 {rx_flit_i tx_credit_i link_up_i}
okr_delay output -10 500 {rx_credit_o tx_flit_o ready_o}

# TILE ARRAY
# Row and column wires, credits and congestion levels are registered by the
# receiving tile, so the cycle is split evenly between the sending tile and the
# wire plus the receiving tile. The same holds for the CSR tree, which is
# registered at the CSR block and spans the array.
okr_delay input $input_min 1250 {row_i row_credit_i col_i col_credit_i col_levels_i row_vecs_i}
okr_delay output -10 1250 {row_o row_credit_o col_o col_credit_o level_o col_vec_o}
okr_delay input $input_min 1250 {gcfg_i csr_req_i log_pop_i}
okr_delay output -10 1250 {csr_rsp_o log_o log_lost_o cause_seen_o}
okr_delay output -10 1250 {gcfg_o req_o log_pop_o}
okr_delay input $input_min 1250 {rsp_i log_i log_lost_i cause_seen_i}

# UNITS OF A TILE
# These apply only where a unit is laid out alone. A signal between two units may
# pass through logic on both sides, so the cycle is split evenly between them. The
# CSR request and response of the port registers are the CSR tree's own signals.
okr_delay input $input_min 1250 {route_rsp_i free_i ibuf_empty_i tx_discard_busy_i}
okr_delay output -10 1250 {route_req_o wr_o rel_o disc_o rx_session_o events_o err_o}
okr_delay input $input_min 1250 {wr_i rel_i disc_i}
okr_delay output -10 1250 {free_o empty_o occupancy_o free_count_o}
okr_delay input $input_min 1250 {free_residue_i residue_count_i session_start_i}
okr_delay output -10 1250 {free_residue_o residue_count_o session_start_o}
okr_delay input $input_min 1250 {cong_i req_i tbl_wr_i tbl_rd_i}
okr_delay output -10 1250 {rsp_o tbl_rd_valid_o tbl_rd_data_o busy_o}
okr_delay input $input_min 1250 {credits_used_i col_occupancy_i}
okr_delay output -10 1250 {levels_o}
okr_delay output -10 1250 {credits_used_o col_occupancy_o tx_session_o tx_discard_busy_o drain_o}
okr_delay input $input_min 1250 {events_i err_i status_i tbl_rd_valid_i tbl_rd_data_i}
okr_delay output -10 1250 {credit_o flit_o}
okr_delay output -10 1250 {cfg_o tbl_wr_o tbl_rd_o}

# SWITCH ALLOCATOR
# The allocator's path from the row buffers' heads to the grants is about 35 levels,
# so these ports are budgeted by what lies on each side. The heads leave the head
# registers of the row buffer with no logic after them, which leaves a clock-to-output
# and the wire across the switch (300 ps). A grant passes the row buffer's VC decode
# and head select, about 10 levels, before its registers (600 ps). The column grants
# go straight into the crossbar's select registers.
okr_delay input $input_min 300 {head_valid_i head_side_i head_key_i}
okr_delay output -10 2200 {head_valid_o head_side_o head_key_o}
okr_delay output -10 600 {grant_o grant_vc_o}
okr_delay input $input_min 1900 {grant_i grant_vc_i}
okr_delay output -10 300 {col_grant_o}

# The timestamp and the port configuration come straight from registers of the
# tile, so only a clock-to-output and the wire across the tile remain.
okr_delay input $input_min 500 {now_i cfg_i}

# COORDINATES
# They are tied to constants at the top and never switch.
okr_delay input $input_min 1250 {my_row_i my_col_i port_num_i}
set okr_coordinates [get_ports -quiet {my_row_i my_col_i port_num_i}]
if {[llength $okr_coordinates] > 0} {
  set_false_path -from $okr_coordinates
}

# RESET
# Release passes one flop per level: the synchronizer at the top, a stage at the input of
# each tile and of the CSR block, and a stage at the input of each unit. So rst_ni of a
# block reaches only reset stage flops, which is checked here, and its budget covers the
# stage before it, across the array or across the tile. The tree behind a unit's own stage
# lies wholly inside the unit and is timed by its layout.
foreach pin [get_pins -quiet -of_objects [get_nets -quiet rst_ni]] {
  if {![string match *u_reset_* [get_full_name $pin]]} {
    error "rst_ni reaches [get_full_name $pin], which is not a reset stage"
  }
}
okr_delay input $input_min 1250 {rst_ni}

# At the top, rst_ni is asynchronous and reaches only the two flops of the synchronizer,
# so it is not timed.
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# APB AND INTERRUPT
# The APB master drives and samples the bus from registers behind its own
# interconnect, which takes two fifths of the cycle each way. The interrupt
# controller registers irq_o in the same way.
okr_delay input $input_min 1000 {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}
okr_delay output -10 1000 {prdata_o pready_o pslverr_o irq_o}

# PORT CHECK
# A port that no group names would go untimed, so it stops the flow.
set okr_missing {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  if {![info exists okr_constrained($name)]} {
    lappend okr_missing $name
  }
}
if {[llength $okr_missing] > 0} {
  error "ports without input or output delays: [lrange $okr_missing 0 19]"
}
