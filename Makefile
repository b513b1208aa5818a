# ============================================================================
# Makefile  Lint, test, elaboration, coverage, proofs, mutants and flow
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
RTL_DIR    ?= rtl
NPROC      := $(shell nproc)

# Verilator C++ jobs per build, and builds side by side
JOBS           ?= 2
BUILD_PARALLEL ?= $(shell echo $$(( $(NPROC) / $(JOBS) > 0 ? $(NPROC) / $(JOBS) : 1 )))

# Each elaboration holds the whole design, near 5 GB, so at most three run at once
ELAB_JOBS      ?= $(shell n=$(NPROC); echo $$(( n < 3 ? n : 3 )))

# Build combinations as TRACK_ALL_GPRS, STACK_CACHE, FED
COMBOS     := 111 110 101 100 011 010 001 000

# Every Verilator build goes through the compiler cache
export JOBS BUILD_PARALLEL
export BUILD          := $(abspath $(BUILD))
export OBJCACHE       := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR     ?= $(BUILD)/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := include_file_mtime,include_file_ctime,pch_defines,time_macros

.PHONY: ci lint test elab coverage formal formal-pair mutants regress model synth pnr regs regs-check clean

# Every stage runs even when an earlier one fails, so that one run reports all.
# Coverage follows the tests and merges the databases they leave.
ci:
	@status=0; \
	TIMEFORMAT="ci stage %R s wall, %U s user, %S s system"; \
	for target in lint elab test coverage formal mutants; do \
	  echo "ci stage $$target"; \
	  time $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: regs-check
	@$(MAKE) --no-print-directory -j$(NPROC) --output-sync=target $(addprefix lint-,$(COMBOS))
	@echo "lint: 8 builds clean"

lint-%:
	@c=$*; p="-GTRACK_ALL_GPRS=$${c:0:1} -GSTACK_CACHE=$${c:1:1} -GFED=$${c:2:1}"; \
	verilator --lint-only -Wall --top-module wd_lsu $$p -F $(RTL_DIR)/wd_lsu.f && \
	slang --quiet --top wd_lsu $$p -F $(RTL_DIR)/wd_lsu.f && \
	echo "lint $$c: verilator and slang clean"

regs:
	python3 scripts/regs.py

regs-check:
	python3 scripts/regs.py --check

# ----------------------------------------------------------------------------
# Tests and coverage
# ----------------------------------------------------------------------------

test:
	bash scripts/run_tests.sh

coverage:
	python3 scripts/coverage.py

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------

elab:
	@$(MAKE) --no-print-directory -j$(ELAB_JOBS) --output-sync=target $(addprefix elab-,$(COMBOS))

elab-%:
	@bash scripts/elab.sh $*

# ----------------------------------------------------------------------------
# Proofs and mutants
# ----------------------------------------------------------------------------

formal:
	bash dv/formal/run.sh

formal-pair:
	bash dv/formal/run.sh pair

mutants:
	python3 scripts/mutants.py run

regress:
	bash dv/scripts/wd_regress.sh

# ----------------------------------------------------------------------------
# Outside CI
# ----------------------------------------------------------------------------

model:
	bash dv/protocol/run.sh

synth:
	bash syn/run.sh synth

pnr:
	bash syn/run.sh pnr

clean:
	rm -rf $(BUILD)
