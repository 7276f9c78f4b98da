# Okeechobee-RTR build targets. Every tool runs from the repository root.

BUILDS     := 0 1
BUILD_NAME_0 := dragonfly
BUILD_NAME_1 := clos
RTL_F      := -f rtl/okr_common.f -f rtl/okr_router.f
JOBS       ?= $(shell nproc)
ONLY       ?=
SEEDS      ?=

.PHONY: ci lint test accept elab formal coverage mutants synth pnr gls gls_test gls_reset clean

CI_MUTANT_SKIP ?=

ci: lint test
	$(MAKE) coverage
	$(MAKE) elab formal
	$(MAKE) mutants MUTANT_SKIP="$(CI_MUTANT_SKIP)"

# LINT
# Verilator takes many minutes on the flat radix-64 router, so it checks the radix-64 tile and the
# radix-4 router. slang reads the radix-64 router whole.
# The radix-4 router is linted with the RAM read model of the test builds, the tile without it.
lint:
	@for b in $(BUILDS); do \
	  v=okr_pkg::Build$$( [ $$b = 1 ] && echo Clos || echo Dragonfly ); \
	  echo "verilator -Wall: okr_tile 8x8 and okr_router 2x2, Build=$$b"; \
	  verilator --lint-only -Wall $(RTL_F) lint/verilator.vlt --top-module okr_tile \
	    -GBuild=$$b -GNumRows=8 -GNumCols=8 || exit 1; \
	  verilator --lint-only -Wall $(RTL_F) lint/verilator.vlt --top-module okr_router \
	    -GBuild=$$b -GNumRows=2 -GNumCols=2 +define+OKR_RAM_X_UNREAD || exit 1; \
	  echo "slang: okr_router 8x8, Build=$$b"; \
	  slang -q $(RTL_F) --top okr_router -G Build=$$v -G NumRows=8 -G NumCols=8 || exit 1; \
	done

# TEST
# The testbenches are built with line coverage and the cover points of dv/cover, for make coverage.
test:
	python3 scripts/run_tests.py --jobs $(JOBS) --coverage $(if $(ONLY),--only '$(ONLY)') \
	  $(if $(SEEDS),--seeds $(SEEDS))

# COVERAGE
# Merges the coverage data of the tests of the last make test that passed and are not marked xfail,
# and checks it against the targets. It builds and runs nothing, so after make test ONLY=... it
# reports on that subset.
COVERAGE_STRICT ?= 1

coverage:
	python3 scripts/coverage.py --out build/test $(if $(filter 0,$(COVERAGE_STRICT)),--report-only)

# ACCEPT
# The acceptance runs at radix 64, outside CI. Each run must end within an hour.
accept:
	python3 scripts/run_tests.py --list dv/accept.list --out build/accept --jobs $(JOBS) --timeout 3600 \
	  $(if $(ONLY),--only '$(ONLY)')

# ELAB
# The radix-64 router is read as its tile plus the top with the tile as a black box, because a flat
# read takes over 12 GB. The radix-4 router is also read flat.
elab:
	@for b in $(BUILDS); do \
	  scripts/elab.sh okr_tile $$b 8 8 && \
	  scripts/elab.sh okr_router $$b 8 8 okr_tile && \
	  scripts/elab.sh okr_router $$b 2 2 || exit 1; \
	done

clean:
	rm -rf build

# FORMAL
# SymbiYosys tasks at radix 4, one line each. An undecided or timed-out proof fails the target.
FORMAL_OUT     ?= build/formal
FORMAL_TIMEOUT ?= 600
formal:
	formal/run.sh $(FORMAL_OUT) $(FORMAL_TIMEOUT) $(JOBS)

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy and run against its test.
MUTANT_UNITS ?=
MUTANT_SKIP  ?=
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS) --parallel $(JOBS) --coverage \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_SKIP),--skip $(MUTANT_SKIP))

# SYNTH
# The radix-64 router is synthesized in the OpenROAD flow on ASAP7 as one tile, with its
# units kept as modules, and as the glue with every tile a black box. OpenSTA then times
# the tile, and the glue with 64 instances of the tile's timing model, at the slow corner.
SYN_WORK   ?= $(CURDIR)/build/syn
SYN_BUILDS ?= dragonfly clos
SYN_FLOW    = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              WORK_HOME=$(SYN_WORK) NUM_CORES=2

