# ============================================================================
# Makefile  Lint, test, elaboration, models, proofs, mutants and flow
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
RTL_DIR    ?= rtl
JOBS       ?= 4

# Build combinations as TRACK_ALL_GPRS, STACK_CACHE, FED
COMBOS     := 111 110 101 100 011 010 001 000


.PHONY: ci lint test elab model formal mutants synth pnr regs regs-check clean

ci: lint test elab mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: regs-check
	@set -e; for c in $(COMBOS); do \
	  p="-GTRACK_ALL_GPRS=$${c:0:1} -GSTACK_CACHE=$${c:1:1} -GFED=$${c:2:1}"; \
	  echo "lint $$c verilator"; \
	  verilator --lint-only -Wall --top-module wd_lsu $$p -F $(RTL_DIR)/wd_lsu.f; \
	  echo "lint $$c slang"; \
	  slang --quiet --top wd_lsu $$p -F $(RTL_DIR)/wd_lsu.f; \
	done
	@echo "lint: 8 builds clean"

regs:
	python3 scripts/regs.py

regs-check:
	python3 scripts/regs.py --check

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

test:
	bash scripts/run_tests.sh

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------

elab:
	@printf '%s\n' $(COMBOS) | xargs -P 4 -I{} bash scripts/elab.sh {}

# ----------------------------------------------------------------------------
# Outside CI
# ----------------------------------------------------------------------------

model:
	bash dv/protocol/run.sh

formal:
	bash dv/formal/run.sh

mutants:
	python3 scripts/mutants.py run

synth:
	bash syn/run.sh synth

pnr:
	bash syn/run.sh pnr

clean:
	rm -rf $(BUILD)
