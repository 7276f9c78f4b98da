rtl/output/okr_col_buf.sv
rtl/output/okr_tx_credit.sv
rtl/output/okr_tx_wdog.sv
rtl/output/okr_out_vc_alloc.sv
rtl/output/okr_link_arb.sv
rtl/output/okr_tx_queue.sv
rtl/output/okr_output.sv
