OKR_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
OKR_ROOT := $(abspath $(OKR_SYN_DIR)/..)

# VARIANT
OKR_BUILD ?= dragonfly
OKR_ROWS ?= 8
OKR_COLS ?= 8

ifeq ($(OKR_BUILD),dragonfly)
  OKR_BUILD_PARAM := okr_pkg::BuildDragonfly
else ifeq ($(OKR_BUILD),clos)
  OKR_BUILD_PARAM := okr_pkg::BuildClos
else
  $(error OKR_BUILD must be dragonfly or clos, not '$(OKR_BUILD)')
endif

export PLATFORM = asap7
export DESIGN_NAME ?= okr_tile
export FLOW_VARIANT = $(OKR_BUILD)_$(OKR_ROWS)x$(OKR_COLS)

# SOURCES
# Files come from the project's file lists, so that synthesis reads exactly what lint reads.
OKR_FILE_LISTS := $(OKR_ROOT)/rtl/okr_common.f \
  $(addprefix $(OKR_ROOT)/,$(shell sed -n 's/^-f[[:space:]]*//p' $(OKR_ROOT)/rtl/okr_router.f))
export VERILOG_FILES = $(addprefix $(OKR_ROOT)/,$(shell cat $(OKR_FILE_LISTS) | grep -v '^[-+/]' | grep .))
export VERILOG_INCLUDE_DIRS = $(OKR_ROOT)/rtl/common
export SYNTH_HDL_FRONTEND = slang
export VERILOG_TOP_PARAMS = Build $(OKR_BUILD_PARAM) NumRows $(OKR_ROWS) NumCols $(OKR_COLS)
export SDC_FILE = $(OKR_SYN_DIR)/okr.sdc

# RAM MACROS
# The RAM wrappers map every array over 4096 bits onto these macros.
export VERILOG_DEFINES ?= -D OKR_ASAP7_MACROS
OKR_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x32 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(OKR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(OKR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Synthesis maps to the slow corner, and layout checks the slow and the fast corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# SYNTHESIS
# The units of the tile stay modules so that their cells can be counted, and
# everything below them is flattened into them.
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 0
OKR_UNITS = u_ingress:okr_ingress u_inbuf:okr_inbuf u_route:okr_route \
  u_congestion:okr_congestion u_switch:okr_switch u_output:okr_output u_port_csr:okr_port_csr
export SYNTH_KEEP_MODULES ?= $(foreach unit,$(OKR_UNITS),$(word 2,$(subst :, ,$(unit)))$$okr_tile.$(word 1,$(subst :, ,$(unit))))

# LAYOUT
export MACRO_PLACE_HALO = 2 2
