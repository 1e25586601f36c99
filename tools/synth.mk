# ============================================================================
# synth.mk : commands of synthesis, layout and equivalence
# ============================================================================

# UNIT names the block, UNIT_TOP its module, SYNTH_DIR and PNR_DIR its
# build folders. The libraries and file lists come from syn/flow.mk.
UNIT          ?= amr_ofdm_rx
UNIT_TOP       = $(call unit_module,$(UNIT))
SYNTH_DIR      = $(BUILD)/synth/$(UNIT)
PNR_DIR        = $(BUILD)/pnr/$(UNIT)
PNR_NETLIST    = $(CURDIR)/$(PNR_DIR)/syn/$(UNIT_TOP).v
PNR_RESULTS    = $(PNR_DIR)/results/asap7/$(UNIT)/base
FLOW_HOME     ?= /opt/orfs/flow

# ============================================================================
# Synthesis
# ============================================================================

SYNTH_ENV      = SYN_TOP=$(UNIT_TOP) \
                 SYN_SDC=syn/amr_block.sdc \
                 SYN_CELL_LIBS="$(SLOW_CELL_LIBS)" \
                 SYN_MACRO_LIBS="$(MACRO_LIBS)" \
                 SYN_DONT_USE="$(DONT_USE_CELLS)" \
                 SYN_THREADS=$(JOBS) \
                 SYN_LISTS="$(call unit_lists,$(UNIT))" \
                 SYN_PARAMETERS="$(UNIT_PARAMETERS.$(UNIT))"

# $(1) is the output folder. FLOW-040 carries the cells, area and slack by
# the layout estimate, which is the figure reported. gatesyn drops an SDC
# command that it cannot run with a warning (SDC-*) and still exits 0, so
# such a warning fails the run.
synth_run      = mkdir -p $(1) && \
                 $(SYNTH_ENV) SYN_OUT=$(1) gatesyn tools/synth.tcl > $(1)/synth.log 2>&1; \
                 status=$$?; \
                 grep -E '^(ERROR|Warning)' $(1)/synth.log | grep -v 'SV-003/cell-text' | head -20; \
                 grep -h '\[FLOW-040\]' $(1)/synth.log | sed 's/^Note: \[FLOW-040\] /$(UNIT): /'; \
                 if grep -qE '^(ERROR|Warning): \[SDC-' $(1)/synth.log; then \
                   echo "$(UNIT): a constraint was not applied"; status=1; \
                 fi; \
                 exit $$status

# make synth also fails when the estimate misses the clock or is missing.
SYNTH_CMD      = ( $(call synth_run,$(SYNTH_DIR)) ) && \
                 grep -q '\[FLOW-040\] .* is met with' $(SYNTH_DIR)/synth.log || \
                 { echo "$(UNIT): synthesis failed or its estimate misses the clock"; exit 1; }

# ============================================================================
# Layout
# ============================================================================

# The stock flow takes the netlist of the run in place of its own synthesis.
# It runs as a make of its own, without the job slots and -k of a release
# run, because its stages are not written for parallel make.
LAYOUT_CMD     = env -u MAKEFLAGS -u MFLAGS $(MAKE) -C $(FLOW_HOME) \
                   DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
                   WORK_HOME=$(CURDIR)/$(PNR_DIR) \
                   OPENROAD_EXE=$$(command -v laypnr) \
                   UNIT=$(UNIT) \
                   UNIT_TOP=$(UNIT_TOP) \
                   SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
                   NUM_CORES=$(JOBS) \
                   > $(PNR_DIR)/layout.log 2>&1

