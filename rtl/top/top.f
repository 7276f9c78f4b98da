rtl/top/okr_tile.sv
rtl/top/okr_router.sv
