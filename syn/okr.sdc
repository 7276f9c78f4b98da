# CLOCK
set clk_period 2500
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The same file serves the tile and the router, so each group is applied to the
# ports of that group that exist in the block being read. Delays are in ps. Every
# minimum input delay is a sending register's fastest clock-to-output with no wire
# credited, and every minimum output delay of -10 makes the path inside the block
# cover a receiving register's hold time.
proc okr_delay {direction min max names} {
  set ports [get_ports -quiet $names]
  if {[llength $ports] > 0} {
    set_${direction}_delay -clock clk_i -min $min $ports
    set_${direction}_delay -clock clk_i -max $max $ports
  }
}

# LINK PORTS
# The link layer registers both directions at its side of the pins, so its
# clock-to-output and the wire to the port take a fifth of the cycle each way.
okr_delay input 20 500 {rx_flit_i tx_credit_i link_up_i}
okr_delay output -10 500 {rx_credit_o tx_flit_o ready_o}

# TILE ARRAY
# Row and column wires, credits and congestion levels are registered by the
# receiving tile, so the cycle is split evenly between the sending tile and the
# wire plus the receiving tile. The same holds for the CSR tree, which is
# registered at the CSR block and spans the array.
okr_delay input 20 1250 {row_i row_credit_i col_i col_credit_i col_levels_i row_vecs_i}
okr_delay output -10 1250 {row_o row_credit_o col_o col_credit_o level_o col_vec_o}
okr_delay input 20 1250 {gcfg_i csr_req_i log_pop_i}
okr_delay output -10 1250 {csr_rsp_o log_o log_lost_o cause_seen_o}

# COORDINATES
# They are tied to constants at the top and never switch.
okr_delay input 20 1250 {my_row_i my_col_i port_num_i}
set okr_coordinates [get_ports -quiet {my_row_i my_col_i port_num_i}]
if {[llength $okr_coordinates] > 0} {
  set_false_path -from $okr_coordinates
}

# RESET
# A tile's reset comes from the synchronizer register at the top, across the array.
# In the block that holds the synchronizer, rst_ni is asynchronous and reaches only
# the synchronizer, so it is not timed.
okr_delay input 20 1250 {rst_ni}
if {[llength [get_cells -quiet u_reset_sync*]] > 0} {
  set_false_path -from [get_ports rst_ni]
}

# APB AND INTERRUPT
# The APB master drives and samples the bus from registers behind its own
# interconnect, which takes two fifths of the cycle each way. The interrupt
# controller registers irq_o in the same way.
okr_delay input 20 1000 {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i}
okr_delay output -10 1000 {prdata_o pready_o pslverr_o irq_o}
