dv/unit/okr_unit_pkg.sv
dv/unit/ibuf/okr_ibuf_model_pkg.sv
dv/unit/ibuf/tb_ibuf.sv
