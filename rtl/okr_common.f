+incdir+rtl/common
rtl/pkg/okr_pkg.sv
rtl/common/okr_reset_sync.sv
rtl/common/okr_rr_arb.sv
rtl/common/okr_fifo.sv
rtl/common/okr_ram_1rw.sv
rtl/common/okr_ram_1r1w.sv