# Slack, reset recovery and removal at both corners, constraint checks,
# open nets and design rules, on the routed database
CORNER_CMD     = WC_LIBS="$(SLOW_CELL_LIBS) $(MACRO_LIBS)" \
                 BC_LIBS="$(FAST_CELL_LIBS) $(MACRO_LIBS)" \
                 LAYOUT_ODB=$(PNR_RESULTS)/6_final.odb \
                 LAYOUT_SDC=$(PNR_RESULTS)/6_final.sdc \
                 LAYOUT_SPEF=$(PNR_RESULTS)/6_final.spef \
                 LAYOUT_DRC_REPORT=$(PNR_DIR)/final_drc.rpt \
                 laypnr -exit -no_init pnr/corner_report.tcl > $(PNR_DIR)/corner_report.log 2>&1 && \
                 grep -E '^(corner|constraint warnings|open nets|routed|final drc)' $(PNR_DIR)/corner_report.log

# The databases of the stages before the final one are deleted at the end,
# because a release run of every unit would otherwise fill the disk. The
# commit and the state of the sources are taken at the start, because
# the worktree can move on during a long run. The constraints, settings and
# scripts count as sources beside rtl/.
PNR_SOURCES    = rtl syn pnr tools Makefile
PNR_CMD        = rm -rf $(PNR_DIR) && mkdir -p $(PNR_DIR) && \
                 date +%s > $(PNR_DIR)/times && \
                 git rev-parse HEAD > $(PNR_DIR)/commit && \
                 git status --porcelain -- $(PNR_SOURCES) > $(PNR_DIR)/source_status && \
                 ( $(call synth_run,$(PNR_DIR)/syn) ) && \
                 $(LAYOUT_CMD) && \
                 $(CORNER_CMD) && \
                 ( $(EQUIV_CMD) ) ; \
                 status=$$?; \
                 date +%s >> $(PNR_DIR)/times; \
                 rm -f $(PNR_RESULTS)/[1-5]_*.odb $(PNR_RESULTS)/route.guide; \
                 $(PYTHON) tools/flow_report.py $(PNR_DIR) $(UNIT) && exit $$status

# ============================================================================
# Release table
# ============================================================================

PNR_TABLE_CMD  = $(PYTHON) tools/flow_report.py --table $(BUILD)/pnr $(PNR_UNITS)

# ============================================================================
# Equivalence
# ============================================================================

# eqcheck refuses inputs in its working folder and paths through links, so
# it runs in eq/ of the real build folder with its inputs in eq/in/. The
# registers are compared free, because the netlist names them apart from
# the reference.
EQ_DIR         = $(PNR_DIR)/eq
EQ_BUDGET     ?= 3600

# The whole design clears its blocks through the reset synchronizers and
# release registers, so it is compared from a reset of its rst_n input.
EQ_RESET.amr_ofdm_rx := rst_n
EQ_RESET_CYCLES      := 4

define EQCHECK_JOB
input_paths:
  - ['in/ref.v']
  - ['in/final.v']
verilog_design1_top: '$(UNIT_TOP)'
verilog_design2_top: '$(UNIT_TOP)'
liberty_files: [$(subst $(space),$(comma)$(space),$(foreach lib,$(SLOW_CELL_LIBS) $(MACRO_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
$(if $(EQ_RESET.$(UNIT)),reset: {$(EQ_RESET.$(UNIT)): 0})
$(if $(EQ_RESET.$(UNIT)),reset_cycles: $(EQ_RESET_CYCLES))
hints: ['in/stages']
budget_wall_s: $(EQ_BUDGET)
threads: $(JOBS)
report_json: 'eqcheck.json'
log_file: 'eqcheck.log'
endef
export EQCHECK_JOB

empty :=
space := $(empty) $(empty)
comma := ,

EQUIV_CMD    = rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in && \
                 cp $(PNR_DIR)/syn/$(UNIT_TOP).ref.v $(EQ_DIR)/in/ref.v && \
                 cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/final.v && \
                 cp -r $(PNR_DIR)/syn/stages $(EQ_DIR)/in/stages && \
                 echo "$$EQCHECK_JOB" > $(EQ_DIR)/job.yaml && \
                 (cd $(EQ_DIR) && eqcheck --config job.yaml > eqcheck.out 2>&1); \
                 status=$$?; \
                 grep -h 'Verdict' $(EQ_DIR)/eqcheck.out; \
                 echo $$status > $(EQ_DIR)/exit_code; \
                 exit $$status
