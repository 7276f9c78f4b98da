dv/unit/okr_unit_pkg.sv
dv/unit/swout/okr_swout_model_pkg.sv
dv/unit/swout/tb_swout.sv
