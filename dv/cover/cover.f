+define+OKR_RACE_MONITORS
dv/cover/okr_race_pkg.sv
dv/cover/okr_ingress_cover.sv
dv/cover/okr_rx_acct_cover.sv
dv/cover/okr_inbuf_cover.sv
dv/cover/okr_route_cover.sv
dv/cover/okr_tx_credit_cover.sv
dv/cover/okr_out_vc_cover.sv
dv/cover/okr_output_cover.sv
dv/cover/okr_rr_arb_cover.sv
dv/cover/okr_sw_arb_cover.sv
dv/cover/okr_link_arb_cover.sv
dv/cover/okr_csr_cover.sv
dv/cover/okr_port_csr_cover.sv
dv/cover/okr_err_log_cover.sv
dv/cover/okr_cover_bind.sv
