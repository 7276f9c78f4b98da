dv/unit/okr_unit_pkg.sv
dv/unit/route/okr_route_model_pkg.sv
dv/unit/route/tb_route.sv
