# Okeechobee-RTR build targets. Every tool runs from the repository root.

BUILDS     := 0 1
BUILD_NAME_0 := dragonfly
BUILD_NAME_1 := clos
RTL_F      := -f rtl/okr_common.f -f rtl/okr_router.f
JOBS       ?= $(shell nproc)
ONLY       ?=

.PHONY: ci lint test elab mutants clean

ci: lint test elab

# LINT
# Verilator takes many minutes on the flat radix-64 router, so it checks the radix-64 tile and the
# radix-4 router. slang reads the radix-64 router whole.
lint:
	@for b in $(BUILDS); do \
	  v=okr_pkg::Build$$( [ $$b = 1 ] && echo Clos || echo Dragonfly ); \
	  echo "verilator -Wall: okr_tile 8x8 and okr_router 2x2, Build=$$b"; \
	  verilator --lint-only -Wall $(RTL_F) lint/verilator.vlt --top-module okr_tile \
	    -GBuild=$$b -GNumRows=8 -GNumCols=8 || exit 1; \
	  verilator --lint-only -Wall $(RTL_F) lint/verilator.vlt --top-module okr_router \
	    -GBuild=$$b -GNumRows=2 -GNumCols=2 || exit 1; \
	  echo "slang: okr_router 8x8, Build=$$b"; \
	  slang -q $(RTL_F) --top okr_router -G Build=$$v -G NumRows=8 -G NumCols=8 || exit 1; \
	done

# TEST
test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(if $(ONLY),--only '$(ONLY)')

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

# MUTANTS
# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy and run against its test.
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)
