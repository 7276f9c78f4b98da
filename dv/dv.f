+incdir+dv/tb
dv/tlm/okr_tlm_pkg.sv
dv/tlm/okr_sb_pkg.sv
dv/bfm/okr_bfm_pkg.sv
dv/bfm/okr_rx_bfm.sv
dv/bfm/okr_tx_bfm.sv
dv/bfm/okr_apb_bfm.sv
dv/tb/tb_router.sv
