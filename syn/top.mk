export DESIGN_NAME = okr_router
include $(dir $(lastword $(MAKEFILE_LIST)))tile.mk

# The tiles are synthesized alone, and the glue holds no RAM.
export SYNTH_BLACKBOXES = okr_tile
export VERILOG_DEFINES =
export SYNTH_KEEP_MODULES =
