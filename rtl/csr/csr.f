rtl/csr/okr_err_log.sv
rtl/csr/okr_csr.sv
rtl/csr/okr_port_csr.sv
