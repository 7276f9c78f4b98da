rtl/inbuf/okr_free_list.sv
rtl/inbuf/okr_inbuf_walker.sv
rtl/inbuf/okr_inbuf_sched.sv
rtl/inbuf/okr_inbuf.sv