.PHONY: synth
synth:
	@status=0; \
	for b in $(SYN_BUILDS); do \
	  v=$${b}_8x8; \
	  results=$(SYN_WORK)/results/asap7; \
	  reports=$(SYN_WORK)/reports/asap7; \
	  $(SYN_FLOW) DESIGN_CONFIG=syn/tile.mk OKR_BUILD=$$b synth || exit 1; \
	  $(SYN_FLOW) DESIGN_CONFIG=syn/top.mk OKR_BUILD=$$b $$results/okr_router/$$v/1_2_yosys.v || exit 1; \
	  for m in tile router; do \
	    OKR_STA_MODE=$$m OKR_SDC=syn/okr.sdc OKR_REPORT_DIR=$$reports/sta/$$v \
	      OKR_TILE_NETLIST=$$results/okr_tile/$$v/1_2_yosys.v \
	      OKR_TOP_NETLIST=$$results/okr_router/$$v/1_2_yosys.v \
	      sta -no_init -no_splash -exit syn/sta.tcl > $$reports/sta_$${m}_$$v.log 2>&1 \
	      || { echo "synth: OpenSTA failed, see $$reports/sta_$${m}_$$v.log"; exit 1; }; \
	  done; \
	  echo "SYNTH $$b 8x8"; \
	  python3 syn/report.py --sta-dir $$reports/sta/$$v \
	    --tile-stat $$reports/okr_tile/$$v/synth_stat.txt \
	    --tile-netlist $$results/okr_tile/$$v/1_2_yosys.v \
	    --glue-stat $$reports/okr_router/$$v/synth_stat.txt \
	    --glue-netlist $$results/okr_router/$$v/1_2_yosys.v || status=1; \
	done; \
	exit $$status

# PNR
# The radix-16 router (4 by 4 tiles) is laid out unit by unit on ASAP7 from one
# configuration (syn/pnr.mk) and one SDC, and each block is run from a clean start.
# Only the blocks that take the build as a parameter are laid out again for Clos.
PNR_WORK   ?= $(CURDIR)/build/pnr
PNR_BUILDS ?= dragonfly clos
PNR_BLOCKS_dragonfly = port_csr congestion ingress route output inbuf row_buf sw_alloc csr
PNR_BLOCKS_clos      = ingress route output csr
PNR_CORES  ?= 3
PNR_FLOW    = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) DESIGN_CONFIG=syn/pnr.mk

pnr:
	@status=0; \
	mkdir -p $(PNR_WORK); \
	$(foreach v,$(PNR_BUILDS),for b in $(or $(PNR_BLOCKS),$(PNR_BLOCKS_$(v))); do \
	  echo "pnr: $(v) $$b"; \
	  $(PNR_FLOW) OKR_BUILD=$(v) OKR_BLOCK=$$b clean_all > /dev/null; \
	  $(PNR_FLOW) OKR_BUILD=$(v) OKR_BLOCK=$$b finish > $(PNR_WORK)/$(v)_$$b.log 2>&1 \
	    || { echo "pnr: the flow failed for $(v) $$b, see $(PNR_WORK)/$(v)_$$b.log"; status=1; }; \
	done; \
	python3 syn/pnr_report.py --work $(PNR_WORK) --variant $(v)_4x4 \
	  $(or $(PNR_BLOCKS),$(PNR_BLOCKS_$(v))) || status=1;) \
	exit $$status

# GATE LEVEL
# The radix-4 router is synthesized flat onto ASAP7 cells and RAM macros. gls_test runs one router
# test with traffic on that netlist in Verilator, and gls_reset starts it from unknown
# values in Icarus and checks that every control output is known after reset.
# gls_test verilates each unit of the netlist as its own library, because Verilator took 1 GB
# for the 25,000 cells of one input buffer and the netlist has 500,000. The units are built in
# parallel, by JOBS or by the jobserver of make -j. It simulates the flops from
# dv/gls/okr_gls_flops.v, which it first compares with the PDK's models in Icarus.
GLS_WORK    ?= $(CURDIR)/build/gls
GLS_BUILD   ?= dragonfly
GLS_TEST    ?= random
GLS_SEED    ?= 1
GLS_VARIANT  = $(if $(filter clos,$(GLS_BUILD)),1,0)
GLS_NETLIST  = $(GLS_WORK)/okr_router_$(GLS_BUILD)_2x2.v
GLS_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MODELS   = $(shell cat rtl/common/asap7_models/asap7_models.f)
GLS_SEQ      = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*SEQ_RVT*.v)
GLS_BLOCKS   = okr_ingress okr_inbuf okr_route okr_switch okr_output okr_port_csr
GLS_FLAGS    = +incdir+rtl/common -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique

gls: gls_test gls_reset

