# ============================================================================
# Makefile : lint, tests and elaboration of amr_ofdm_rx
# ============================================================================

include tools/tools.mk

SHELL     := /bin/bash
TOP       := amr_ofdm_rx
RTL_LIST  := rtl/amr_ofdm_rx.f
BUILD     := build
JOBS      ?= $(shell nproc)
SEED      ?= 1
TESTS     ?=

.PHONY: all lint test elab ci sim-one mutants clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f $(RTL_LIST) --top-module $(TOP)
	slang -f $(RTL_LIST) --top $(TOP) -Weverything -Wno-unused-but-set-variable -q

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(TESTS)

sim-one:
	@mkdir -p $(BUILD)/sim/$(TEST)
	$(SIM_CMD)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	$(ELAB_CMD)

ci: lint test elab

clean:
	rm -rf $(BUILD)
