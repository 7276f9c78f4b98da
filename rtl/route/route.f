rtl/route/okr_secded_enc.sv
rtl/route/okr_secded_dec.sv
rtl/route/okr_route_table.sv
rtl/route/okr_route_store.sv
rtl/route/okr_route_hash.sv
rtl/route/okr_route_pick.sv
rtl/route/okr_route.sv
rtl/route/okr_congestion.sv
