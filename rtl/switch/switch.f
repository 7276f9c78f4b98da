rtl/switch/okr_sw_arb.sv
rtl/switch/okr_row_buf.sv
rtl/switch/okr_sw_alloc.sv
rtl/switch/okr_switch.sv
