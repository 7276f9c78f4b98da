dv/tlm/okr_tlm_pkg.sv
dv/unit/okr_unit_pkg.sv
dv/bfm/okr_apb_bfm.sv
dv/unit/regs/tb_regs.sv
dv/unit/regs/okr_regs_dpi.c
