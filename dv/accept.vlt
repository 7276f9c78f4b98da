`verilator_config
// The tile library's wrapper makes every tile output depend on every tile input, so the row and
// column wiring between tiles forms loops. Verilator settles them by iteration.
lint_off -rule UNOPTFLAT -file "*/okr_tile_wrapper.sv"
