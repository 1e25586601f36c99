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
PYTHON    ?= python3
TESTS     ?=

.PHONY: all lint test test-long elab ci sim-one sim-elab mutants formal clean tool-check

all: lint test elab

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

# slang runs its default warning set as errors. Its pedantic groups (sign
# conversion, operand-width mismatch, useless casts) stay off, because the
# arithmetic widens and narrows operands on purpose with explicit casts.
lint:
	verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/common/macros.f -f $(RTL_LIST) --top-module $(TOP)
	slang -f rtl/common/macros.f -f $(RTL_LIST) --top $(TOP) -Werror -q

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

test:
	$(PYTHON) scripts/run_tests.py --jobs $(JOBS) $(TESTS)

# Full-length scenario runs that stay outside CI
test-long:
	$(PYTHON) scripts/run_tests.py --long --jobs $(JOBS) --timeout 1800

sim-one:
	@mkdir -p $(BUILD)/sim/$(TEST)
	$(SIM_CMD)

sim-elab:
	$(SIM_ELAB_CMD)

# ----------------------------------------------------------------------------
# Coverage: line and branch coverage of rtl/ from every test folder
# ----------------------------------------------------------------------------

.PHONY: coverage

coverage:
	$(PYTHON) scripts/coverage.py --jobs $(JOBS) $(TESTS)

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------

formal:
	bash formal/run.sh

# ----------------------------------------------------------------------------
# Mutants: one-line faults of dv/mutants/mutants.tsv, each run on a copy
# ----------------------------------------------------------------------------

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

elab:
	$(ELAB_CMD)

ci: lint test elab mutants formal coverage

# Commands that no distribution package provides. A missing one fails CI.
OPEN_TOOL_COMMANDS = slang verible-verilog-format sby eqy yices-smt2 bitwuzla yosys-abc

tool-check:
	@missing=""; \
	for tool in $(TOOL_COMMANDS) $(OPEN_TOOL_COMMANDS); do \
	  command -v $$tool >/dev/null || missing="$$missing $$tool"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing tools, provided by no package:$$missing"; exit 1; fi

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Synthesis, layout and equivalence (release steps, outside CI)
# ----------------------------------------------------------------------------

include syn/flow.mk
include tools/synth.mk

.PHONY: synth pnr equiv

synth:
	@$(SYNTH_CMD)

# A plain make pnr lays out every run of syn/flow.mk, PNR_PARALLEL at a
# time, then synthesizes the whole design, runs its netlist at gate level
# and writes one table. UNIT=<run> on the command line lays out that run
# alone. UNIT from the environment is not taken, so that a stale export
# cannot turn the release into one run without a table.
PNR_PARALLEL ?= 3
PNR_THREADS  ?= $(JOBS)

ifeq ($(origin UNIT),command line)
pnr:
	@$(PNR_CMD)
else
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -O -j$(PNR_PARALLEL) $(PNR_UNITS:%=pnr-run-%) || status=1; \
	$(MAKE) --no-print-directory synth || status=1; \
	$(MAKE) --no-print-directory -k gate-sim gate-xstart || status=1; \
	$(PNR_TABLE_CMD) || status=1; \
	exit $$status
endif

pnr-run-%:
	@$(MAKE) --no-print-directory pnr UNIT=$* JOBS=$(PNR_THREADS)

equiv:
	@$(EQUIV_CMD)

# ----------------------------------------------------------------------------
# Gate-level runs of the synthesized netlist (release steps, outside CI)
# ----------------------------------------------------------------------------

include tools/gate.mk

.PHONY: gate-sim gate-xstart

gate-sim:
	@$(GATE_SIM_CMD)

gate-xstart:
	@$(GATE_XSTART_CMD)