$(GLS_NETLIST):
	mkdir -p $(GLS_WORK)
	OKR_BUILD_PARAM=okr_pkg::Build$(if $(filter clos,$(GLS_BUILD)),Clos,Dragonfly) \
	  OKR_GLS_OUT=$(GLS_WORK)/okr_router_synth_$(GLS_BUILD).v TMPDIR=/tmp \
	  yosys -q -l $(GLS_WORK)/synth_$(GLS_BUILD).log -c syn/gls_synth.tcl > /dev/null \
	  || { echo "gls: synthesis failed, see $(GLS_WORK)/synth_$(GLS_BUILD).log"; exit 1; }
	sed 's/^module okr_router(/module okr_router_netlist(/' $(GLS_WORK)/okr_router_synth_$(GLS_BUILD).v > $@
	grep -q '^module okr_router_netlist(' $@

gls_test: $(GLS_NETLIST)
	for m in pdk model; do \
	  iverilog -g2012 -o $(GLS_WORK)/flops_$$m.vvp -s tb_gls_flops dv/gls/tb_gls_flops.sv \
	    $$([ $$m = pdk ] && echo $(GLS_SEQ) || echo dv/gls/okr_gls_flops.v) > $(GLS_WORK)/flops_$$m.build.log 2>&1 \
	    && vvp -n $(GLS_WORK)/flops_$$m.vvp > $(GLS_WORK)/flops_$$m.log 2>&1 \
	    || { echo "gls_test: flop check failed, see $(GLS_WORK)/flops_$$m.build.log"; exit 1; }; \
	done
	grep '^FLOPS' $(GLS_WORK)/flops_model.log
	cmp $(GLS_WORK)/flops_pdk.log $(GLS_WORK)/flops_model.log
	+python3 dv/gls/verilate_netlist.py --netlist $(GLS_NETLIST) --out $(GLS_WORK)/test_$(GLS_BUILD) \
	  --jobs $(JOBS) $(addprefix --block ,$(GLS_BLOCKS)) $(addprefix --flag=,$(GLS_FLAGS)) \
	  $(addprefix --source ,$(GLS_MODELS) $(filter-out $(GLS_SEQ),$(GLS_CELLS)) dv/gls/okr_gls_flops.v) -- \
	  --main --exe --timing --assert -o tb --top-module tb_router -GBuild=$(GLS_VARIANT) -GNumRows=2 -GNumCols=2 \
	  +incdir+rtl/common rtl/pkg/okr_pkg.sv -f dv/dv.f dv/gls/okr_router_gls.sv \
	  > $(GLS_WORK)/test_$(GLS_BUILD).build.log 2>&1 \
	  || { echo "gls_test: build failed, see $(GLS_WORK)/test_$(GLS_BUILD).build.log"; exit 1; }
	$(GLS_WORK)/test_$(GLS_BUILD)/top/tb +test=$(GLS_TEST) +seed=$(GLS_SEED) +verilator+rand+reset+2 \
	  +verilator+seed+$$(( $(GLS_SEED) + 1 )) > $(GLS_WORK)/test_$(GLS_BUILD).log 2>&1; \
	  code=$$?; grep '^TEST \|^METRIC' $(GLS_WORK)/test_$(GLS_BUILD).log; \
	  [ $$code -eq 0 ] && grep -q '^TEST PASSED' $(GLS_WORK)/test_$(GLS_BUILD).log \
	  && ! grep -q '^TEST FAILED' $(GLS_WORK)/test_$(GLS_BUILD).log

gls_reset: $(GLS_NETLIST)
	iverilog -g2012 -I rtl/common -o $(GLS_WORK)/reset_$(GLS_BUILD).vvp -s tb_gls_reset \
	  dv/gls/tb_gls_reset.sv $(GLS_NETLIST) $(GLS_MODELS) $(GLS_CELLS) \
	  > $(GLS_WORK)/reset_$(GLS_BUILD).build.log 2>&1 \
	  || { echo "gls_reset: build failed, see $(GLS_WORK)/reset_$(GLS_BUILD).build.log"; exit 1; }
	vvp -n $(GLS_WORK)/reset_$(GLS_BUILD).vvp > $(GLS_WORK)/reset_$(GLS_BUILD).log 2>&1; \
	  code=$$?; grep '^TEST \|^UNKNOWN' $(GLS_WORK)/reset_$(GLS_BUILD).log; \
	  [ $$code -eq 0 ] && grep -q '^TEST PASSED' $(GLS_WORK)/reset_$(GLS_BUILD).log \
	  && ! grep -q '^TEST FAILED' $(GLS_WORK)/reset_$(GLS_BUILD).log
